Ordering protocol models
========================

We model-checked the queue ordering protocol with two Murphi models run by rumur. The message model
(``model/qdc_order_msg.m``) checks the ordering rules and the decisions in section "Ordering decisions" of the
microarchitecture as atomic events in any interleaving. The cycle model (``model/qdc_order_pipe.m``) checks the
install, lookup, lock, fill, forward and issue pipeline clock by clock with the registers the units exchange. Both
check the outcome rules of the interface specification, section "Outcome where requests meet on one line".

Abstractions shared by both
---------------------------

- A line is two byte halves. Write ``wN`` writes the value N into the halves its WSTRB enables, so every byte
  names the write that produced it. The DRAM starts at 0.
- An uncorrectable fill writes the value BAD into the halves it supplies and poisons the entry. A poisoned line in
  the DRAM makes every later fill or read of it uncorrectable.
- Reads are numbered in AR order and treated as one AXI ID, because the queues do not see IDs.
- A ghost history lists every host write in install order, plus one event per uncorrectable fill that replaces
  the halves the fill supplied by BAD.

Checks
------

Every completed read is checked against the history:

- Its line must equal the history before its lookup plus some subset of the later events. This is the outcome
  rule made slightly stronger, because a write installed before the lookup must be seen even if its B response
  had not yet been sent before the AR.
- Its error flag must be set exactly when a half is BAD, so poison appears only where an uncorrectable fill left
  bytes that no host write of the entry supplied.
- A younger read must be explained by a subset that contains every event seen by the older read.

When every read has completed and every entry is free, the DRAM line must equal the whole history and carry the
poison pattern exactly when a half is BAD, so nothing is lost or applied twice. A message or event that a state
does not expect is an error, and so is a state from which nothing can progress.

Message model
-------------

Sizes are one line, three reads, three writes of any WSTRB (H0, H1 or full), three write entries and one injected
uncorrectable fill. Entries move through free, mergeable, locked, WR sent and drained (WR data read, still pinned).
The events are write install (merge or allocation with predecessor and wait row), fill request, fill RD (clean or
uncorrectable), fill return, read lookup, host RD, the RD issue event seen by the write queue, forward, WR pick
(lock), WR issue and the WR's write-data-buffer read. A two-line run (two reads, two writes, two entries) checks that
entries, wait rows and lookups do not leak between lines.

Every rule except the final idle one uses up a bounded amount of remaining work, so the state graph has no other
cycle and rumur's ``stuck`` deadlock check proves that every read completes and every write drains. We removed the
liveness property because rumur's liveness pass took longer than the exploration itself.

The model leaves out the scheduler's policy (any candidate may be picked at any time), partitions, the PHY fatal
error with its fill aborts, host-read ECC errors, the scrub entry and the B FIFO.

Cycle model
-----------

