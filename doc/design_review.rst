Design review
=============

The plan was reviewed twice before its RTL was written, and once more after later changes to the architecture, by
reviewers who had no part in it and saw only the requirements and the plan. Each row below is a failing case they
showed, with its severity, the fix taken (or the reason for none), and the test or run that covers it. A section
of faults found by reading the landed RTL and testbench sits between the second and third reviews.

First review
------------

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
DR-1   Write drain never ends: partial writes whose fills      high     Watermarks count only writes that can progress.      top: ``test_random_mix``,
       cannot issue in write mode, a capped writer, a PRE               Fills are ordinary reads in either direction. Write  ``test_random_same_line_storm`` (a),
       refused for an earlier partition's read hit, a steady            mode ends at WM_LOW, after WM_HIGH - WM_LOW WRs,     ``test_capped_writer_does_not_hold_write_mode``
       write stream starving floor reads.                               when no write can be picked, or for an urgent read.  (b),
                                                                                                                             ``test_write_miss_precharge_beside_read_hits``
                                                                                                                             (c),
                                                                                                                             ``test_floor_reads_beside_write_stream``
                                                                                                                             (d)
DR-2   A capped partition keeps its pool-backed ready bit; a   high     Pool only for partitions neither capped nor          top:
       commit raising a reserve under full occupancy drives             ACT-limited, signed pool, a ready bit also needs a   ``test_reserve_raised_under_full_occupancy``,
       the pool negative.                                               free index.                                          ``test_ceiling_beside_normal_partition``;
                                                                                                                             front-end checker assertion that a set
                                                                                                                             ready bit with a matching request is
                                                                                                                             accepted
DR-3   A read waiting on a fill that returns uncorrectable     high     Poison bit per write entry; SLVERR on forwarding; an top: ``test_poisoned_fill``; queue:
       gets garbage with OKAY; a full rewrite stays poisoned.           all-ones byte mask clears it.                        ``test_poisoned_fill``;
                                                                                                                             top: ``test_ecc_poison_rules``
DR-4   A toggle handshake across the APB crossing replays or   high     Four-phase level handshake; each side ignores the    unit: ``test_regs_unit`` (each reset alone
       invents an access after a reset of one side.                     other until it has seen it low; PSLVERR during core  after odd and even counts and
                                                                        reset.                                               mid-transfer, first-cycle access); top:
                                                                                                                             ``test_apb_reset_mid_traffic``
DR-5   One late PHY read burst is taken as the next read's     high     Sticky fatal PHY error: no further command, SLVERR   unit: ``test_phy_fatal_late_burst``; top:
       data.                                                            on every read, fills poisoned.                       ``test_phy_fatal_late_burst``,
                                                                                                                             ``test_phy_fatal_missing_burst``
DR-6   PRE, REF or RFM in the same cycle as a column command   high     S1b drops a row pick on the column pick's bank; S2   timing-checker checker assertions; the
       to the same bank or rank.                                        refuses maintenance and PRE on a bank or rank with a device model checks every command in every
                                                                        column command or ACT that cycle.                    top-level test
DR-7   One ID streaming reads gets one beat per three cycles.  high     A successor is released when its predecessor is      top: ``test_throughput_sequential_read``
                                                                        taken by the R arbiter; skid buffer keeps order.     (single ID)
DR-8   An idle partition returns with a stale virtual time.    high     Idle partitions clamped to the smallest backlogged   unit: ``dv/unit/acct`` wrap cases at a
                                                                        virtual time.                                        24-bit virtual time,
                                                                                                                             ``dv/unit/acct_smoke``
DR-9   A row-hit stream keeps PREab from fitting, so REFab     high     Urgent refresh and RFM-pending also mask column      top:
       misses its deadline.                                             picks.                                               ``test_row_hits_until_refresh_urgent``
                                                                                                                             under the device model's refresh bounds
DR-10  The S2 issue loop is about 45 gate levels.              high     Registered 4-bit earliest-slot codes, fixed lane     ``make synth TOP=qdc_timing_checker``: an
                                                                        order, precomputed counter loads.                    earlier run gave S2 +689 ps from the
                                                                                                                             unit's ports and +1,238 ps from its flops,
                                                                                                                             and the whole design then met timing with
                                                                                                                             +583 ps. On this release's RTL, with the
                                                                                                                             bank machines flattened, the unit meets with
                                                                                                                             +495 ps at depth 44 (README). The whole
                                                                                                                             design at the start of this release failed
                                                                                                                             by 1,255 ps on the fan-out of ``phy_ready``.
                                                                                                                             With ``phy_ready`` gating only the chosen
                                                                                                                             slots and the bank machines flattened, the
                                                                                                                             whole design (``make synth``) meets with
                                                                                                                             +525 ps and S2 within it with +638 ps at
                                                                                                                             depth 48.
DR-11  The S1 pick with partition order is about 36 levels.    high     S1 split into S1a and S1b with an "older and same    ``make synth TOP=qdc_scheduler``: an
                                                                        partition" matrix; masks over two cycles.            earlier run gave S1a +1,146 ps and S1b
                                                                                                                             +379 ps from the unit's ports and S1b
                                                                                                                             +680 ps from its flops, with the whole
                                                                                                                             design at +583 ps. With the row-miss grant
                                                                                                                             the unit gives S1a +723 ps at depth 39 and
                                                                                                                             S1b +347 ps at depth 44 (README). In the
                                                                                                                             whole design of this release (``make
                                                                                                                             synth``) S1a has +1,191 ps at depth 39 and
                                                                                                                             S1b +525 ps at depth 49, the design's worst
                                                                                                                             path.
