Design review
=============

The plan was reviewed twice by reviewers who had no part in it and saw only the requirements and the plan. Each row
below is a failing case they showed, with its severity, the fix taken (or the reason for none), and the test or run
that covers it. Rows whose unit is not built yet name the test planned for it.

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
DR-12  All-bank refresh closes a rank about 101 cycles, so     high     Isolation planned in same-bank refresh mode.         planned with same-bank refresh
       the isolation tail fails.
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
