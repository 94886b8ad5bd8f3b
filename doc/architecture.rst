Quakertown-DDRC microarchitecture
=================================

One instance controls one DDR5 RDIMM subchannel. The core clock is exactly 1:8 to the DRAM command clock, so a
64-byte line moves on every path once per cycle: AXI request, AXI data, queue install, column command, PHY burst and
ECC. Everything but the APB slave runs on ``clk``.

Units
-----

================== ============================================================ =====================================
unit               modules (prefix qdc\_)                                       job
================== ============================================================ =====================================
host front end     ``axi_frontend``, ``addr_map``, ``return_buffer``,           AXI4 slave, checks, address map,
                   ``rd_latency``                                               posted B, partition ready bits,
                                                                                return buffer with per-ID order
transaction queues ``read_queue``, ``write_queue``, ``wdata_buf``               read and write CAMs, forwarding,
                                                                                merge, RMW fill, write data buffer
partition          ``part_acct``, ``part_order``                                charges, virtual time, floors,
accounting                                                                      ceilings, ACT limits, order
scheduler          ``scheduler``                                                one column and two row picks a cycle
timing checker     ``timing_checker``, ``bank_machine``, ``rank_timer``         legality of every command, slots
refresh and        ``refresh``, ``refresh_owed``, ``rh_tracker``, ``rh_table``  bring-up precharge, all-bank and
row hammer                                                                      same-bank refresh, tracker, RFM
ECC                ``ecc_enc``, ``ecc_dec``, ``ecc_log``                        RS(10,8) encode and decode, error
                                                                                log
PHY and registers  ``phy_if``, ``regs``, ``regs_cfg``, ``regs_obs``,            slot interface, APB registers,
                   ``apb_slave``, ``perf_counters``                             per-partition counters
patrol scrub       ``scrub``, ``sched_scrub``                                   walk, scrub read, write-back of
                                                                                corrected lines
================== ============================================================ =====================================

Shared types, command codes and register offsets are in ``qdc_pkg``. RAMs, synchronizers and reset synchronizers
sit behind ``qdc_ram_1r1w``, ``qdc_sync`` and ``qdc_reset_sync``. Every signal that leaves a unit leaves it from a
flop, except the ready returns named below and the handshakes of the AXI and APB ports.

Read path
---------

- Cycle 0. AR handshake. The front end checks the request and takes a return-buffer index from its free list of
  host indexes 0 to 59. That index is also the read-queue index.
- Cycle 1. The decoded request (``fe_rq_install``) is installed in the read queue. In the same cycle the write queue
  looks it up. A write installed in this cycle is later than the read.
- Cycle 2. The registered lookup result tells the read queue whether the write queue will forward the line. A
  forwarded read is never scheduled. Any other read becomes a DRAM candidate.
- The read's RD goes out, its burst returns through the decoder (``dec_out``) into the return-buffer RAM, and the R
  arbiter sends it once its same-ID predecessor has been taken.

An error read takes its index in cycle 0 like any read and is counted in its partition's occupancy until its R
handshake. It is admitted by the credit bit that leaves cap and ACT limit aside (``part_open`` of
``qdc_part_credit``), because it needs no DRAM time. It enters the return buffer already complete and never reaches
the read queue.

After a fatal PHY error the read queue completes every host read without an RD through ``rq_rb_cpl``, one per cycle,
oldest first, and aborts every fill without an RD. An RD that shows on ``tc_issue`` in the first cycle of the error
left S2 before it, and the PHY interface answers it from its expected-burst FIFO with the error set. Reads that match
a write entry are forwarded with the error once the entry has given up its fill. Reads accepted later take the same
paths, and the return buffer keeps per-ID order for all of them. Cap and ACT limit no longer clear a read credit bit.

Write path
----------

- Cycle 0. AW and W handshake together.
- Cycle 1. ``fe_wq_install`` with ``wq_fe_install_ready``, a flop of the write queue that is low only in a fill
  merge cycle. The write merges into the mergeable entry of its line or takes a new entry. Its B response is queued
  behind every older B at this handshake.
- A partial entry requests its fill read from the read queue at once, through one of the four internal read-queue
  indexes 60 to 63, the lowest free one. Fills are ordinary reads to the scheduler and issue in either direction. An
  entry of a capped or ACT-limited partition requests no fill, so such a partition cannot hold the four indexes
  until its window ends. A request that the read queue has not taken yet is withdrawn when its partition becomes
  capped or ACT-limited, or when host writes fill its entry's byte mask.
- An entry that a read of another partition has been forwarded to is marked ``foreign`` at the lookup, and the mark
  lasts until the entry is allocated again. Its fill is held by neither the cap nor the ACT limit, so that read never
  waits for the writer's next window. The mark goes to the read queue as ``wq_rq_fill_foreign``.
