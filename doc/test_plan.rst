Test plan
=========

The block is verified against one transaction-level model and one device model, both written from the interface
specification without reading the RTL. Tests drive the ports with cocotbext-axi and cocotbext-apb, check data with
check symbols computed through galois, and run on Verilator with every bound checker and random initial state.

Models
------

- ``dv/qdc_tb/device_model.py`` sits behind the slot interface. Every DRAM clock it checks each timing rule of the
  specification, the refresh deadline and the command-bus occupancy, and it raises on the first violation with the
  rule's name. It stores bursts per device, returns read bursts at the exact due cycle, and can corrupt a chosen
  device or delay and drop a burst. It keeps its own copy of every bank's row-hammer table and checks the refresh
  bounds per rank or bank set and the row-hammer rule between mitigations. An ACT or column command to a rank or
  bank set fails once ten cycles (80 DRAM clocks) have passed since the tREFI boundary at which the set owed
  POSTPONE_MAX + 1 refreshes, unless that refresh has issued. The margin covers the picks made before the block.
  Other checkers follow its RDs and WRs as observers.
- ``dv/qdc_tb/part_model.py`` turns the command trace into DRAM time per partition (a column command to the
  owner of its line, an ACT to the first column command on its row, a PRE to the next ACT of its bank), and holds
  the window, floor, ceiling, ACT-limit and weighted-share rules.
- ``dv/qdc_tb/tlm.py`` keeps each line byte by byte with the free-order outcomes of the specification, B order,
  per-ID R order and beat counts.
- ``dv/qdc_tb/ecc_ref.py`` builds expected bursts and is cross-checked with galois.
- ``dv/qdc_tb/test_models.py`` checks the models themselves, with a planted violation of every rule the device
  model checks.
- ``dv/qdc_tb/env.py`` presents queued requests the way the mesh does. A request goes out only in a cycle whose
  own partition ready bit is set, so every set bit it meets is a promise the controller must keep.
- Runs of 65,000 cycles and more (``test_ecc_ce_count_saturates``, ``test_max_read_latency_saturates``) use a
  lean bring-up without the device model. A responder answers every RD with one fixed burst at its due cycle, and
  the APB clock is stopped while no register access is due, because each of its edges costs a model evaluation.

Top-level tests
---------------

Each top-level test runs from one random initial state, whose Verilator seed follows ``QDC_SEED``.
``test_init_state_mix`` and ``test_init_state_events`` run their traffic from three random initial states on the
same build, and every run must give the same command trace and the same responses, because no control flop may rely
on its power-up value.