DR-12  All-bank refresh closes a rank about 101 cycles, so the high     Same-bank refresh mode. Among urgent sets, those     top: ``test_isolation_same_bank_refresh``,
       isolation tail fails.                                            without a read of an urgent partition go first. The  ``test_isolation_all_bank_refresh``, and
                                                                        writes of a batch that an urgent read waits on are   the three priority-reader isolation tests.
                                                                        outside the lag hold until the batch has sent        Both all-bank tests miss the target
                                                                        MIN_WR_BATCH WRs, because batches of lag-held writes (README known issues). The lag-hold
                                                                        took up to 124 cycles for their 8 WRs. An urgent     exemption has no directed test.
                                                                        read takes its PRE and ACT during a write batch, so
                                                                        its row miss overlaps the batch, and may close a
                                                                        row protected for a read of a partition that is not
                                                                        urgent.
DR-13  Two ACTs a cycle on two ranks overflow one tracker      high     One tracker RAM per rank, no event queue.            unit: the DR-13 case of
       RAM's event queue.                                                                                                    ``dv/unit/tracker``; top:
                                                                                                                             ``test_act_burst_after_refresh``
====== ======================================================= ======== ==================================================== ==========================================

Second review
-------------

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
SR-1   A read waiting on a partial write's fill hangs, because high     Fills are ordinary reads and issue in either         top: ``test_two_merged_partials``,
       fills issued only in write mode and an urgent read ends          direction. A read waiting on an entry with an unsent ``test_forced_write_mode``; queue:
       write mode.                                                      predecessor forces write mode.                       ``test_partial_write_fill_merge``
SR-2   A fill returning after the entry's mask became all ones high     The WR waits for the outstanding fill; a fill that   ordering model case M1-4; queue:
       poisons acknowledged data, or lands in a reused entry.           returns to a full entry is discarded with its error. ``test_fill_outstanding_holds_wr``
SR-3   A partition that cannot reach its floor ends every      medium   A batch entered at WM_HIGH sends at least            top: ``test_min_write_batch``,
       write batch, so no tenant's writes drain.                        MIN_WR_BATCH WRs before an urgent read ends it.      ``test_floor_reads_beside_write_stream``
SR-4   Two same-ID reads of one line see it go back in time.   high     A WR waits for every older read of its line that has ordering model cases M1-2, M1-3, M2-1;
                                                                        not sent its RD; waiting reads of one entry forward  queue: ``test_wr_waits_for_older_reads``,
                                                                        oldest first.                                        ``test_forwards_oldest_first``
SR-5   The hit-streak cap allows a PRE but hits keep winning   high     At the cap the bank's column candidates are removed  top: ``test_hit_streak_cap``,
       the column pick, so the PRE never fits.                          until its PRE has been sent.                         ``test_hit_streak_cap_urgent``
SR-6   Virtual times of backlogged partitions drift apart      high     Each backlogged partition's virtual time is held     accounting checker assertion on the clamp;
       until the modular compare inverts.                               within a fixed distance of a common virtual time.    unit: ``dv/unit/acct`` wrap cases
====== ======================================================= ======== ==================================================== ==========================================

Review of the landed main path
------------------------------

Reading the RTL and testbench of the landed main path turned up the faults below.

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
RV-1   A fatal PHY error stops the write side. No WR issues,   high     Held writes are freed without a WR and lost. A write queue:
       write entries are never freed, and once the write queue          accepted after the error completes with SLVERR and   ``test_fatal_error_with_full_write_queue``,
       is full AWREADY and WREADY stay low and writes back up           takes no entry. Fills do not issue, and reads        ``test_random_fatal_error``; top:
       into the mesh.                                                   waiting on an entry complete with SLVERR.            ``test_writes_after_phy_fatal``,
                                                                                                                             ``test_phy_fatal_with_write_queue_full``
RV-2   ARREADY, AWREADY and WREADY are combinational from the  medium   The three READY outputs come from flops. A request   top: ``test_held_read``,
       request's fields and the partition ready bits, an                whose partition bit was clear is taken into a        ``test_held_write``,
       input-to-output path through every instance at the mesh          one-entry hold register per channel and the channel  ``test_raw_requests_mix``,
       port.                                                            stops until it has its entry.                        ``test_aw_before_w``, ``test_w_before_aw``
                                                                                                                             and the throughput tests; the SDC times
                                                                                                                             the READY ports as flop-to-port paths
RV-3   wq_fe_install_ready is combinational from the front     low      The write queue registers the fill merge and drives  queue:
       end's decode register.                                           install ready from that register.                    ``test_install_ready_from_registered_state``
RV-4   A read matching an entry on which an older DRAM read    low      The note is changed: the older read sends its RD     queue:
       waits is forwarded at once, against the                          before the entry's WR, so forwarding at once keeps   ``test_forward_while_older_reads_wait``;
       microarchitecture note.                                          every outcome rule. Both ordering models now default make model
                                                                        FWD_WAITS_FOR_PENDING to false and run clean.
RV-5   The timing checker has no testbench of its own.         medium   dv/unit/timing drives random and directed picks      unit: ``dv/unit/timing``; mutants M16 to
                                                                        against a model of every timing rule and checks that M20 killed
                                                                        each legal pick issues at its earliest slot.
RV-6   The mutants of the front end, scheduler and timing      medium   The timing checker's rows run against its unit       ``make mutants``: M01, M04, M11 to M14,
       checker are not run.                                             testbench. Each front-end and scheduler row builds   M32 to M34 killed by ``test_kill``, M03
                                                                        a top-level simulator of its own at -O0 through      proved equivalent by eqy
                                                                        ccache and runs a short directed test.