- A fill already in the read queue is withdrawn there for the same reasons, except that ACT-limited only counts
  while its row is closed, and a foreign fill or one that owns a row-miss grant is kept. The read queue reads the
  write queue's ``full`` and ``foreign`` vectors, the capped and ACT-limited bits and the bank unit's grant owners of
  its four internal indexes. It registers a per-entry exemption for the scheduler (``rq_sched_cap_exempt``), taken
  from the fill request in the cycle a fill is installed. It first hides the entry from the scheduler and retires it
  three cycles later, one entry per cycle, with a ``rq_wq_fill_withdraw`` pulse that clears the entry's fill-busy bit.
  A column pick made from S1a candidates of the cycle before the hiding reaches ``tc_issue`` at most two cycles after
  it, so freeing the index any earlier could let an RD issue for a reused index. If that RD does issue, the fill
  completes as usual.
- The fill returns on ``dec_out`` with a fill tag. The write queue registers it and merges it in the next cycle
  under the inverse of the byte mask as it stands then, taking the write data buffer's write port. Host installs
  stall for that cycle, and because the stall is known a cycle ahead, install ready comes from a flop.
- The WR is picked, issued, and its data is read from the write data buffer three cycles before launch
  (``phy_wq_wdb_rd``), encoded in two stages and launched at CWL.

After a fatal PHY error the write queue takes no lock, loads no fill request and offers no WR candidate. An entry
whose WR was issued before the error still has its data read and leaves as usual. Every other entry gives up its
fill as if the fill had been aborted, waits for an outstanding fill to return or be aborted by the read queue, and
then leaves through the free pick once no read waits to be forwarded from it. Its release event returns the
partition's credit, so writes keep being accepted one per cycle while the entries drain. Reads that match an entry
are forwarded with the error.

Clearing CTRL.ENABLE
--------------------

The core's copy of CTRL.ENABLE gates only the front end's ready outputs and the start of a scrub read. Every unit
behind the queues sees ``cfg.enable || INIT_DONE`` instead (``cfg_core`` in ``qdc_ddrc``), and INIT_DONE stays set
until a core reset, so after bring-up the scheduler, timing checker, refresh unit and tracker never see the bit
fall. Accepted requests therefore drain and refresh keeps its schedule with ENABLE low.

- The ready flops of ``qdc_fe_read`` and ``qdc_fe_write`` and the partition credit run on INIT_DONE alone, and the
  outputs are ANDed with the register bit. These ANDs are the only gates between those flops and the ports. A held
  request still takes its entry, and the ready flops are already high when ENABLE is set again, so a request in
  that cycle is accepted.
- AWREADY stays open for the partner of a held W beat, and WREADY for the partner of a held AW and for the beats
  of an error burst, so a half-accepted write always completes.
- The timing, address-map and RH_CFG registers refuse writes once INIT_DONE is set, because the refresh unit and
  timing checker keep using them.

Ordering decisions
------------------

The queues follow six rules. A line has at most one mergeable write entry, which is locked by the registered
column pick of its WR. A write to a line whose newest entry is locked takes a new entry with that entry as its
predecessor, and issues neither fill nor WR until the predecessor's WR has been sent. A read matches only the
newest entry of its line. A full match is forwarded, a partial match waits for the entry's fill, and the matched
entry is pinned until the forwarding read of the write data buffer. A read that misses goes to the DRAM.

We added four decisions that the rules leave open:

- An entry's WR is held while its fill is outstanding. If the byte mask became all ones in the meantime, the fill's
  data and error are discarded, so a late fill can never corrupt host bytes or poison a fully written line.
- An entry's WR is held while a read of the same line that was looked up before the entry was allocated has not
  sent its RD. A 64 x 64 wait matrix is set at allocation and cleared column by column by RD issue events. Without it
  a read that went to the DRAM could return newer data than a later same-ID read forwarded from the entry.
- A read that matches an entry on which an older read still waits is forwarded at once, and the waiting reads of
  one entry are forwarded oldest first. The older read sends its RD before the entry's WR, so it returns the line
  without the entry and the younger read returns it with the entry, which the outcome rules allow. Both ordering
  models explore without error with ``FWD_WAITS_FOR_PENDING`` false, and holding the forward would only add a
  per-entry pending check to the forward pick.
- A read waiting on an entry whose predecessor's WR has not been sent forces the scheduler into write mode
  (``wq_sched_force_write``), so such a read can never starve behind read traffic.

Scheduling and timing
---------------------