======================================================================= ===================================================================================================================================
test                                                                    what it shows
======================================================================= ===================================================================================================================================
``test_directed``                                                       full, partial and no-op writes, reads of each, forwarding
``test_axi_errors``                                                     every AXI error case with its beat count and response
``test_random_mix``                                                     random reads and writes on fixed seeds with R and B backpressure
``test_random_same_line_storm``                                         many requests on few lines, merge, lock and predecessor paths
``test_two_merged_partials``                                            a read of a line with two merged partial writes
``test_core_reset_mid_traffic``                                         core reset alone under traffic, access in the first cycle after
``test_apb_reset_mid_traffic``                                          APB reset alone under traffic, access in the first cycle after
``test_enable_cleared_under_traffic``                                   CTRL.ENABLE cleared under traffic: ready outputs low, drain, idle, access in the first cycle after it is set
``test_single_device_failures``                                         stuck-at and random failure of each of the ten devices, corrected
``test_two_device_failure``                                             two failing devices give SLVERR
``test_poisoned_fill``                                                  uncorrectable fill poisons the line, a full rewrite clears it
``test_phy_fatal_late_burst``                                           one late burst: fatal status, no later read returns OKAY
``test_phy_fatal_missing_burst``                                        one missing burst, the same outcome
``test_rank_switch_in_faw``                                             rank switches inside a four-activate window
``test_throughput_random_read``                                         random reads over both ranks with refresh, target 70%, and every REFab the window owes on each rank
``test_throughput_random_partitions``                                   random reads on 64 IDs with random partitions, four deep, on three traffic seeds with a core reset between them, target 70% on each, with 300-cycle slices logged
``test_throughput_sequential_read``                                     sequential reads on one ID, target 90%
``test_throughput_read_write``                                          random 2:1 reads and writes, target 60%
test_frontend: ``test_held_read``, ``test_held_write``                  a request whose partition bit was clear is held and the channel stops
test_frontend: ``test_aw_before_w``, ``test_w_before_aw``               AW and W presented apart are paired from the hold registers
test_frontend: ``test_raw_requests_mix``                                requests presented whatever their partition bits say
test_frontend: ``test_writes_after_phy_fatal``                          writes after a fatal PHY error complete with SLVERR
test_frontend: ``test_reads_after_phy_fatal``                           queued and later reads complete with SLVERR in ID order
test_frontend: ``test_capped_read_credit_after_phy_fatal``              a capped partition's read credit after the error
test_frontend: ``test_error_reads_within_reserves``                     error reads count against their partition's reserve
test_partition: ``test_fairness_conflict_*``                            weights 4:3:2:1 with row conflicts on one partition, target within 5%
test_partition: ``test_fairness_one_bank_group_*``                      weights 4:3:2:1 with one partition's conflicts in the four banks of one bank group of one rank and shares from the trace and the DRAM_TIME counters, for the weight-4 partition with 75% reads and with reads only and every one of its requests a row miss, and for the weight-1 partition with 75% reads on a fixed list of traffic seeds separated by core resets
test_partition: ``test_fairness_weights_6_2_2_2``                       equal reserves and no conflicting partition, the weight-6 partition within 5% of half the DRAM time
test_partition: ``test_isolation_*_refresh``                            p99 latency of a 10% reader beside 15 saturating partitions, its floor sized from its demand, and what its slowest reads waited for, both refresh modes
test_partition: ``test_isolation_priority_reader_*``                    the same with every reserve 0, a reader on IDs 0 to 3 presented ahead of the others, uniform lines for all, and a hammer on two adjacent rows, in both refresh modes and with reads only
test_partition: ``test_floor``                                          a 50% floor met over whole windows
test_partition: ``test_ceiling_beside_normal_partition``                the ceiling and its overshoot bound, DR-2
test_partition: ``test_reconfigure_at_ceiling``                         a commit under traffic while capped takes effect at the boundary
test_partition: ``test_act_limit``                                      ACTs per ACT window within the limit and its overshoot
test_partition: ``test_reserve_raised_under_full_occupancy``            DR-2, ready-bit promises with a negative pool
test_partition: ``test_capped_writer_does_not_hold_write_mode``         DR-1 b
test_partition: ``test_write_miss_precharge_beside_read_hits``          DR-1 c
test_partition: ``test_floor_reads_beside_write_stream``                DR-1 d, floor reads beside a steady write stream
test_sched: ``test_hit_streak_cap``, ``test_hit_streak_cap_urgent``     SR-5, HIT_CAP column commands before a PRE
test_sched: ``test_forced_write_mode``                                  SR-1, a read waiting on an unsent successor write
test_sched: ``test_open_page_idle_timeout``, ``test_auto_precharge``    page policy
test_sched: ``test_write_batches``, ``test_min_write_batch``            batch ends at WM_LOW, WM_HIGH - WM_LOW and MIN_WR_BATCH
test_sched: ``test_rh_threshold_two``                                   RH_THRESHOLD 2 with tRCD 48 makes progress, RH_CFG range and lock
test_sched: ``test_short_core_reset``                                   a read's burst arriving after a one-cycle core reset is dropped
test_refresh: ``test_refresh_postponed_*``, ``test_refresh_pull_in_*``  refresh bounds in both modes, postponed and pulled in
test_refresh: ``test_row_hammer_*``                                     single, double-sided, many-row and two-rank hammering in both RFM modes
test_refresh: ``test_refresh_urgent_in_write_drain``                    refresh budget exhausted mid write drain with an RMW half done
test_refresh: ``test_rfm_on_floor_read_row``                            an RFM due on a bank whose open row a floor read needs
test_refresh: ``test_rank_switch_in_faw_with_refresh``                  rank switches inside tFAW while refresh is pending
test_refresh: ``test_row_hits_until_refresh_urgent``                    DR-9
test_refresh: ``test_act_burst_after_refresh``                          DR-13
test_refresh: ``test_phy_fatal_with_write_queue_full``                  the fatal error with a full write queue, 200 requests after it
test_ecc: ``test_ecc_single_device_log``                                each device stuck and random on a host read and a fill, CE log and address
test_ecc: ``test_ecc_scrub_device_failure``                             each damaged device scrubbed and written back, uncorrectable scrub reads and write-back fills
test_ecc: ``test_ecc_scrub_meets_host_writes``                          partial host writes around a scrub write-back, no stale data lands
test_ecc: ``test_ecc_uncorrectable_log``                                SLVERR data as read, UE count, first entry kept, OVERFLOW, UE_LOG clear
test_ecc: ``test_ecc_poison_rules``                                     a read waiting on a poisoning fill, separate and merged partial writes
test_ecc: ``test_ecc_interrupt_enables``                                each INT_STATUS bit against INT_ENABLE and irq, W1C, a read lost to PHY_FATAL
test_ecc: ``test_ecc_clear_meets_event``                                an uncorrectable read swept across the cycle of an INT_STATUS.UE clear
test_ecc: ``test_ecc_threshold_and_log_clear``                          CE_THRESHOLD once per crossing, at or below the count, 0, each ECC_LOG_CLEAR part
test_ecc: ``test_ecc_core_reset_clears_log``                            an APB reset keeps the log, a core reset clears it with INT_STATUS
test_ecc: ``test_ecc_ce_count_saturates``                               65,735 corrected reads: ECC_CE_COUNT stops at 65,535, CE_THRESHOLD fires once
test_counters: ``test_counters_against_traffic``                        all five counters of every partition against a model of the traffic
test_counters: ``test_counter_preset_crosses_halves``                   counters preset under 2^32 and 2^48 cross bit 32 and wrap, a preset under traffic
test_counters: ``test_max_read_latency_saturates``                      MAX_RD_LAT stops at 65,535 for a read held past the stamp's range
test_scrub_smoke: ``test_scrub_corrects_stored_error``                  a stored single-device error scrubbed, CE log SOURCE 2, no partition charged
test_scrub_smoke: ``test_scrub_keeps_host_writes``                      partial host writes before and after the write-back takes entry 63
test_scrub_smoke: ``test_scrub_wraps_at_*``                             the walk wraps at 2^22 and at 2^29 lines and counts the pass
test_kill: ``test_line_round_trips``                                    full and partial writes and reads on each rank alone, short watchdog
test_kill: ``test_return_buffer_full_release``                          60 reads behind a held R channel, then released
test_kill: ``test_write_batch_under_read_stream``                       a write batch starts at WM_HIGH while reads keep waiting
test_progress: ``test_progress_writes_at_lowest_virtual_time``          writes of the partition with the least virtual time beside saturating reads
test_progress: ``test_progress_read_waits_on_far_ahead_writer``         reads waiting on fills and unsent writes of a partition far ahead in virtual time
test_progress: ``test_progress_weights_15_and_1_mixed``                 weights 15 and 1, mixed reads, full and partial writes on shared lines
test_progress: ``test_progress_read_waits_on_capped_writer``            reads waiting on writes of a partition held at a 10% ceiling
test_progress: ``test_progress_dropped_write_pick_then_capped``         TR-2, WR picks dropped by phy_ready low as the writer reaches its ceiling, another partition's reads keep flowing
test_rowmiss: ``test_rowmiss_stolen_pre``                               a PRE for one partition's row miss is never followed by another's ACT on the bank
test_rowmiss: ``test_rowmiss_write_batch_keeps_read_row``               a write batch's misses do not close a row opened for a read before its RD
test_rowmiss: ``test_rowmiss_fill_withdrawn``                           a reserving fill withdrawn between its PRE and ACT, every request completes
test_rowmiss: ``test_rowmiss_enable_cleared``                           CTRL.ENABLE cleared under row conflicts, every accepted request completes
test_rowmiss: ``test_rowmiss_capped_reserver``                          RM-1, RM-2, the reserving partition capped, others' reads bounded
test_rowmiss: ``test_rowmiss_act_limited_reserver``                     RM-1, the reserving partition ACT-limited, others' reads bounded
test_rowmiss: ``test_rowmiss_forced_write_*``                           RM-3, RM-4, forced write mode beside read rows and a write stream
test_rowmiss: ``test_rowmiss_refresh_on_reserved_bank``                 RM-6, same-bank refresh due on reserved banks
test_rowmiss: ``test_rowmiss_rfm_on_reserved_bank``                     RM-6, RFMs due on reserved banks
test_rowmiss: ``test_rowmiss_urgent_wants_reserved_bank``               RM-9, an urgent partition beside another's reservation
test_rowmiss: ``test_rowmiss_hit_cap_meets_kept_row``                   RM-8, HIT_CAP 1 with dropped picks beside kept rows
test_rowmiss: ``test_rowmiss_locked_write_closes_read_row``             forced write mode while a read's row waits for its RD, the locked write's PRE closes the row
test_rowmiss: ``test_rowmiss_writes_all_on_protected_bank``             a write batch whose writes all miss on a protected bank, a write's PRE closes the read's row
test_rowmiss: ``test_rowmiss_reservation_lapses``                       phy_ready low for 80 cycles after a read's PRE, the reservation lapses and the read completes
test_phy_ready: ``test_phy_ready_random_*``                             six partitions' mixed traffic with refresh, RFM and scrub while phy_ready is low in bursts of 1 to 8 cycles a fifth of the time, both refresh modes
test_phy_ready: ``test_phy_ready_single_low_*``                         one low cycle swept over the cycles after a refresh, a precharge before refresh and an RFM fall due, both refresh modes
test_phy_ready: ``test_phy_ready_scrub_write_back_dropped``             the scrub write-back's WR dropped by phy_ready as a host write to its line arrives, host bytes land last, latency logged
test_init_state: ``test_init_state_mix``                                six partitions' mixed traffic with partial writes, same-bank refresh, RFM, a floor, a ceiling, an ACT limit and scrub from three random initial states, the same commands in every cycle and the same B and R responses and data
test_init_state: ``test_init_state_events``                             the mix with all-bank refresh and RFMab, phy_ready low in bursts, CTRL.ENABLE cleared and set under traffic, an APB reset in a register read, a core reset under traffic and a fatal PHY error at the end with SLVERR for every later request, from three random initial states, the same commands in every cycle and the same B and R responses and data
test_liveness: ``test_liveness_hit_cap_one``                            six traffic seeds from reset with HIT_CAP 1 and SCHED_WM 21/7/7, no 1,000 cycles without a RD or WR while requests wait
test_liveness: ``test_liveness_hit_cap_three``                          the same with HIT_CAP 3, SCHED_WM 21/1/13 and open pages
test_liveness: ``test_liveness_writes_beside_urgent_reader``            writers below WM_HIGH beside an urgent reader on row misses, WRs in every 2,000 cycles and every write in the DRAM
test_liveness: ``test_liveness_forced_batch_urgent_read``               WM_HIGH 1 and MIN_WR_BATCH 0 with floors on six partitions, forced batches while urgent reads wait
test_liveness: ``test_liveness_auto_precharge_last_read``               four reads of a closed row taken in consecutive cycles, one ACT and auto-precharge on the last RD only
test_limits: ``test_limits_zero_*``                                     PART_CFG writes with CEIL_PCT 0 or ACT_LIMIT 0 give PSLVERR and leave the staged word
test_limits: ``test_limits_capped_partial_write_forwarded``             a read of another partition's partial write, made while its partition is capped, returns within 1,000 cycles
test_limits: ``test_limits_capped_row_miss_completes``                  reads of a partition whose PRE or ACT alone passes its ceiling return within 4 windows beside a busy bank
test_limits: ``test_limits_act_limited_misses_leave_write_batch``       row misses of an ACT-limited partition wait for their ACT window, another partition's WRs issue within one batch and one REFab
test_limits: ``test_limits_act_limited_miss_leaves_hit_streak``         HIT_CAP 4 beside an ACT-limited partition's row miss, 24 hits of the open row answered at once, the miss after its ACT window
test_limits: ``test_limits_act_limited_write_misses_start_no_batch``    WM_HIGH 8 beside 12 held write misses of an ACT-limited partition, the RDs of another at most tCCD_L apart, WRs after the window
test_limits: ``test_limits_held_requests_postpone_no_refresh``          PULLIN_MAX 2 with only held reads of an ACT-limited partition on rank 0 and of a capped one on rank 1, both ranks 3 REFabs ahead
test_limits: ``test_limits_held_partitions_random``                    traffic seeds 8000, 8001 and 29000 (two new ones for any other ``QDC_SEED``) of random reads, full and partial writes over 72 lines of four banks, two to four partitions with ACT_LIMIT 1 to 3 or CEIL_PCT 1 to 8 on lines of their own, the others at the reset ACT_LIMIT of 255 and held once the trace counts 255 ACTs for them in the ACT window, WINDOW_LEN 256 to 1,024, ACT window 2,000 to 5,000, costs 128 to 255 and random HIT_CAP, SCHED_WM and reserves, with some RD or WR within the refresh, grant, row-miss and turnaround bound while unlimited work waits and every request finished within its bound
test_faults: ``test_pool_bits_on_reserve_take``                         reads taken within their partitions' reserves while the pool holds one entry, every bit of ``rd_part_ready`` stays set
test_faults: ``test_apb_after_short_core_reset``                        120 first APB accesses, a VERSION read or a register write, started 0 to 2 ``pclk`` cycles after a core reset of 2 to 7 cycles, ``pclk`` 2 to 14 ns
test_faults: ``test_error_write_beats_behind_full_b``                   the remaining W beats of error writes with AxLEN 1 to 4 are taken back to back while 16 B responses are owed
test_faults: ``test_rfm_before_refresh_deadline``                       same-bank refresh with RFMab, POSTPONE_MAX 0, tREFI 640 and RH_THRESHOLD 2 under eight partitions' random traffic
test_faults: ``test_rh_cfg_reserved_bits``                              RH_CFG writes with reserved bits set, the range checked on RH_THRESHOLD alone
======================================================================= ===================================================================================================================================