RV-7   The directed tests for the forced write mode (SR-1) and medium   Both written from the interface's Scheduling         top: ``test_forced_write_mode``,
       the hit-streak cap (SR-5) are not written.                       section.                                             ``test_hit_streak_cap``,
                                                                                                                             ``test_hit_streak_cap_urgent``
RV-8   A WM_HIGH above the 63 host write entries never starts  low      SCHED_WM takes WM_HIGH 1 to 63, WM_LOW below it and  unit: ``slave_errors`` (regs)
       a write batch by itself.                                         MIN_WR_BATCH up to WM_HIGH - WM_LOW, and gives
                                                                        PSLVERR otherwise.
RV-9   After a reset of either side, the APB side links up on  high     The APB side flips a phase bit whenever it drops     ``make formal``:
       a ready the core gave to an earlier alive level. It              alive, and the core returns the phase of the alive   ``apb_access_not_replayed``,
       aborts a transfer with PSLVERR that the core still               level it last acted on beside its link status. Alive ``apb_okay_after_access``; unit:
       performs, and the next transfer then takes that                  rises and the link comes up only on the present      ``test_regs_unit`` at each pclk period;
       access's acknowledge without its own access (a lost              phase, a transfer is aborted only on a core reset,   top: ``test_core_reset_mid_traffic``,
       write) or is performed twice.                                    and each side reads the other through a valid bit    ``test_apb_reset_mid_traffic``
                                                                        after its own reset.
RV-10  No RD or WR issues for thousands of cycles at HIT_CAP 1 high     The write hold, the last pick of a hit streak and    top: ``test_liveness_hit_cap_one``,
       under random traffic. With one WR left in the batch,             the reserved-ACT priority take their alternate       ``test_liveness_hit_cap_three``
       the write hold and a bank's last hit-streak pick are             cycles from one shared phase flop. The two ranks'
       each offered every other cycle, each from its own flop,          ACT turn passes on each tie instead of each cycle.
       and settle in opposite cycles, so the write hit is
       never picked.
RV-11  A RD carries auto-precharge while another read of its   medium   The bank unit withholds auto-precharge from a bank   top:
       row is queued, when the pick of the cycle before it to           whose pick of the cycle before shows no issue on the ``test_liveness_auto_precharge_last_read``
       that row was dropped in S2. The row summary had masked           column lane.
       the dropped pick as if it issued, and a second ACT
       follows.
RV-12  A batch entered by force or after 2 x WM_HIGH RDs has   high     Every batch sends one WR, and a batch entered at     top:
       no minimum. While an urgent read waits it holds every            WM_HIGH or after the long read phase MIN_WR_BATCH    ``test_liveness_writes_beside_urgent_reader``,
       WR and ends in its first cycle, so writes below WM_HIGH          WRs, before an urgent read ends it or holds its WRs. ``test_liveness_forced_batch_urgent_read``;
       never drain and forced write mode turns over every               A forced batch does not yield to urgent reads.       ``make formal``: ``drain_batch_sends_wr``;
       cycle with no WR. MIN_WR_BATCH 0 does the same for                                                                    drain checker ``a_batch_sends_wr``
       every batch.
RV-13  A read waits without bound on another partition's       high     An entry that a read of another partition is         top:
       partial write. The writer is capped or ACT-limited, so           forwarded from is marked at the lookup. Its fill is  ``test_limits_capped_partial_write_forwarded``;
       its entry requests no fill and the read queue withdraws          requested and kept whatever the writer's cap or ACT  queue:
       a fill it holds, while the read waits to be forwarded            limit, and the scheduler lets the fill's PRE, ACT    ``test_capped_fill_for_other_partition_read``
       from the entry. With CEIL_PCT 1 the read waits to the            and RD pass both. The fill is charged to the writer.
       window end.
RV-14  A CEIL_PCT 0 partition is uncapped for two cycles at    high     A PART_CFG write with CEIL_PCT 0 or ACT_LIMIT 0      top: ``test_limits_zero_ceiling_refused``,
       every window boundary, because the cap is cleared there          gives PSLVERR with no effect. The cap at the         ``test_limits_zero_act_limit_refused``;
       and its compare is gated off in the first cycle. Its             boundary and in the first cycle follows CEIL_PCT 0   unit: ``partition_commit`` (regs)
       ready bits rise, and over 70 windows it takes every              alone, where usage is zero, and the ACT-limited bit
       read entry. An ACT-limited bit is one cycle stale after          of an ACT window's first cycle follows the cleared
       each ACT-window boundary.                                        count.
RV-15  A row miss whose own PRE or ACT charge reaches the      high     A cap or ACT limit ends no grant. The owner's ACT    top:
       ceiling never completes. At WINDOW_LEN 256 and both              and column command pass the cap and the ACT limit    ``test_limits_capped_row_miss_completes``,
       costs 255 with CEIL_PCT 1, each window the PRE or ACT            and are charged, so a started row miss completes.    ``test_rowmiss``; scheduler checker:
       caps the partition, the grant ends, and another                  The specification states the added usage and ACTs    release causes and gates
       partition takes the bank. The ACT limit does the same            past the limits.
       to a reservation.
RV-16  Every pool-backed bit of a ready vector clears for a    low      Only a take at or above the partition's reserve,     top: ``test_pool_bits_on_reserve_take``;
       cycle when a partition takes an entry below its                  which raises max(occ, RESERVE), counts against the   ``make formal``:
       reserve, because any accepted request counted against            pool.                                                ``credit_pool_not_negative``
       the pool.