S1a computes candidates from registered state, S1b picks, S2 in the timing checker issues, and S3 registers the
commands. The column pick takes the first partition in the partition order that has a candidate, and within it the
oldest candidate, found with a registered "older and same partition" matrix per queue. S1a already leaves out the
candidates of capped partitions, and the row candidates of ACT-limited ones, so S1b only chooses among partitions.
The same entries are left out of every S1a summary that tells other rules that work waits (``servable`` in
``qdc_sched_select``). A capped partition's entry, or an ACT-limited partition's row miss without a grant, therefore
ends no hit streak, holds no idle timer and keeps neither direction, since it could not take its command before
its window ends anyway. The write queue's progress count and the refresh unit's queued banks leave them out too.
The two row picks are an ACT and a PRE, or two ACTs on different ranks. A PRE that would close a row with pending
hits in the current direction waits, unless the bank's hit streak has reached HIT_CAP. For an urgent partition only
hits of urgent partitions count. At the cap the bank's column candidates are removed until its PRE has gone. Write
mode starts at WM_HIGH counted over entries that can make progress, when no read is eligible, or when the write
queue forces it. While reads wait, WM_HIGH starts a batch only after a read phase of WM_HIGH - WM_LOW RDs, which
keeps a saturating write stream from taking every turn. Writes left below WM_HIGH get a batch after a read phase of
2 x WM_HIGH RDs, and that batch runs past WM_LOW, so a saturating read stream cannot hold them for good. A batch
ends at WM_LOW or after WM_HIGH - WM_LOW WRs while reads wait, and when no write can be picked. An urgent read ends
a batch only once the batch has sent its minimum (``batch_min``). The minimum is MIN_WR_BATCH WRs for a batch
entered at WM_HIGH or after the long read phase, and one WR for any other batch, or when MIN_WR_BATCH is 0. Until
then the urgent read does not hold the batch's WRs either, and the writes are outside the lag hold. Otherwise a batch
whose writes belong mostly to held partitions waits for the hold to lift, and the urgent read waits with it. A
forced batch does not yield to an urgent read at all. It runs until the WR that the waiting read needs has been
sent and the write queue drops ``wq_sched_force_write``, because a forced batch that ended earlier would start
again in the next cycle and send nothing.

In write mode the read queue still offers the PRE and ACT candidates of urgent partitions (``row_early`` in
``qdc_sched_select``), so an urgent read's row miss overlaps the batch and its RD can follow the write-to-read
turnaround. Such a PRE takes the write-mode rule, which waits on the bank's queued write hits, rather than the urgent
rule, which would let it close a row that the batch still needs and so lengthen the batch the read waits on. The
ACT protects the read's row like any other, so the batch's writes cannot close it before its RD.

Up to two picks are on their way between S1b and ``tc_issue``, so the hit streak and the batch count are kept in
picks rather than issued commands:

- A pick counts from the cycle it reaches S2. S1a cannot see the pick that S1b makes in the same cycle, so when one
  pick is left, a bank's column candidates, or the write queue's WR candidates, are offered only every other cycle.
  The last pick is never doubled, at the cost of at most one idle cycle.
- Every rule of this kind takes its cycles from one free-running flop, ``offer_phase_q`` in ``qdc_scheduler``.
  With a flop of its own per rule, the write hold and a bank's last hit-streak pick could settle in opposite cycles,
  and the bank's write hit would never be picked. The drain unit treats an off-phase cycle as one with a pick on its
  way, and the bank unit blocks a bank with one pick left in that cycle.
- The batch count takes back a pick that S2 dropped once its issue slot shows empty. The hit streak keeps it, which
  can end a streak one column command early.
- The auto-precharge bit of a column pick is set in S2, from row-hit summaries taken in the cycle of the pick with
  the two picks before it masked. A second hit on the bank then means a request that still needs its command. The
  pick just before it was masked whether or not S2 issued it, so a bank whose pick of the cycle before shows no
  issue on ``tc_issue`` gets no auto-precharge. The bit passes a 64-to-1 multiplexer after the S1b flops, and S1a
  masks the bank from the same signal. The dropped-pick term is an AND of a flop and the column lane's bank decode
  beside the hit-summary terms, and it adds one gate level to that path.

The scheduler keeps its own copy of the write queue's lock bits, set by a WR pick and cleared when the entry leaves
the scheduler's view. A locked entry counts as neither capped nor ACT-limited in S1a, so a WR that S2 dropped just
before its partition reached the ceiling is picked again in the same window (TR-2). The same input of the selects
also carries the owners of row-miss grants, for both queues, and the read queue's foreign fills. All of them come
from flops, so S1a gains no gate level.

Row-miss grants live in the bank unit as two registers per bank, a reservation and a protection, each holding the
owner's queue and entry index with a 2-bit age. Both are set from the issue lanes: a charged PRE sets the reservation
and a charged ACT the protection, so a pick that S2 dropped sets nothing. The releases are per-bank terms of
registered inputs, and neither the cap nor the ACT limit is among them. A request that left is seen through its
entry's valid bit, read by a 64-to-1 multiplexer per bank and queue, and the ages step on a shared 16-cycle tick, so a
grant lapses 48 to 64 cycles after it was set.

S1a never compares an entry index with a bank's owner. The bank unit builds per-entry owner masks for both queues
from the next state of the reservations and registers them, and a second pair of masks that adds the protections,
and passes three bank vectors: ACT-ready and not reserved, ACT-ready and reserved for a read, and ACT-ready and
reserved for a write. An entry is a reserved ACT candidate when its owner bit is set and its bank is ACT-ready and
reserved for its queue. While a reserved ACT is ready, the reserved candidates take priority in the cycles of
``offer_phase_q``. In those cycles S1a drops every plain ACT candidate, so the reserved ones reach S1b alone, and the
other cycles are left to the plain ACTs. A phase per bank would let two reserved banks cover both cycles between
them. This costs S1a one gate level and leaves S1b as it was. The two ranks' ACTs take turns on ties, and the turn
passes on each tie rather than each cycle, so it cannot settle against the phase either. A reserved candidate ignores
the direction and the lag hold, because its PRE was already granted, and it ignores the cap and the ACT limit as
well.

