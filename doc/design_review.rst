Design review
=============

The plan was reviewed twice before its RTL was written, and once more after later changes to the architecture, by
reviewers who had no part in it and saw only the requirements and the plan. Each row below is a failing case they
showed, with its severity, the fix taken (or the reason for none), and the test or run that covers it. Rows whose
unit is not built yet name the test planned for it.

First review
------------

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
DR-1   Write drain never ends: partial writes whose fills      high     Watermarks count only writes that can progress.      top: ``test_random_mix`` and
       cannot issue in write mode, a capped writer, a PRE               Fills are ordinary reads in either direction. Write  ``test_random_same_line_storm`` drain
       refused for an earlier partition's read hit, a steady            mode ends at WM_LOW, after WM_HIGH - WM_LOW WRs,     partial writes under the cycle watchdog;
       write stream starving floor reads.                               when no write can be picked, or for an urgent read.  b to d are planned with accounting.
DR-2   A capped partition keeps its pool-backed ready bit;     high     Pool only for partitions neither capped nor          front-end checker assertion that a set
       a commit raising a reserve under full occupancy drives           ACT-limited, signed pool, a ready bit also needs a   ready bit is followed by acceptance; the
       the pool negative.                                               free index.                                          capped case needs the accounting unit.
DR-3   A read waiting on a fill that returns uncorrectable     high     Poison bit per write entry; SLVERR on forwarding;    top: ``test_poisoned_fill``;
       gets garbage with OKAY; a full rewrite stays poisoned.           an all-ones byte mask clears it.                     queue: ``test_poisoned_fill``
DR-4   A toggle handshake across the APB crossing replays or   high     Four-phase level handshake; each side ignores the    unit: ``test_regs_unit`` (each reset alone
       invents an access after a reset of one side.                     other until it has seen it low; PSLVERR during core  after odd and even counts and
                                                                        reset.                                               mid-transfer, first-cycle access);
                                                                                                                             top: ``test_apb_reset_mid_traffic``
DR-5   One late PHY read burst is taken as the next read's     high     Sticky fatal PHY error: no further command, SLVERR   unit: ``test_phy_fatal_late_burst``;
       data.                                                            on every read, fills poisoned.                       top: ``test_phy_fatal_late_burst``,
                                                                                                                             ``test_phy_fatal_missing_burst``
DR-6   PRE, REF or RFM in the same cycle as a column command   high     S1b drops a row pick on the column pick's bank; S2   timing-checker checker assertions; the
       to the same bank or rank.                                        refuses maintenance and PRE on a bank or rank with   device model checks every command in every
                                                                        a column command or ACT that cycle.                  top-level test
DR-7   One ID streaming reads gets one beat per three cycles.  high     A successor is released when its predecessor is      top: ``test_throughput_sequential_read``
                                                                        taken by the R arbiter; skid buffer keeps order.     (single ID)
DR-8   An idle partition returns with a stale virtual time.    high     Idle partitions clamped to the smallest backlogged   planned with the accounting unit
                                                                        virtual time.
DR-9   A row-hit stream keeps PREab from fitting, so REFab     high     Urgent refresh and RFM-pending also mask column      top: the device model's refresh deadline
       misses its deadline.                                             picks.                                               check in ``test_throughput_sequential_read``
DR-10  The S2 issue loop is about 45 gate levels.              high     Registered 4-bit earliest-slot codes, fixed lane     not yet shown: S2 maps to 27 ASAP7
                                                                        order, precomputed counter loads.                    cells (README known issues)
DR-11  The S1 pick with partition order is about 36 levels.    high     S1 split into S1a and S1b with an "older and same    not yet shown: S1b is estimated at
                                                                        partition" matrix; masks over two cycles.            about 30 levels (README known issues)
DR-12  All-bank refresh closes a rank about 101 cycles, so     high     Same-bank refresh mode. Among urgent sets, those     unit: the urgent-set order test in
       the isolation tail fails.                                        without a read of an urgent partition go first.      ``dv/unit/ecc/test_refresh.py``; the
                                                                                                                             isolation target is not yet measured
DR-13  Two ACTs a cycle on two ranks overflow one tracker      high     One tracker RAM per rank, no event queue.            planned with the row-hammer tracker
       RAM's event queue.
====== ======================================================= ======== ==================================================== ==========================================

Second review
-------------

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
SR-1   A read waiting on a partial write's fill hangs, because high     Fills are ordinary reads and issue in either         top: ``test_two_merged_partials``;
       fills issued only in write mode and an urgent read               direction. A read waiting on an entry with an        queue: ``test_partial_write_fill_merge``;
       ends write mode.                                                 unsent predecessor forces write mode.                the forced case is planned