RV-17  A write allocated behind a DRAM read of its line from a medium   Not fixed. Lifting the cap from such a read would    not covered
       capped or ACT-limited partition waits for that read's            need, in the write queue, the partition of every
       RD, so its entry stays taken until the other                     read that a write entry waits on. The same-ID order
       partition's window ends. A read with the same ID as an           is an interface rule.
       earlier read of a capped partition waits for it in AR
       order.
RV-18  A core reset of 2 to 7 cycles that the APB side has not medium   A core loss seen in the first two cycles of a        unit: ``short_core_reset_first_access``
       yet seen. An access started just after it begins on the          request was sampled before the request rose, so the  (regs) at each pclk period;
       stale link, is aborted when the core loss arrives and            request is handed again on the rebuilt link instead  ``make formal``:
       answers PSLVERR, although the core never performed it,           of failing.                                          ``apb_access_not_replayed``,
       and a write is lost.                                                                                                  ``apb_okay_after_access``; top:
                                                                                                                             ``test_apb_after_short_core_reset``
RV-19  An error write with AxLEN above 0 while all 16 B slots  high     The remaining beats of an error burst are drained    top:
       are owed. The pair waits for a B slot, and WREADY stays          while the pair waits in the hold registers, and the  ``test_error_write_beats_behind_full_b``;
       low for its remaining beats until BREADY rises, so a             write takes its B slot after its last beat.          fe_write checker ``a_drain_wready``;
       master that finishes its burst before taking B hangs.                                                                 ``make formal``: ``fe_write_b_in_order``,
                                                                                                                             ``fe_write_b_within_bound``
RV-20  An RFMab starts while a bank set of its rank owes a     high     An RFM goes ahead of an urgent refresh of a unit it  top: ``test_rfm_before_refresh_deadline``,
       refresh before the next tREFI boundary. The RFM holds            covers only while that refresh still fits after the  with the device model's deadline check at
       the rank for tRFC and the refresh issues after its               RFM's tRFC or tRFCsb with 24 cycles to spare.        every clock
       deadline (POSTPONE_MAX 0, tRFC 300, tREFI 640).                  Otherwise the RFM waits, and an RFM sequence whose
                                                                        own refresh becomes late turns into a refresh
                                                                        sequence.
RV-21  RH_CFG written with reserved bits set (0xFFFF). The     low      RH_THRESHOLD is the 14-bit field [13:0], and only    unit: ``slave_errors`` (regs); top:
       range check took 16 bits of write data and refused the           its lower bound of 2 is checked.                     ``test_rh_cfg_reserved_bits``
       write with PSLVERR.
RV-22  Weights 4:3:2:1, partition 3 sends only row conflicts   medium   The idle timer also waits on a queued request for    top:
       to one bank group of rank 0, partitions 0 to 2                   another row of the bank, in either direction, that   ``test_fairness_one_bank_group_on_weight_1``,
       two-column rows in bank groups of their own, 75% reads.          can be served. That request closes                   ``test_fairness_weights_6_2_2_2``
       An idle precharge, charged to no partition, closed rows          the row with its own PRE, which is charged.
       for misses that had waited through a write batch or a
       read phase. Partitions 0 to 2 got about 7% of their
       PREs free and partition 3 about 1%, so partition 3
       received 0.098 to 0.0996 of DRAM time on most seeds
       against 0.100.
RV-23  ACT_LIMIT 1 for partition 2, whose two reads to closed  high     A capped partition's request, or an ACT-limited      top:
       banks wait for their ACT window. Partition 3's writes            partition's row miss without a grant, counts as no   ``test_limits_act_limited_misses_leave_write_batch``,
       then get no WR for thousands of cycles, because the              waiting work in S1a's drain, miss and idle-timer     ``test_limits_act_limited_miss_leaves_hit_streak``
       held misses count as reads that can be served and read           summaries, in the write queue's progress count or in
       mode waits for RDs that never come. With HIT_CAP 4, a            the refresh unit's queued banks.
       held miss in a bank also ends every hit streak there,
       so other partitions' hits to the open row wait for a
       refresh to close it.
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
TR-1   Reads hang after a fatal PHY error. A read queued       high     No hang was found in the RTL: every such read        queue:
       without its RD, a read waiting on a successor entry and          completes with SLVERR in ID order. The interface now ``test_fatal_error_reads_of_one_bank``;
       every AR taken after the error have no path to an R              states it, and after the error cap and ACT limit no  top: ``test_reads_after_phy_fatal``,
       beat, so their IDs block for good.                               longer clear a rd_part_ready bit.                    ``test_capped_read_credit_after_phy_fatal``
TR-2   A locked entry whose WR pick S2 dropped is capped       high     A locked entry's WR is picked again despite the cap  not covered by a directed test
       before it is picked again. A read waiting on its                 and the ACT limit. The scheduler keeps its own copy
       successor forces write mode to the window's end, and             of the lock bits, set by the WR pick and cleared
       reads of every partition stall.                                  when the entry leaves.
TR-3   RH_THRESHOLD 1 with tRCD 48. Every ACT makes its bank   high     RH_THRESHOLD starts at 2, so the ACT that opens a    unit: ``slave_errors`` (regs); top:
       pending, the read's RD is masked, RFMsb clears the bit           row for its first read never makes the bank pending. ``test_rh_threshold_two``
       and the next ACT sets it again. The read never returns.          The rule applies from the sixth cycle after the ACT
                                                                        that reached the threshold.