The protection masks the bank's PRE flags and the idle timer's precharge flag. It yields in forced write mode,
once the hit streak reaches HIT_CAP, and when S1a found in the cycle before that every request of the current
direction that is not capped is a row miss on a protected bank. That last test keeps a write batch whose writes all
wait on rows opened for reads from waiting for the grants to lapse. A write's grants end when read mode starts,
so a read never waits through a read phase for a write's row. A read's grants survive a write batch, which is the
case the protection was built for.

A bank's idle timer counts only cycles with no column command, no queued hit and no queued miss that can be served.
The misses come from a third S1a summary per queue (``bank_miss_any_s1a``), which unlike the miss
summary of the hit streak ignores the direction. A read miss that waits through a write batch, or a write miss through
a read phase, therefore keeps the row open and later closes it with its own PRE. An idle precharge would close it
uncharged, and partitions that spread their rows over many banks would then pay for fewer of their row misses than
one that keeps a few banks busy.

The bank unit gives urgent reads a PRE flag of their own (``bank_pre_ok_urgent_read``), in which a row protected
for a read of a partition that is not urgent does not count. Such a read's RD goes only when its partition comes
first in the column pick, so under saturating traffic the grant often ran to its lapse while the urgent read
waited on the bank. The closed row's owner keeps its charges and asks for the bank again. In write mode the flag
waits on the bank's queued write hits, and in read mode on urgent read hits alone, as the urgent PRE flag does.

The timing checker holds 64 bank machines, two rank timers and the data-bus state. Each resource keeps a registered
4-bit earliest-slot code per command type for the next cycle. S2 takes each pick's slot as the largest code of its
resources, resolves the lanes in the order maintenance, column, row 1, row 2 over an 8-bit command-bus mask, applies
the rules between commands of one cycle and drops a pick whose slot would pass 7. Counters are in DRAM clocks
relative to the start of the next cycle, so a command at slot s with constraint t loads max(counter - 8, s + t - 8).
``phy_ready`` arrives late in the cycle and drops every lane alike, so the lanes are resolved without it and it
gates the chosen slots last, just before the bank machines, the timers and the S3 flops.

Refresh and row hammer
----------------------

After CTRL.ENABLE rises, the refresh unit waits tRC, sends PREab to each rank and releases the scheduler. It then
keeps an owed count per rank (all-bank mode) or per bank set (same-bank mode), raised by one every tREFI and held
between -PULLIN_MAX and POSTPONE_MAX + 1. One refresh is owed at the start.

- A rank or set whose owed count is positive is refreshed at once when no queued request targets it, and pulled in
  while it stays idle and its count is above -PULLIN_MAX. In all-bank mode such an idle refresh waits while the
  other rank is held or in its tRFC, because the queues can then be full of that rank's requests, and refreshing
  both ranks together would stall every partition.
- A count above POSTPONE_MAX makes the refresh urgent, and its banks are blocked from the next cycle.
- Each rank and bank set, which we call a unit, runs its own refresh or RFM sequence, so sequences of different
  units overlap. An urgent refresh of a unit goes before its RFM, and an RFM before a refresh at the budget or an
  idle one.

The refresh unit finds idle ranks and sets from a registered per-bank vector of queued requests, built from the
queues' scheduler entries. It drives ``ref_sched_block[63:0]``, one bit per bank, which the scheduler ANDs into its
column and ACT candidates. A blocked bank may still take a scheduler PRE. The top level ORs the tracker's pending
bits into that vector with no register between, so an RFM-pending bank loses its candidates in the cycle its bit
rises.

Every unit counts from the same tREFI boundaries, as the device's bounds do. Under load a unit whose count has
reached POSTPONE_MAX is refreshed at its own slot, (4 x rank + ba) x tREFI / 8 after the boundary, before the next
boundary makes it urgent. In same-bank mode the eight sets therefore take turns over the interval and are blocked
one at a time instead of all together at the boundary (TR-6), and in all-bank mode the ranks are half an interval
apart. A unit that has not been served by the next boundary turns urgent and is blocked at once, with a whole
interval left before its bound.

Sequences
~~~~~~~~~

A sequence has three states per unit:

- Drain. A sequence that is not urgent records the read-queue entries of urgent partitions waiting for its banks
  when it starts. Its banks are not blocked yet, and the hold begins once none of those entries still waits for a
  command on those banks, after 32 cycles, or when the unit turns urgent. Entries of banks that are blocked already
  (another unit's hold, or RFM-pending) are not waited for, because they cannot go. Reads of other partitions are
  left out, because under load they would keep every drain running to its limit.
- Hold. The unit's banks are blocked from the next cycle. The unit asks for PREab or PREsb while one of its banks is
  open in ``tc_bank_state`` and for its REF or RFM once all are closed, so a closed set goes straight to its refresh.
  An ACT picked before the block can still reopen a bank, and the unit then asks for the precharge again.
- The hold ends when the REF or RFM shows on ``tc_issue``. The timing checker keeps the banks busy for tRFC or
  tRFCsb from there, so the block covers only the precharge and the refresh command itself.

Held units share the maintenance lane one request a cycle. The request is formed afresh every cycle, in turn after
the unit that had the lane last, with units that hold no read of an urgent partition first (DR-12). A refresh that
is not urgent does not start within tRFC (tRFCsb in same-bank mode) of the last refresh or RFM over the same banks,
so it never takes the lane while those banks are still busy. After an RFM issues, pending bits are ignored for four
cycles, which covers the tracker's clear and the unit's own two registers on the pending bits.

The timing checker takes a maintenance command in any cycle the rules allow, the cycle after another command of its
rank included. Its view of each rank and bank set (slots at which every bank could take a precharge or a refresh,
and whether all are closed) is registered from the bank timers as the current cycle's commands leave them. A
refresh waits for tRP after the last precharge of each of its banks, kept in a refresh timer per bank that leaves out
tRC. The only request it cannot take is one in the cycle after an issue, because the refresh unit sees the issue
only then. A single-bank PRE on the maintenance port, which the refresh unit never sends, goes out on lane 2 in a
cycle without a second row pick.

The row-hammer tracker keeps one 480-bit word per bank, 16 pairs of a 16-bit row and a 14-bit count, in one
32 x 480 RAM per rank behind ``qdc_ram_1r1w`` (``qdc_rh_table``, one per rank). A rank issues at most one ACT per
cycle, because tRRD_S is at least 8, so each RAM takes one read-compare-write per cycle with no event queue. The
pipeline has three cycles:

- Cycle 0. The ACT shows on ``tc_issue`` and its bank's word is addressed. The bank's cleared flag is sampled.
- Cycle 1. The word arrives. Each entry compares its row, and a registered choice of entry is made: the match, or
  else the lowest-numbered smallest count, found from all 120 pairwise count comparisons at once.
- Cycle 2. The chosen count is incremented and written back under a one-entry write mask, and the pending bit is
  set when the count before the increment is at least RH_THRESHOLD - 1.

A bank's word is cleared lazily. An RFM sets a per-bank cleared flag, the next ACT of the bank reads the word as
empty, and its write-back covers the whole word and takes the flag down. An RFM that covers a bank with an update in
cycle 1 or 2 drops that update, so the old counts never return. Two ACTs to one bank less than three cycles apart
would read a stale word, which tRC rules out. The tracker keeps RH_THRESHOLD - 1 in a register of its own, so a new
threshold takes effect one cycle after it reaches the core.

The tracker drives a registered ``rh_ref_rfm_pending[63:0]``, which is set by the write-back that brings a count to
RH_THRESHOLD and cleared when the RFM that covers the bank issues. The scheduler and the refresh unit both see it,
without a further register. The pending bit shows in the third cycle after the ACT, and the scheduler needs three
more cycles from its candidates to ``tc_issue``, so the last ACT that can issue without seeing the bit shows on
``tc_issue`` at most five cycles after the ACT that set it. This is why tRC must exceed 48 DRAM clocks.

Partition accounting
--------------------

The accounting unit ``qdc_part_acct`` sees every issued command on ``tc_issue`` and the queues' scheduler entries, and
drives the partition order (``qdc_part_order_t``: order, urgent, capped, act_limited, lag_held) and the
window-end pulse that applies staged configuration in the register file. The order and the lag hold are built in
``qdc_part_order``.

- The unit keeps its own copies of WINDOW_LEN, the ACT window, both costs and LAG, loaded at each window boundary, so
  a register write takes effect at the next boundary as the staged PART_CFG values do. ``acct_regs_window_end`` is
  high in the last cycle of each window and in the cycle in which INIT_DONE rises, so the register file applies a
  pending commit in time for the first window. It is the unit's one output that passes through a gate after its flops.
- Charges come from ``tc_issue`` lanes 0 to 2. Lane 0 RD and WR cost 8 unless the tag is a scrub read, lanes 1 and 2
  cost ACT_COST per ACT and PRE_COST per PRE whose ``charged`` bit is set. A command issued in the last cycle of a
  window is charged to that window.
- Usage is held as 100 x usage in 31 bits that saturate, with the costs times 100 registered at each boundary, so
  neither comparison needs a multiply. The floor entitlement adds FLOOR_PCT x 8 every cycle. Both are cleared at the
  boundary, as are the ACT counts at each ACT-window boundary. The ceiling limit CEIL_PCT x 8 x WINDOW_LEN is a
  registered product of the active PART_CFG and the window's length. It is not valid in a window's first cycle, where
  usage is still zero, so in that cycle and at the boundary the capped bit is taken from CEIL_PCT 0 alone. The
  ACT-limited bit of an ACT window's first cycle is likewise taken from the cleared count.
- Virtual time is 32 bits per partition and advances by charge x INV_WEIGHT[weight], where INV_WEIGHT[w] is
  round(4096 / w) from a constant table and weight 0 reads as 1. The charge, the weighted increment and the update
  each take a stage. The update clamps the new value into [Vmin, Vmin + 2^28], with the offset from Vmin summed beside
  the new value from the same registered operands, so the clamp adds one compare and a multiplexer to the add. For a
  partition that is backlogged and neither capped nor ACT-limited (all three registered) the lower bound is Vmin -
  min(2 x LAG x 4096, 2^28) instead. Its offset from that floor adds the gap as a third operand to the same
  carry-propagate add, one carry-save level deeper, and the floor itself is a subtract from flops beside it.
- Vmin is a registered copy, two cycles old, of the smallest virtual time among contending partitions. It is taken
  from the comparison matrix of the order below. A partition contends when a valid scheduler entry of it (a host read
  or fill in read mode, a write or fill in write mode) targets a bank set that the refresh unit has not closed, and it
  is neither capped nor ACT-limited. The direction comes from the scheduler's drain unit on ``sched_acct_write_mode``
  and the closed sets from ``sched_bank_block``, where a set counts as closed only when all eight of its banks are
  blocked. The clamp holds idle partitions level with the others (review finding DR-8) and keeps partitions that their
  floors serve ahead of their weights from drifting past half the range. Capped and ACT-limited partitions are held
  level as an idle one is, so neither banks credit or holds Vmin back for the others. Refresh-blocked partitions and
  those with work only in the other direction hold no one back either, but they keep up to 2 x LAG of their place.
  Every virtual time therefore lies within 2^28 of Vmin on either side. When no partition contends, Vmin keeps its
  value. Comparisons are modular, as signed 32-bit differences.
- The lag hold is computed in ``qdc_part_order`` one cycle after Vmin, from Vmin, the one-hot of the partition that
  set it, the contending set it was taken over and the order's copy of the virtual times. Each partition needs one
  subtract and one compare against LAG x 4096. The partition at Vmin is excluded by its one-hot rather than by the
  compare, because its virtual time may have moved on since the minimum was taken, and the hold is registered
  together with the contending set it was built from so that the checker sees one snapshot. The stop (``lag_stopped``)
  is a second compare of the same offset against 2 x LAG x 4096, in parallel with the first, so it adds a compare
  and a flop per partition and no depth. The scheduler masks the ACT and PRE candidates of stopped partitions in S1a,
  and those of held partitions unless the row lane was idle, except fills, write entry 63 and, while
  ``wq_sched_force_write`` is high, every write. Each select unit keeps two flops, set when its S1a found no ACT (or
  no PRE) candidate of an unheld partition, reserved ACTs included. In the next cycle the held partitions'
  candidates of that kind are offered beside any new ones, and S1b picks among them by the order as usual. The flops
  read the candidates before the hold's mask, so there is no loop, and the mask gains one gate on a registered
  input. The drain unit's ``write_lag_exempt_o`` frees every write in the same way while an urgent read waits on a
  batch that has not yet sent its minimum. It is a flop, so it acts one cycle late. A held PRE still goes to a bank
  with live hits of either queue, because there ``bank_pre_ok`` means
  the hit streak reached HIT_CAP and those hits wait for the bank to close.
- A registered 16 x 16 matrix holds "p goes before q" for every pair: urgent before non-urgent, then smaller virtual
  time, then lower partition number. In the next cycle each partition's position is the count of partitions before
  it, and the order vector is registered together with the urgent bits it was built from. The scheduler therefore
  sees an order computed from state two cycles old.
- Capped and activation-limited partitions keep their place in the order, and their bits tell the scheduler and the
  front end to leave them out. The scheduler also takes no PRE for an activation-limited partition, because it could
  not reopen the bank.
- The virtual-time width ``VT_W`` is a parameter from 24 to 32, so the unit testbench can run the wrap cases at a
  small width. The clamp span is 2^(VT_W - 4).

The latencies below count cycles from the cycle in which a command shows on ``tc_issue``.

======================================= ====== =============================================================
result                                  cycle  note
======================================= ====== =============================================================
usage, ACT count                        1
capped, act_limited                     2      compared from the registered counters
urgent                                  2      4 in the order, which carries the bits it was built from
charge, increment, virtual time         1 to 3 one stage each
goes-before matrix, order               4, 5
Vmin                                    5      smallest of the virtual times of cycle 3
lag_held, lag_stopped                   6      7 in S1a, a pick in S1b of cycle 7 issues in cycle 9
======================================= ====== =============================================================

The scheduler registers the capped and ACT-limited bits before S1b, and a pick issues two cycles after S1b. A
partition therefore takes no new pick from the fourth cycle after the command that reached its ceiling or its ACT
limit, and commands of at most five issue cycles are charged past the ceiling, within the six that the specification
allows. Past an ACT limit, at most nine ACTs can issue: a second ACT in the cycle that reached the limit and two in
each of the next four cycles.

Partition order
---------------

The scheduler relies on two properties of the order. Virtual times of backlogged partitions stay within a fixed
distance of each other, well under half the counter range, so the modular compare never inverts. A write batch
entered at WM_HIGH sends at least MIN_WR_BATCH WRs before a read of an urgent partition ends it, so a partition that
can never reach its floor cannot stop every other tenant's writes.

Error log and counters
----------------------

The PHY interface keeps each RD's DRAM address in its expected-read FIFO beside the read tag, and the decoder passes
it on with the decoded line. ``qdc_ecc_log`` takes every decoded host read and fill, counts corrected and
uncorrectable lines, and keeps the last corrected and the first uncorrectable line with device, syndrome and source.
A read lost under a fatal PHY error is logged as uncorrectable with syndrome 0.

``qdc_perf_counters`` holds five 48-bit counters per partition in flops: reads and writes at their AXI handshakes,
DRAM time by the accounting unit's charge rule, ACTs from ``tc_issue``, and cycles spent capped. It also holds the
16-bit maximum read latency of each partition. APB reads go through a registered 96-to-1 select. Reading a low half
latches the high half of the same sample in one shared snapshot register, and the maximum reads as a 48-bit value
whose upper bits are zero. A write to a high half goes to one staged register shared by all counters, and a write to
a low half loads the counter from the data and the staged half, then clears the staged half. The load and an event
of the same cycle add, so no event is lost to a preset.

The read latency is measured in ``qdc_rd_latency``, inside the return buffer.

- A free-running 16-bit cycle count is stamped at every AR handshake. The front end allocates a read's return-buffer
  index exactly one cycle after the read leaves its hold stage, and it accepts no AR while one is held, so the stamp
  of the latest AR is the stamp of the read being allocated. It is copied into the entry of that index.
- Each stamp also counts how often the cycle count has wrapped since the AR, saturating at two. A latency of 65,536
  or more has at least one wrap with the count back at or past the stamp, or two wraps, so it saturates to 65,535
  however long the read lived. A 16-bit stamp alone would wrap to a small value.
- At the last R handshake of a read, its entry's stamp and wrap count are read (cycle 0), the elapsed cycles are
  computed and saturated (cycle 1), and each partition compares the result with its maximum (cycle 2). The maximum
  shows three cycles after the R handshake.

Register file
-------------

The APB slave runs on ``pclk`` and hands each access to the core over a four-phase request and acknowledge, with
the offset, write data and direction held steady from request to acknowledge. ``qdc_regs`` holds the core end of that
handshake, joins the two register banks and registers the response. Each bank decodes its own offsets and reports
whether it claims the offset and whether a write to it is refused, so an access to an offset neither bank claims
gives PSLVERR. A legal write reaches both banks as one strobe in the cycle of the access.

- ``qdc_regs_cfg`` holds CTRL, STATUS, VERSION, the timing, address map, scheduler, refresh and accounting registers,
  and the staged and active PART_CFG copies with the commit at a window boundary.
- ``qdc_regs_obs`` holds INT_STATUS and INT_ENABLE, the error-log threshold and clear, the scrub registers and
  PERF_CTRL, and reads the error log and the counter select.

The register layouts and reset values are in ``qdc_regs_pkg``. The scrub settings leave as ``qdc_scrub_cfg_t``. A
SCRUB_POS write becomes a one-cycle ``pos_write`` pulse with the line, registered after the access, and SCRUB_POS and
SCRUB_PASSES read the scrub unit's own ``qdc_scrub_status_t``. A write is therefore visible in SCRUB_POS only once the
scrub unit has taken it.

Before the first request after either reset, the two sides rebuild a link. The APB side holds alive low until the
core reports that it has seen it low, then raises it and waits for the core to report the link up. It flips its
phase bit every time it drops alive, and the core returns the phase of the alive level it last acted on beside its
link status. A status left over from an earlier level therefore never matches, and neither side acts on it. We need
this because either reset can cut a rebuild short, and without the phase the APB side could link on a status the
core gave to an alive pulse that had already ended.

======================= ========= ===========================================================================
signal                  to        meaning
======================= ========= ===========================================================================
``apb_regs_req``        core      request, held with its fields until the acknowledge
``apb_regs_alive``      core      low while the link is rebuilt
``apb_regs_phase``      core      flips at every drop of alive
``regs_apb_ack``        APB       acknowledge, with the read data and error held under it
``regs_apb_link``       APB       the core has seen alive low and then high, with the request low
``regs_apb_link_phase`` APB       phase of the alive level behind ``regs_apb_link``
``regs_apb_need_low``   APB       set by a core reset, cleared when the core sees alive low
``regs_apb_core_up``    APB       the core is out of reset
======================= ========= ===========================================================================

- After a core reset the core takes no request until it has seen alive low, and its link comes up only while the
  request is low, so a request raised before the reset is never performed afterwards.
- The APB side drops alive when it sees ``regs_apb_need_low`` or a low ``regs_apb_core_up``. A request still waiting
  for its acknowledge then completes with PSLVERR.
- After an APB reset a request already taken by the core completes there, and the rebuild waits until the core has
  seen alive low, which also clears its acknowledge.
- Each side synchronizes the other's levels together with a constant one, and ignores them until that bit arrives
  after its own reset.

Patrol scrub
------------

``qdc_scrub`` holds the walk position, the pass count and the interval timer, and runs one scrub at a time through
five states: wait, map, read, check and write. When the timer is zero, SCRUB_CTRL.ENABLE and INIT_DONE are set and
no fatal PHY error has occurred, it takes the line at SCRUB_POS (or line 0 when SCRUB_POS is at or past the
capacity), registers it and steps SCRUB_POS. The capacity test is a registered mask of the line bits at or above
12 + ROW_BITS + TWO_RANKS, with ROW_BITS clamped as the address map clamps it. The next cycle maps the line through
its own ``qdc_addr_map`` into a register, and the read is then offered to the read queue. The timer loads INTERVAL
in the cycle of the decoder result, or of the write-back install when there is one, so the next read is offered
INTERVAL + 3 cycles after that cycle.

The scrub read always takes read-queue index 63, which fills take only when 60 to 62 are busy:

- A scrub read may wait without bound at the lowest priority, so it must never hold more than one internal index.
  While it waits, fills keep 60 to 62. With scrub disabled, fills keep all four as before.
- It is taken only in a cycle without a fill install, from a registered ready bit of index 63, so a waiting fill
  always goes first. It is loaded through the fill's second port of the row-hit and age logic. Its tag is
  ``RTAG_SCRUB`` and its partition field is 0.
- The scheduler finds the scrub read at a fixed index by its tag kind, with no search.
- After a fatal PHY error a scrub read without its RD is dropped. One whose RD has issued returns through the PHY
  drain and is logged as a lost uncorrectable read.

The write-back carries only the line's DRAM address, because it is a write with an all-zero byte mask. Its data
comes from the fill of the entry it lands in. The write queue takes it on the install path in a cycle in which the
front end presents no install and no fill merge is due, by steering the scrub address onto the install CAM:

- If the line has a mergeable entry, the write-back merges into it and changes nothing. Unlike a host merge, it
  returns no partition credit.
- Otherwise it allocates entry 63, with the predecessor and wait-matrix rules of a host allocation, so behind a
  locked entry it becomes that entry's successor.
- If entry 63 is still taken by the previous write-back and nothing can be merged into, the write-back waits.

Entry 63 then requests its fill like any partial entry. Its partition field is 0, but no partition's cap or ACT
limit stops its fill request, and its fill RD, ACTs, PREs and WR are not charged. Its free returns no credit. The
decoder result of its fill carries ``RTAG_FILL`` with index 63, which the error log records as SOURCE 2.

The fill of entry 63 can wait without bound, so no host request may wait for it. While entry 63 is the newest entry
of its line, has no host byte and has no fill data (``scrub_open_q``), the write queue hides it from host requests:

- The lookup and install CAMs see, in its place, the entry that entry 63 replaced as newest (``scrub_behind_q``,
  taken from the install match at allocation and cleared when that entry is freed). A read matching that entry is
  forwarded from it as usual.
- A read that matches nothing goes to the DRAM and is added to the wait row of entry 63. Entry 63 is not exported
  before its fill returns, so no WR pick of it can be in flight when its wait row grows, and the read's RD always
  goes before the WR. Without the wait row, an older read could see host bytes merged into entry 63 after a younger
  read had been forwarded from it.
- A host write allocates an entry of its own, with the entry behind as its predecessor, and marks entry 63 dropped
  (``scrub_void_q``). A dropped entry 63 asks for no fill, shows as full to the fill withdrawal so that a taken fill
  is given back, merges no fill data, sets no poison, is never exported and leaves through the free pick once no
  fill is outstanding.

Once its fill has returned, entry 63 takes host merges and forwards like any entry.

The scrub read, entry 63 and entry 63's fill form the scrub requester. Both S1a selects leave them out of their
candidates and partition summaries, and ``qdc_sched_scrub`` registers one column pick and one row pick for them in
S1a instead. It looks at the four internal read indexes and at write entry 63 only, with no search, and takes the
write-back WR in write mode first, then the fill of entry 63 in either mode, then the scrub read in read mode. The
top level also removes the three from the entries that the refresh unit sees, so they are no queued or urgent work
of refresh.

The lowest priority is decided beside the partition choice, and adds only an OR to the read-queue column pick and a
2:1 mux to the row field of the precharge lane. Each queue's S1a registers whether any partition that is neither
capped nor ACT-limited has an ACT or PRE candidate. In S1b:

- The scrub column pick goes only when no partition that is not capped keeps a column candidate after S1b has
  stepped past the last pick, from the same has-vectors that feed the partition choice. The read-queue and
  write-queue picks are then all zeros, and the scrub pick, read or write, is ORed into them.
- The scrub ACT or PRE goes only when neither queue registered a row candidate, and it takes the place of the idle
  precharge on the precharge lane.
- The requester's entries are in the hit summaries of S1a, so a row one of them will hit holds the idle timer and
  takes away another request's auto-precharge. They are left out of the live-hit and miss summaries, so they hold
  no PRE of a partition and start no hit streak. The write-back counts as a pending write of the drain logic, so a
  write batch can start for it when no read can be served.

Row picks of the scrub read, of entry 63 and of entry 63's fill have their ``charged`` bit clear. The accounting
unit and the counters charge and count an ACT only with that bit set, and leave out RDs tagged ``RTAG_SCRUB``, fill
RDs of entry 63 and WRs of entry 63. Neither index counts towards a partition's backlog.