Unit testbenches
----------------

- ``dv/unit/queues``: the ordering rules of both queues against a Python model, with a directed test for every
  counterexample of the ordering models, and the fatal PHY error with a full write queue.
- ``dv/unit/ecc``: encoder and decoder against galois, PHY launch and capture timing and the fatal cases. Its
  refresh tests check the refresh bounds of the specification under idle and queued banks, pull-in, the block
  around urgent refreshes, same-bank refresh, the urgent-set order of DR-12 and both RFM modes.
- ``dv/unit/regs``: every register, PSLVERR case and reset of one domain alone, and the RAM wrapper in flop and
  macro form.

- ``dv/unit/timing``: the timing checker under random and directed picks and maintenance requests on both ranks,
  against a model of every timing rule, including that each legal pick issues at its earliest slot.
- ``dv/unit/acct``: the accounting unit against the partition model, with a closed loop that issues for the first
  partition of the order, and the virtual-time wrap cases at a 24-bit width. ``dv/unit/acct_smoke`` holds the
  designer's directed checks.
- ``dv/unit/tracker``: the row-hammer tracker against a space-saving model, including RFMs that meet updates in
  flight and two ACTs per cycle on two ranks. Directed ACT sequences show that an empty entry never matches the
  row it still holds and that a new row replaces exactly one of several entries at the smallest count. Which of
  those entries is replaced changes no later count, so the order among them cannot be seen at the ports. ``dv/unit/tracker_smoke`` holds the designer's directed checks.