TR-4   Error reads bypass the reserves. A capped partition's   high     An error read is admitted like any read of its       top: ``test_error_reads_within_reserves``
       same-ID error reads queue behind its stuck read, take            partition (reserve or positive pool, with cap and
       all 60 indexes and keep every other partition's reserve          ACT limit ignored) and counts in occ(p) until its R
       unmet until the window ends.                                     handshake.
TR-5   A capped partition's four partial writes hold fill      high     An entry of a capped or ACT-limited partition        queue:
       indexes 60 to 63 until the window ends. Another                  requests no fill, and a fill request not yet taken   ``test_capped_partition_takes_no_fill_index``,
       partition's partial write gets no fill, and its reads            by the read queue is withdrawn. A fill already in    ``test_capped_fill_request_withdrawn``
       of that line wait as long.                                       the read queue keeps its index.
TR-6   Same-bank refresh under load. Every set is postponed to high     A set at its budget is refreshed at its own slot, j  unit: the same-bank tests in
       POSTPONE_MAX, one tREFI tick makes all eight urgent              x tREFI / 8 after the common tick, before the next   ``dv/unit/ecc/test_refresh.py``; top:
       together and all 64 banks are blocked at once. The               tick makes it urgent, so one set is blocked at a     ``test_refresh_postponed_same_bank``; the
       isolation tail fails as in DR-12.                                time. In all-bank mode the ranks are tREFI / 2       isolation target is met (DR-12)
                                                                        apart.
TR-7   A core reset a few cycles after an RD. The burst        medium   Read bursts are checked from the first RD after a    unit:
       arrives after the reset has ended, none is due, so               core reset, so a stale burst is dropped without an   ``test_phy_fatal_early_and_unexpected``;
       PHY_FATAL is set at once and stays until the next core           error.                                               top: ``test_short_core_reset``
       reset.
TR-8   A partition that is urgent but cannot be served (capped medium   A capped or ACT-limited partition is never urgent.   unit: ``partition_commit`` (regs) for the
       with FLOOR_PCT above CEIL_PCT, or ACT-limited with only          A commit with FLOOR_PCT above CEIL_PCT is refused    refused commit. The urgent rule has no
       row misses) ends every write batch after MIN_WR_BATCH            and sets STATUS.COMMIT_REFUSED.                      directed test.
       WRs, so batches shrink from 24 to 8.
TR-9   A commit lowers CEIL_PCT from 100 to 0. For one or two  low      The interface bound is 8 cycles of charges.          top: ``test_reconfigure_at_ceiling``,
       cycles after the boundary the registered product is the                                                               ``test_ceiling_beside_normal_partition``
       old one, so usage reaches 8 cycles of charges against
       the stated bound of 6.
TR-10  After a fatal PHY error no REF issues, so the refresh   low      Refresh and RFM obligations end at the fatal error,  top:
       rule, stated to hold whatever the load, fails about              and the device model stops checking them there.      ``test_phy_fatal_with_write_queue_full``
       (POSTPONE_MAX + 1) x tREFI later.
TR-11  RH_THRESHOLD lowered under traffic (4096 to 100) while  low      RH_CFG takes writes only while CTRL.ENABLE is low.   unit: ``slave_errors`` (regs); top:
       a row has count 200. The bank stays unmitigated until                                                                 ``test_rh_threshold_two``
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

Review of the lag hold
----------------------

An independent review worked the draft ACCT_LAG rule through the Scheduling, Partition accounting, Refresh and row
hammer and Partition reserves sections and the fairness target, at the reset timing and costs. The draft defined the
contending set both by eligibility and by the scheduler's S1a candidates, held ACTs and PREs above one limit and
left the reset value open. The rows below are its findings, with the fix taken in the rule as landed, and two later
findings (LR-16 and LR-17) of the fairness and throughput targets against the landed rule.

====== ======================================================= ======== ==================================================== ==========================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ==========================================
LR-1   Contending is read from the S1a candidates of the last  high     Contending is derived from the queues' scheduler     top:
       cycle. The weight-1 partition's row conflicts wait on            entries in the current direction, not from S1a, so a ``test_fairness_conflict_on_weight_4``,
       tRC or tFAW, so it drops out of the set, Vmin moves up           request that waits on bank timing still counts.      ``test_fairness_conflict_on_weight_1``
       to the others and nobody is held in the case the rule
       was written for.
LR-2   The partition at Vmin has all its work in rank 0 when   medium   A request to a bank set whose eight banks are all    not covered by a directed test
       the rank's REFab falls due at its budget. For about 101          blocked for a refresh or RFM does not contend. Its
       cycles the others get no ACT in rank 1 either, about 8%          partition keeps at most 2 x LAG of its place
       of DRAM time every tREFI.                                        meanwhile (LR-16), so the wait earns no more credit
                                                                        than that.
LR-3   A hammerer at weight 4 gets one ACT per tRC and stays   high     Not fixed. Leaving out requests that wait on their   not covered; the isolation tests hammer at
       at Vmin. The 14 random readers beside it are held to             own bank's timing would also leave out the           weight 1
       its pace and lose about 60% of their DRAM time.                  row-conflict partition of the fairness target. The
                                                                        specification states that a partition held back by a
                                                                        slow partition at Vmin runs at that partition's
                                                                        pace.
LR-4   A capped partition stays backlogged, builds a deficit   high     No change needed. A capped partition is outside the  top: ``test_reconfigure_at_ceiling``,
       over the rest of the window and holds every other                Vmin set and is raised to Vmin every cycle, so it    ``test_ceiling_beside_normal_partition``
       partition after the boundary.                                    builds no deficit.
LR-5   An ACT-limited hammerer stays in the Vmin set, builds a high     An ACT-limited partition does not contend, so it is  top: ``test_act_limit``
       deficit and holds the others at each ACT-window start.           raised to Vmin like a capped one.
LR-6   A partition that rereads lines of one open row is never medium   Not fixed. A column hold would need exemptions of    not covered
       held and takes 12.5% of DRAM time against a 10% share.           its own for the hits that other partitions' PREs
                                                                        wait on. The fairness guarantee in the specification
                                                                        now requires row misses in every saturating
                                                                        partition.
LR-7   An idle reader rejoins level with a capped partition's  medium   Vmin is taken over contending partitions only, and   unit: ``test_idle_partition_rejoins``;
       deficit, far below the contending partitions, and holds          every virtual time below it is raised. Idle, capped  top: both fairness tests
       all of them until it has used the credit.                        and ACT-limited partitions rejoin at that minimum,
                                                                        refresh-blocked and other-direction ones at most 2 x
                                                                        LAG below it (LR-16).
LR-8   The hold compares a current virtual time with a         medium   The partition that set Vmin is excluded by its       accounting checker ``a_lag_progress``,
       registered Vmin, so a lone partition is held after its           registered one-hot, and the hold is registered with  ``a_lag_held_ahead`` and
       own ACT, and a partition stays held for a cycle after            the contending set it was built from. LAG has no     ``a_lag_none_when_idle`` in every
       the one at Vmin leaves.                                          lower limit, because a lone partition is never held. top-level test
LR-9   A held partition keeps activating rows through the      medium   Not fixed. The scheduler cannot tell which fills a   not covered
       fills of its partial writes, which are exempt.                   read of another partition waits on, and holding
                                                                        every fill would stall such reads behind the hold.
                                                                        Fills are still charged, so the lead holds back the
                                                                        partition's other requests.
LR-10  Every write is exempt while write mode is forced, so a  medium   Held writes count for WM_HIGH, WM_LOW and "no write  top: ``test_forced_write_mode``,
       held partition that reads its own partial writes keeps           can be picked" as before, and the specification says ``test_random_mix``
       its other writes going. The rule did not say whether             so. The forced-mode exemption stays, because the
       held writes count for the batch rules.                           write queue reports only that some entry forces
                                                                        write mode.
LR-11  A capped or ACT-limited partition's unsent partial      high     Fixed under RV-13. A fill that a read of another     top:
       write stalls another partition's read of the line until          partition waits on passes the cap and the ACT limit. ``test_limits_capped_partial_write_forwarded``
       the window or ACT window ends.
LR-12  An urgent partition is never held, so its lead grows    medium   No change needed. Every virtual time is clamped into accounting checker ``a_vt_within_span``;
       until the modular compare inverts and it appears behind          [Vmin, Vmin + 2^28] each cycle (SR-6), and LAG x     unit: ``test_virtual_time_wrap``
       everyone.                                                        4096 stays below 2^28.
LR-13  A weight-1 reader at 10% of peak without a floor runs   medium   The specification states that a partition whose      top: ``test_isolation_same_bank_refresh``,
       ahead of its share and is held, so its latency has no            demand exceeds its weighted share is held to it      ``test_isolation_all_bank_refresh``
       bound.                                                           unless its floor covers the demand. The isolation
                                                                        tests give the reader weight 4 and a 15% floor.
LR-14  The draft left open whether a held partition's RD goes  low      The specification names the open row the request     not covered by a directed test
       to a row another partition opened, what an older-line            targets, defines the forced write mode by the
       read is, and whether held requests count for the scrub           Scheduling rule and states that held requests do not
       read's row pick.                                                 count as row work for the scrub read.
LR-15  The reset value was left to be measured, so no test     low      LAG resets to 512. At 32, 96, 256 and 512 the        unit: ``test_regs_unit`` (reset values,
       could check it.                                                  random-read throughput test gave 62.1%, 74.9%,       ``slave_errors``)
                                                                        79.9% and 82.5% of peak, and the weight-1 shares of
                                                                        the fairness tests come closest at 512. No range
                                                                        check, for the reason in LR-8.
LR-16  A partition whose row conflicts lie in one bank group   high     A backlogged partition that is neither capped nor    top:
       of rank 0 drops out of the contending set at its rank's          ACT-limited is raised only to 2 x LAG below Vmin, so ``test_fairness_one_bank_group_on_weight_4``,
       refreshes and whenever its queued work is briefly all            it keeps its place against partitions that the hold  ``test_fairness_one_bank_group_misses_reads_only``,
       in the other direction or sent. Each time it was raised          lets run up to 2 x LAG ahead. Idle, capped and       ``test_fairness_weights_6_2_2_2``
       to the Vmin of the others, which the hold keeps up to            ACT-limited partitions still rejoin at Vmin.
       LAG ahead, and lost that lead. The weight-4 partition
       got 0.256 of DRAM time against 0.40, and the clamp gave
       47% of its virtual-time advance.
LR-17  Random reads with random partitions at weight 1 and no  high     A held partition's ACT or PRE goes in the cycle      top:
       reserves. The partitions that happen to receive more             after one in which no unheld partition offered one   ``test_throughput_random_partitions``,
       reads drift more than LAG ahead and are held in read             of its kind, so the hold reorders row commands       ``test_throughput_random_read``
       mode, their requests fill the queue and the bus idles            without idling a lane. Only a partition more than 2
       in episodes. The lowest of 42 traffic seeds gave 70.3%           x LAG ahead is stopped outright. The same seed gives
       of peak.                                                         80.7%.
====== ======================================================= ======== ==================================================== ==========================================

We also checked the cases the review found safe. A partition at the lowest virtual time with only writes queued in
read mode does not contend and keeps at most 2 x LAG of its place, and a read that waits on a fill or an older
write of its line drops out of the contending set while the commands it needs are exempt. Lowering LAG at a boundary
only holds the partitions between the two limits until Vmin catches up.

Review of the row-miss grant
----------------------------

This review worked the proposed row-miss grant through the Scheduling, Partition accounting, Refresh and row hammer
and Patrol scrub sections and the requirements' targets, at the reset timings and costs. The change was reviewed
against the requirements and the specification only. The rule has three parts. A PRE issued for a request's row
miss reserves the bank's next ACT for that request (the reservation). A row opened by an ACT is not closed by
another request's PRE or by the idle timeout before a column command of that row issues, except for a refresh or
RFM deadline and for forced write mode with no other way to drain (the protection). The PRE is charged to the
request whose row it opened for. A reservation and a protection together make a grant. The fix column says what was
built.

====== ======================================================= ======== ==================================================== ============================================
id     failing case                                            severity fix                                                  covered by
====== ======================================================= ======== ==================================================== ============================================
RM-1   The PRE's own charge caps its partition, or the         high     Built differently under RV-15. The reservation       top: ``test_rowmiss_capped_reserver``,
       partition reaches its ACT limit, before the reserved             survives the cap and the ACT limit, and its owner's  ``test_rowmiss_act_limited_reserver``
       ACT. No release applies, so the bank stays reserved to           ACT still issues.
       the end of the window or ACT window, and through the
       lag hold other partitions' row misses stop as well.
RM-2   The ACT's charge caps its partition before the RD, or   high     Built. The protection ends when its request leaves,  top: ``test_rowmiss_capped_reserver``;
       the scrub fill that opened the row is withdrawn for a            and every grant lapses 48 to 64 cycles after it      scheduler checker: release causes and
       capped partition's write. The protection keeps the row           starts. Under RV-15 the owner's column command       64-cycle bound
       open for a column command that never comes, until the            passes the cap instead of the grant ending.
       bank's refresh deadline.
RM-3   A read holds a reservation when write mode is forced    high     Built differently. A read's reserved ACT goes in     top:
       for a write to the same bank. The read's ACT waits for           either direction, so the forced write mode and the   ``test_rowmiss_forced_write_on_read_row``
       read mode and the write's ACT for the reservation.               reservation no longer wait on each other.
       Reads of every partition stall until the bank's
       refresh.
RM-4   The forced-mode exception applies only when no other    high     Built. While write mode is forced, a request's PRE   top:
       write can drain. A write stream to other banks keeps             may close a protected row.                           ``test_rowmiss_forced_write_beside_write_stream``
       the write that the forcing read waits on off the
       protected row, and reads stall until the bank's refresh
       deadline.
RM-5   A write's grant outlives its batch. The urgent read     medium   Built differently. A write's reservation and         scheduler checker: release causes; no
       that ended the batch, and reads of the write's own row,          protection end when read mode starts, so the batch   directed test
       wait for the next batch, about 70 to 125 cycles against          end does not wait for them.
       an idle read of about 25.
RM-6   The exception names a refresh or RFM deadline, and an   high     Built. A refresh or RFM that stops commands to the   top:
       RFM has none. The ACT that brings a row to RH_THRESHOLD          bank ends its grants, due or not, and the            ``test_rowmiss_refresh_on_reserved_bank``,
       opens it for a RD that the pending bit then masks, and           maintenance lane never waits on a grant.             ``test_rowmiss_rfm_on_reserved_bank``
       the PREsb of the RFM waits for that RD. The bank set
       hangs.
RM-7   Scrub takes grants it cannot complete at the lowest     high     Built. Scrub requests and idle-timeout precharges    top: ``test_rowmiss_fill_withdrawn`` (scrub
       priority. Under saturating traffic its ACT or RD never           take no grant.                                       write-back fills)
       goes, and the bank stays closed to every partition
       until its refresh.
RM-8   A dropped pick counts toward HIT_CAP. At HIT_CAP 1 one  high     Built differently. Once the bank's hit streak has    top:
       dropped RD closes the new row to column commands before          reached HIT_CAP a PRE may close the protected row.   ``test_rowmiss_hit_cap_meets_kept_row``,
       any has issued, and the protection refuses the older                                                                  ``test_hit_streak_cap_urgent``
       request's PRE. The bank freezes until its refresh.
RM-9   The reserved ACT and the protected column command are   medium   Built in part. Reserved ACTs go ahead of other ACTs  top:
       ordered in their partition's place. An urgent read               in at least every second cycle, and every grant      ``test_rowmiss_urgent_wants_reserved_bank``;
       behind a non-urgent grant waits on other partitions'             lapses within 64 cycles, which is the stated bound.  scheduler checker: 64-cycle bound
       traffic, at least 256 cycles in the worked case, so no           Priority for the protected column command was tried
       progress bound can be stated.                                    and raised the isolation p99 from 113 to 121 cycles,
                                                                        so it was not kept.
RM-10  The PRE is charged when it issues, but after a release  low      Built. The PRE is charged at issue to the request it top: ``test_rowmiss_stolen_pre`` (DRAM_TIME
       its row goes to another request, so the charge rule              closes the bank for. Clearing CTRL.ENABLE ends no    against the charge model),
       cannot hold. The releases at CTRL.ENABLE clear and at a          grant. A refresh still ends a reservation, because   ``test_rowmiss_enable_cleared``
       refresh hand a paid PRE to another partition although            the bank set must close, so the PRE's partition can
       no request leaves.                                               then pay for a row miss that another partition uses.
====== ======================================================= ======== ==================================================== ============================================

Worked cases for the rows that need more room:

- RM-1. P1 (weight 1) reads bank B row X while row Y is open. Its PRE issues in cycle n, and the PRE_COST charge
  takes its usage to CEIL_PCT, so it gets no ACT until the window ends (20,000 cycles at reset). P2 reads only
  bank B, row Z. Its read waits on the reservation, P2 stays contending and falls to Vmin, and every partition
  more than LAG ahead of it gets no ACT or PRE for the rest of the window. An ACT limit reached through P1's ACTs
  on other banks during tRP gives the same up to the end of the ACT window.
- RM-2. As RM-1, but the ACT issues and its ACT_COST charge caps P1. R1's RD never issues, and P2 waits until the
  refresh of bank B falls due at its budget, up to (POSTPONE_MAX + 1) x tREFI, about 6,300 cycles at reset. The
  same happens when the fill of entry 63 has opened row X and a partial write of a capped partition drops entry
  63. That fill is withdrawn and the capped write requests none, so nothing targets row X.
- RM-3. R1 (P1) has its PRE on bank B in read mode. A read R3 then arrives that waits on W3, whose older entry W2
  of the line is to bank B row Y and has not sent its WR, so write mode is forced. R1 is a host read and its ACT
  waits for read mode, while W2 needs the bank's next ACT, which is R1's. Forced write mode lasts while W2 is
  unsent (as in TR-2), and only a refresh of the bank releases the reservation.
- RM-4. R1's PRE and ACT of row X have issued in read mode, and write mode is forced as in RM-3 before its RD.
  P4 posts one write a cycle to banks C to H. Some write can always drain, so W2 never closes row X, and R1's RD
  needs read mode. Every read waits for the refresh deadline of bank B.
- RM-5. W1 (P3) has its PRE on bank B in write mode. After MIN_WR_BATCH WRs, an urgent read R4 of P2 to bank B row
  Z ends the batch. W1's ACT waits for write mode and R4 for W1's reservation. While P5 reads other banks, the next
  batch starts after 24 RDs at WM_HIGH, or 80 below it. R4 then also waits for W1's ACT and WR, write recovery
  (CWL + 8 + tWR, 126 clocks), tRP and tRCD. A read of W1's own row waits as well, because the reservation names
  an entry and not a row. If W1's ACT issued before the batch ended, the protection holds row Y open through the
  read phase with the same effect.
- RM-6. RH_THRESHOLD is 2, and row X of bank B has had one ACT since the last mitigation. R1's ACT of row X at slot
  7 of cycle n brings the count to 2. The RD, tRCD later, falls in cycle n + 6, when the bank already takes no
  column command. The RFMsb needs a PREsb, which would close row X before its first column command. In the second
  case a scrub read opens row X, and an owed refresh of the set starts because no host request is queued for it.
  The refresh stops the scrub RD and cannot close row X before its budget, so host requests to the set wait up to
  POSTPONE_MAX x tREFI.
- RM-7. Scrub's PRE goes in a cycle with no partition row command and reserves bank B for the scrub read S (row
  X). P1 then reads bank B row Z and other banks. S's ACT waits for a cycle in which no partition has a row command,
  which saturating traffic never gives, and P1's read of bank B waits on S. If P1's blocked read counts as a row
  command, the two wait on each other with no other traffic at all. After S's ACT, its RD waits in the same way
  while the protection holds row X.