Sizes are one line, two reads, three writes, two write entries and one internal fill index, without uncorrectable
fills. A second run with two writes injects one uncorrectable fill, because three writes with the error took about
five minutes. Each rule firing is one clock cycle. Its inputs are chosen freely: a read install, a write offered to
the install stage (within the front end's credit), the S1b pick among the registered S1a candidates, S2 issue or
drop of the registered pick, a fill burst out of the decoder (clean or with an injected error) and the use of the
write-data-buffer read port (WR read named by the PHY, or a forward with the return buffer ready).

================================  ===========================================================================
stage                             as modeled
================================  ===========================================================================
lookup, cycle of install          against entry flops, a write installed in the same cycle is later
``wq_rq_lookup_q``                the read queue turns a missed read into a candidate one cycle later
scheduler exports                 registered from the next state of each queue
S1a                               registered candidates, masking ``sched_col_pick_q`` and its previous value
S1b                               free choice among S1a candidates, never the pick it already holds
lock                              from ``sched_col_pick_q`` in the S2 cycle, where an install still merges
``tc_issue``                      seen by the queues one cycle after S2, clears wait columns and predecessors
fill return                       decoder output registered, merged the next cycle under the mask then,
                                  install stalls in the merge cycle
WR data                           taken by the DRAM at the WR command and read from the buffer at least one
                                  cycle after the queues see the WR event, unchanged in between
forward                           one per cycle on the read port when no WR read is named, data and poison
                                  sampled in the same cycle, only from a complete entry
free                              after the WR read and the last forward
================================  ===========================================================================

The model leaves out the same items as the message model, the ACT/PRE row state and bank timing (every column
pick is a hit), the return buffer order and more than one fill index. Reads issued to the DRAM take their data at
the RD command, because command order is the DRAM's order.

Results
-------

All runs pass with ``make -C model BUILD=<build folder> model``, and ``make -C model counterexamples`` builds each
safeguard switched off and requires a counterexample. The two targets took 3 min 44 s together on a loaded
8-core host. Times below are rumur's own.

===================================================  ==========  ======  =========
run                                                  states      time    result
===================================================  ==========  ======  =========
message model                                        1,610,324   69 s    no error
message model, two lines, two reads, two writes      455,367     6 s     no error
cycle model                                          231,424     44 s    no error
cycle model, two writes, one uncorrectable fill      51,378      11 s    no error
===================================================  ==========  ======  =========

Each safeguard of the cycle model switched off gives a counterexample within 5 s:

=========================  ===========================================  =====================================
switch                     safeguard                                    counterexample
=========================  ===========================================  =====================================
``WAIT_FROM_LOOKUP_Q``     the wait row also takes last cycle's missed  same-ID read goes back in time
                           lookup
``WAIT_SKIPS_RD_EVENT``    the wait row skips reads whose RD event is   deadlock, WR held forever
                           seen in the allocation cycle
``PRED_SKIPS_WR_EVENT``    no predecessor whose WR event is seen in     deadlock, fill and WR never sent
                           the allocation cycle
``FREE_SEES_LOOKUP``       an entry matched by this cycle's lookup is   forward from a freed entry
                           not freed
``EXPORT_FROM_NEXT``       exports registered from the next state       second WR for a sent entry
``S1B_SKIPS_OWN_PICK``     S1b never picks what ``sched_col_pick_q``    fill RD issued twice
                           holds
=========================  ===========================================  =====================================

In the message model, ``STRICT_POISON`` set true shows the poison case described below. Mutants of the message
model without the oldest-first forward, without the wait matrix or without the fill hold on the WR each give a
counterexample (a same-ID read going back in time twice, and a fill return to a locked entry).

Directed tests
--------------

Each case is a directed test of the queue unit testbench (``dv/unit/queues``), checked against its Python model
of the same rules.

=====================================  ==========================================
case                                   test
=====================================  ==========================================
oldest-first forward                   ``test_forwards_oldest_first``
wait matrix                            ``test_wr_waits_for_older_reads``
fill outstanding holds the WR          ``test_fill_outstanding_holds_wr``
poison kept by partial writes          ``test_poison_kept_by_partial_writes``
``WAIT_FROM_LOOKUP_Q``                 ``test_alloc_after_missed_lookup_waits``
``WAIT_SKIPS_RD_EVENT``                ``test_alloc_in_rd_event_cycle``
``PRED_SKIPS_WR_EVENT``                ``test_alloc_in_wr_event_cycle``
``FREE_SEES_LOOKUP``                   ``test_lookup_in_free_cycle``
``EXPORT_FROM_NEXT``                   ``test_export_drops_after_wr_event``
``FWD_WAITS_FOR_PENDING`` false        ``test_forward_while_older_reads_wait``
=====================================  ==========================================

``S1B_SKIPS_OWN_PICK`` concerns the scheduler and has no queue test.

Decisions the models forced
---------------------------

- The wait row of a new entry is the read queue's pending export, plus the read looked up in the same cycle, plus
  the write queue's own registered lookup of the previous cycle when it missed. The pending export shows a read
  only two cycles after its lookup, so without the third term an allocation in between misses it.
- Same-cycle events win over stale flops at allocation. The wait row leaves out reads whose RD event arrives in
  that cycle, and no predecessor link is made to an entry whose WR event arrives in that cycle. Either stale bit
  would otherwise stay set forever.
- An entry matched by a lookup in the cycle of its WR's buffer read is kept, because the read is now pinned on it.
- The scheduler exports of both queues are registered from the next state, and S1b never picks the entry held in
  its own output register. Only then does a pick stay masked until the queues show its effect.
- The WDB read for a WR comes at least one cycle after the queues see its WR event, and its data must not change in
  between. A locked entry takes no merge after its S2 cycle and has no fill outstanding, so it does not.
- A read that matches an entry holding older pending reads in its wait row does not wait for them. Neither model
  needs the wait for ordering (with ``FWD_WAITS_FOR_PENDING`` false the message model explores 1,648,556 states and
  the cycle model 238,476, both without error), because the older read goes to the DRAM before the entry's WR
  anyway. The write queue therefore forwards at once, and both models default the switch to false, as built.
  The oldest-first forward is needed.
- Poison is per line. A poisoned line in the DRAM makes the fill of every later partial write uncorrectable, so the
  line returns SLVERR until one write, or writes merged into one entry, covers every byte. Two partial writes in
  separate entries that together cover the line leave it poisoned.

Scrub write-back
----------------

Neither model contains entry 63, and we argued its hiding from host requests by hand against the outcome rules.
While entry 63 is unfilled it holds no host byte, so its WR would only rewrite the line with what the decoder
already returns. A read that passes over it to the DRAM joins its wait row, as a read looked up before an allocation
does, so that read is ordered before every host byte merged into entry 63 later. Without the wait row, a younger
read forwarded from entry 63 could miss a byte that an older read saw after the WR. A host write dropping entry 63
takes the entry behind it as predecessor and every pending read of the line into its wait row, which covers what
entry 63 still waited for. The two cases are directed tests of the queue testbench,
``test_read_skips_unfilled_scrub_writeback`` and ``test_host_write_drops_unfilled_scrub_writeback``.
