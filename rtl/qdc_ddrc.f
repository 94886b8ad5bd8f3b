rtl/qdc_pkg.sv
rtl/qdc_gf256.sv
rtl/qdc_tc_pkg.sv
rtl/qdc_obs_pkg.sv
rtl/qdc_regs_pkg.sv
rtl/qdc_addr_map.sv
rtl/qdc_any_two.sv
rtl/qdc_age_matrix.sv
rtl/qdc_apb_slave.sv
rtl/qdc_axi_frontend.sv
rtl/qdc_bank_machine.sv
rtl/qdc_bus_timer.sv
rtl/qdc_ddrc.sv
rtl/qdc_ecc_dec.sv
rtl/qdc_ecc_enc.sv
rtl/qdc_ecc_log.sv
rtl/qdc_fe_read.sv
rtl/qdc_fe_write.sv
rtl/qdc_find_first.sv
rtl/qdc_gf_dot.sv
rtl/qdc_part_acct.sv
rtl/qdc_part_credit.sv
rtl/qdc_part_order.sv
rtl/qdc_perf_counters.sv
rtl/qdc_phy_if.sv
rtl/qdc_ram_1r1w.sv
rtl/qdc_rd_latency.sv
rtl/qdc_rank_timer.sv
rtl/qdc_read_queue.sv
rtl/qdc_refresh.sv
rtl/qdc_refresh_owed.sv
rtl/qdc_regs.sv
rtl/qdc_regs_cfg.sv
rtl/qdc_regs_obs.sv
rtl/qdc_reset_sync.sv
rtl/qdc_return_buffer.sv
rtl/qdc_rh_table.sv
rtl/qdc_rh_tracker.sv
rtl/qdc_row_hit.sv
rtl/qdc_sched_bank.sv
rtl/qdc_sched_drain.sv
rtl/qdc_sched_first.sv
rtl/qdc_sched_pick.sv
rtl/qdc_sched_scrub.sv
rtl/qdc_sched_select.sv
rtl/qdc_scheduler.sv
rtl/qdc_scrub.sv
rtl/qdc_slot_timer.sv
rtl/qdc_sync.sv
rtl/qdc_timing_checker.sv
rtl/qdc_wdata_buf.sv
rtl/qdc_wq_forward.sv
rtl/qdc_write_queue.sv