SR-2   A fill returning after the entry's mask became all      high     The WR waits for the outstanding fill; a fill that   ordering model case M1-4; queue:
       ones poisons acknowledged data, or lands in a reused             returns to a full entry is discarded with its error. ``test_fill_outstanding_holds_wr``
       entry.
SR-3   A partition that cannot reach its floor ends every      medium   A batch entered at WM_HIGH sends at least            planned with the accounting unit (urgent
       write batch, so no tenant's writes drain.                        MIN_WR_BATCH WRs before an urgent read ends it.      is always low until then)
SR-4   Two same-ID reads of one line see it go back in time.   high     A WR waits for every older read of its line that     ordering model cases M1-2, M1-3, M2-1;
                                                                        has not sent its RD; waiting reads of one entry      queue: ``test_wr_waits_for_older_reads``,
                                                                        forward oldest first.                                ``test_forwards_oldest_first``
SR-5   The hit-streak cap allows a PRE but hits keep winning   high     At the cap the bank's column candidates are removed  planned directed test (test plan)
       the column pick, so the PRE never fits.                          until its PRE has been sent.
SR-6   Virtual times of backlogged partitions drift apart      high     Each backlogged partition's virtual time is held     planned with the accounting unit
       until the modular compare inverts.                               within a fixed distance of a common virtual time.
====== ======================================================= ======== ==================================================== ==========================================

Third review
------------

This review covered partition accounting, refresh postponement and pull-in, same-bank refresh, the row-hammer tracker
and RFM, the registered AXI ready outputs with their hold registers, and writes after a fatal PHY error. We
recomputed the budgets, and these hold: at most 47 DRAM clocks between the ACT that sets a pending bit and the last
ACT that cannot see it, a ceiling overshoot of 6 cycles of charges away from a commit (TR-9), at most 11 ACTs past
the limit against the stated 12, a virtual-time spread under 2^28 + 2^23 (at most 518 x 4096 per cycle, Vmin three
cycles old) against a half range of 2^31, and a blocked rank drained and refreshed well inside one tREFI (1,267
cycles). A held request whose partition becomes capped waits on its reserve as specified. An RFM can never meet a
tracker update of a bank it covers, because the RFM needs the bank closed for tRP and the update ends three cycles
after its ACT, well inside tRAS. A refresh and an RFM on one set run one after the other. None of these gave a fault.

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
TR-1   Reads hang after a fatal PHY error. A read queued       high     From the error on, every read without an issued RD,  open
       without its RD, a read waiting on a successor entry              and every AR taken later, completes with SLVERR in
       and every AR taken after the error have no path to an            ID order through the return buffer. The interface
       R beat, so their IDs block for good.                             states ``rd_part_ready`` after the error as it does
                                                                        for writes.
TR-2   A locked entry whose WR pick S2 dropped is capped       high     A locked entry's WR is treated as already picked     open
       before it is picked again. A read waiting on its                 and ignores cap and ACT limit. The force counts only
       successor forces write mode to the window's end, and             predecessors whose WR can be picked.
       reads of every partition stall.
TR-3   RH_THRESHOLD 1 with tRCD 48. Every ACT makes its bank   high     The pending bit masks ACTs at once and column        open
       pending, the read's RD is masked, RFMsb clears the               commands only once tRAS has passed since the bank's
       bit and the next ACT sets it again. The read never               ACT, so the read that opened the row is served. The
       returns.                                                         interface rule is reworded to match.
TR-4   Error reads bypass the reserves. A capped partition's   high     An error request is admitted like any request of     open
       same-ID error reads queue behind its stuck read, take            its partition (reserve or positive pool, with cap
       all 60 indexes and keep every other partition's                  and ACT limit ignored) and counts in occ(p).
       reserve unmet until the window ends.
TR-5   A capped partition's four partial writes hold fill      high     A fill index is taken only while the partition is    open
       indexes 60 to 63 until the window ends. Another                  neither capped nor ACT-limited, and an unpicked
       partition's partial write gets no fill, and its reads            fill gives its index back when its partition becomes
       of that line wait as long.                                       so.
TR-6   Same-bank refresh under load. Every set is postponed    high     A set at its budget is refreshed at its own slot,    unit: the same-bank tests in
       to POSTPONE_MAX, one tREFI tick makes all eight urgent           j x tREFI / 8 after the common tick, before the      ``dv/unit/ecc/test_refresh.py``
       together and all 64 banks are blocked at once. The               next tick makes it urgent, so one set is blocked at
       isolation tail fails as in DR-12.                                a time. In all-bank mode the ranks are tREFI / 2
                                                                        apart.
TR-7   A core reset a few cycles after an RD. The burst        medium   Read bursts are ignored and not checked until        open
       arrives after the reset has ended, none is due, so               STATUS.INIT_DONE rises again.
       PHY_FATAL is set at once and stays until the next
       core reset.
TR-8   A partition that is urgent but cannot be served         medium   Only partitions that are urgent and neither capped   open
       (capped with FLOOR_PCT above CEIL_PCT, or ACT-limited            nor ACT-limited end write batches and order urgent
       with only row misses) ends every write batch after               refresh. A commit with any FLOOR_PCT above its
       MIN_WR_BATCH WRs, so batches shrink from 24 to 8.                CEIL_PCT is refused.
TR-9   A commit lowers CEIL_PCT from 100 to 0. For one or two  low      The capped compare takes its limit from the staged   open
       cycles after the boundary the registered product is              values two cycles before the boundary, so the new
       the old one, so usage reaches 8 cycles of charges                ceiling holds from the first cycle.
       against the stated bound of 6.
TR-10  After a fatal PHY error no REF issues, so the refresh   low      Refresh and RFM obligations end at the fatal error,  open
       rule, stated to hold whatever the load, fails about              and the device model stops checking them there.
       (POSTPONE_MAX + 1) x tREFI later.
TR-11  RH_THRESHOLD lowered under traffic (4096 to 100) while  low      RH_CFG takes writes only while CTRL.ENABLE is low.   open
       a row has count 200. The bank stays unmitigated until
       that row is next activated, and the rule names no
       threshold for ACTs made before the write.
====== ======================================================= ======== ==================================================== ==========================================

Worked cases for the rows that need more room:

- TR-1. Reads of IDs 1 and 2 wait for a bank that a refresh has closed when a burst goes missing. PHY_FATAL is set
  and no command issues again. Both reads keep their indexes, which are freed only at the R handshake, and nothing
  in the plan completes a read without its burst. A later AR of ID 1 waits behind the first. After 60 such reads
  every index is held and the next AR is held at the head of the channel for good.
- TR-2. Partition 1 (RESERVE 4) writes line L in full. Its WR is picked, which locks the entry, and S2 drops the
  pick (a slot past 7, or ``phy_ready`` low) in the last cycles before partition 1's cap reaches S1a. The WR is not
  picked again before the window ends. Partition 1 then writes part of L, which takes a successor entry, and reads L,
  which waits on it and raises ``wq_sched_force_write``. If "no write can be picked" ends each forced batch instead,
  the mode flips every few cycles and reads lose most of their slots to turnarounds.
- TR-3. At RH_THRESHOLD 1 the pending bit is set by every ACT. S1a sees it three cycles after the ACT, so only an RD
  that issues within 47 clocks of the ACT escapes the mask. With tRCD 48 none does, and ACT, PREsb and RFMsb repeat
  with no RD. With tRCD 42 and the ACT at slot 0 to 5, the RD issues after its bank became pending, which the
  interface forbids at any threshold.
- TR-4. Partition 1 (CEIL_PCT 1, WINDOW_LEN 256) is capped with one read of ID 7 queued. It then sends 59 reads of
  ID 7 with misaligned addresses. Each takes an index and keeps it behind the capped read. Partition 2 (RESERVE 8)
  has no read queued, yet no entry is free, so its bit stays clear until the window ends.
- TR-6. At the tick T all eight sets fall due and every bank is blocked. Write recovery (CWL + 8 + tWR, 126 clocks)
  drains in about 16 cycles. The refresh unit holds one request at a time, PREsb and then REFsb after tRP, about 6
  cycles per set, so the eighth REFsb issues near T + 64 and its set is free near T + 107 (tRFCsb is 43 cycles).
  This repeats every tREFI. A bank is blocked about 7% of the time, and refresh alone adds about 75 cycles at the
  99th percentile, against a bound of three times an idle read latency of about 25 cycles.
- TR-8. Partition 1 (FLOOR_PCT 10, ACT_LIMIT 2, ACT window 128 cycles) reads only row misses. Two misses give it
  48 clocks per ACT window against a floor share of 102, so it is urgent throughout while its reads wait for the
  next ACT window. Each batch entered at WM_HIGH ends after 8 WRs instead of WM_HIGH - WM_LOW, which triples the
  write-to-read turnarounds (about 6 idle cycles each at the reset timings) for every tenant.