- RM-8. HIT_CAP is 1. R5 (P2, bank B row Y) is older and waits. P1 is ahead in the partition order, so R1's PRE
  and ACT of row X issue. R1's RD is picked in cycle n and S2 drops it (a slot past 7, or ``phy_ready`` low). The
  dropped pick ends the streak, so bank B takes no column command until it is precharged, and the only PRE is
  R5's, which the protection refuses. At HIT_CAP 16, ``phy_ready`` low for 16 cycles after the ACT does the same.
- RM-9. P1 (weight 1) is held, more than LAG x 4096 ahead of Vmin, and row X of bank B is open for its R1. P3
  (weight 4, near Vmin) reads open rows of other banks at one RD a cycle and wins the column lane until its virtual
  time reaches P1's, at least 512 x 4096 / (8 x 1024) = 256 cycles. The urgent P2's read of bank B row Z waits
  throughout, because the protection refuses its PRE. The reserved ACT meets the same order on the row lanes,
  where urgent ACTs to other banks win. With reserved ACTs first, at most 32 reservations per rank and one ACT per
  cycle per rank (tRRD_S 8 and tFAW 32 at reset), a reserved ACT issues within about tRP plus 32 cycles of its
  PRE, outside refresh and RFM.
- RM-10. P1's PRE on bank B is charged PRE_COST at issue. The set's REFsb falls due and releases the reservation,
  and after tRFCsb P2, at a lower virtual time, activates row Z. P1 has paid for P2's row miss, the case the rule
  was written to remove. Charging the PRE to P2 instead would move the charge to P2's ACT, possibly past a cap or
  into the next window, beyond the ceiling bound of Partition accounting. Clearing CTRL.ENABLE leaves every
  accepted request to complete, so its release only does the same.

We also checked the cases the review found safe. A partition that the lag hold stops after its PRE still gets its
ACT and its column command, and a request at Vmin that waits on another partition's grant waits only on commands
that the hold never stops. A partition that becomes ACT-limited after its ACT still sends its column command,
because commands to rows it has open still issue. In auto-precharge mode the bank closes with the auto-precharge
of the last RD or WR to its row, so no PRE reserves it. A read that waits on a write entry has no DRAM command and
takes no grant. When every queued write in forced write mode goes to a bank whose open row waits for a read's RD,
the stated exception lets the write close the row. A fatal PHY error issues no further command, and a core reset
clears the queues that the reservations name.
