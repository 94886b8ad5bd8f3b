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
host front end     ``axi_frontend``, ``addr_map``, ``return_buffer``            AXI4 slave, checks, address map,
                                                                                posted B, partition ready bits,
                                                                                return buffer with per-ID order
transaction queues ``read_queue``, ``write_queue``, ``wdata_buf``               read and write CAMs, forwarding,
                                                                                merge, RMW fill, write data buffer
scheduler          ``scheduler``                                                one column and two row picks a cycle
timing checker     ``timing_checker``, ``bank_machine``, ``rank_timer``         legality of every command, slots
refresh            ``refresh``                                                  bring-up precharge, all-bank refresh
ECC                ``ecc_enc``, ``ecc_dec``                                     RS(10,8) encode and decode
PHY and registers  ``phy_if``, ``regs``, ``apb_slave``                          slot interface, APB registers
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

Write path
----------

- Cycle 0. AW and W handshake together.
- Cycle 1. ``fe_wq_install`` with ``wq_fe_install_ready``, a flop of the write queue that is low only in a fill
  merge cycle. The write merges into the mergeable entry of its line or takes a new entry. Its B response is queued
  behind every older B at this handshake.
- A partial entry requests its fill read from the read queue at once, through one of the four internal read-queue
  indexes 60 to 63. Fills are ordinary reads to the scheduler and issue in either direction.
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
commands. The column pick takes the first partition in the partition order that has a candidate, and within it
the oldest candidate, found with a registered "older and same partition" matrix per queue. The two row picks are an
ACT and a PRE, or two ACTs on different ranks. A PRE that would close a row with pending hits of an earlier partition
waits, unless the bank's hit streak has reached HIT_CAP. At the cap the bank's column candidates are removed until
its PRE has gone. Write mode starts at WM_HIGH counted over entries that can make progress, when no read is
eligible, or when the write queue forces it. It ends at WM_LOW, after WM_HIGH - WM_LOW WRs, or when no write can be
picked. A batch entered at WM_HIGH sends at least MIN_WR_BATCH WRs before an urgent read can end it.

The timing checker holds 64 bank machines, two rank timers and the data-bus state. Each resource keeps a registered
4-bit earliest-slot code per command type for the next cycle. S2 takes each pick's slot as the largest code of its
resources, resolves the lanes in the order maintenance, column, row 1, row 2 over an 8-bit command-bus mask, applies
the rules between commands of one cycle and drops a pick whose slot would pass 7. Counters are in DRAM clocks
relative to the start of the next cycle, so a command at slot s with constraint t loads max(counter - 8, s + t - 8).

Refresh
-------

After CTRL.ENABLE rises, the refresh unit waits tRC, sends PREab to each rank and releases the scheduler. Each rank
then owes one refresh every tREFI. When a refresh is owed the rank is blocked for column commands and ACTs, the
unit sends PREab and REFab on the maintenance lane, and the block ends when the REFab issues.

Partition order
---------------

The accounting unit that computes the partition order from virtual time, floors and ceilings is not built. The top
level rotates the order by one partition every cycle, so that no partition has a fixed priority.

The accounting unit must follow two rules that the scheduler already relies on:

- Virtual time of every backlogged partition is held, each cycle, within a fixed distance above and below a common
  virtual time, and the total spread stays well under half the counter range. Without the bound, a partition that
  its floor serves faster than its weight drifts away from the others until the modular compare inverts.
- A write batch entered at WM_HIGH sends at least MIN_WR_BATCH WRs before a read of an urgent partition ends it,
  so a partition that can never reach its floor cannot stop every other tenant's writes. The scheduler implements
  this already, and urgent is held low until the accounting unit drives it.
