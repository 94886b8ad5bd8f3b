// Read queue and write queue joined as in the top, with flat ports for the testbench.
module qdc_queues_tb
  import qdc_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        phy_fatal_i,
    input  logic [                        NUM_PART-1:0] part_capped_i,
    input  logic [                        NUM_PART-1:0] part_act_limited_i,
    // front end
    input  logic [         $bits(qdc_rd_install_t)-1:0] fe_rq_install_i,
    input  logic [         $bits(qdc_wr_install_t)-1:0] fe_wq_install_i,
    output logic                                        wq_fe_install_ready_o,
    input  logic                                        scrub_wq_valid_i,
    input  logic [          $bits(qdc_dram_addr_t)-1:0] scrub_wq_addr_i,
    output logic                                        wq_scrub_accept_o,
    output logic [         $bits(qdc_wq_release_t)-1:0] wq_fe_release_o,
    // between the queues, observed
    output logic [          $bits(qdc_wq_lookup_t)-1:0] wq_rq_lookup_o,
    output logic [           $bits(qdc_fill_req_t)-1:0] wq_rq_fill_req_o,
    output logic                                        rq_wq_fill_ready_o,
    output logic [         $bits(qdc_fill_abort_t)-1:0] rq_wq_fill_withdraw_o,
    // scheduler and timing checker
    input  logic [           $bits(qdc_col_pick_t)-1:0] sched_col_pick_i,
    input  logic [     NUM_LANE*$bits(qdc_issue_t)-1:0] tc_issue_i,
    input  logic [NUM_BANK*$bits(qdc_bank_state_t)-1:0] tc_bank_state_i,
    output logic [                        RQ_DEPTH-1:0] rq_sched_valid_o,
    output logic [    RQ_DEPTH*$bits(qdc_rd_tag_t)-1:0] rq_sched_tag_o,
    output logic [                        WQ_DEPTH-1:0] wq_sched_valid_o,
    output logic [   WQ_DEPTH*(BANK_W+ROW_W+COL_W)-1:0] wq_sched_line_o,
    output logic                                        wq_sched_force_write_o,
    output logic [                        QCOUNT_W-1:0] wq_sched_progress_count_o,
    // read return and write launch
    input  logic [            $bits(qdc_dec_out_t)-1:0] dec_out_i,
    input  logic [             $bits(qdc_wdb_rd_t)-1:0] phy_wq_wdb_rd_i,
    output logic [            $bits(qdc_wr_data_t)-1:0] wq_enc_data_o,
    output logic [                $bits(qdc_fwd_t)-1:0] wq_rb_fwd_o,
    input  logic                                        rb_wq_fwd_ready_i,
    output logic [             $bits(qdc_rd_cpl_t)-1:0] rq_rb_cpl_o,
    output logic                                        wq_regs_poisoned_fill_o
);

  qdc_issue_t tc_issue[NUM_LANE];
  qdc_bank_state_t tc_bank_state[NUM_BANK];
  qdc_sched_entry_t rq_sched_entry[RQ_DEPTH];
  qdc_sched_entry_t wq_sched_entry[WQ_DEPTH];
  // The age matrices are left to the scheduler's tests.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RQ_DEPTH-1:0] rq_sched_older_same_part[RQ_DEPTH];
  logic [WQ_DEPTH-1:0] wq_sched_older_same_part[WQ_DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */
  qdc_wq_lookup_t wq_rq_lookup;
  qdc_fill_req_t wq_rq_fill_req;
  qdc_fill_abort_t rq_wq_fill_abort;
  qdc_fill_abort_t rq_wq_fill_withdraw;
  logic [WQ_DEPTH-1:0] wq_rq_fill_full;
  logic [WQ_DEPTH-1:0] wq_rq_fill_foreign;
  // The scheduler's use of the exemption is left to the top-level tests.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RQ_DEPTH-1:0] rq_sched_cap_exempt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rq_wq_fill_ready;
  logic [RQ_DEPTH-1:0] rq_wq_pending;
  qdc_dram_addr_t rq_wq_addr[RQ_DEPTH];

  // FLAT PORTS
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_issue
    assign tc_issue[lane] = tc_issue_i[lane*$bits(qdc_issue_t)+:$bits(qdc_issue_t)];
  end

  for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_bank
    assign tc_bank_state[bank] = tc_bank_state_i[bank*$bits(
        qdc_bank_state_t
    )+:$bits(
        qdc_bank_state_t
    )];
  end

  for (genvar entry = 0; entry < RQ_DEPTH; entry++) begin : g_rq_export
    assign rq_sched_valid_o[entry] = rq_sched_entry[entry].valid;
    assign rq_sched_tag_o[entry*$bits(
        qdc_rd_tag_t
    )+:$bits(
        qdc_rd_tag_t
    )] = rq_sched_entry[entry].tag;
  end

  for (genvar entry = 0; entry < WQ_DEPTH; entry++) begin : g_wq_export
    assign wq_sched_valid_o[entry] = wq_sched_entry[entry].valid;
    assign wq_sched_line_o[entry*(BANK_W+ROW_W+COL_W)+:(BANK_W+ROW_W+COL_W)] = {
      wq_sched_entry[entry].bank, wq_sched_entry[entry].row, wq_sched_entry[entry].col
    };
  end

  assign wq_rq_lookup_o = wq_rq_lookup;
  assign wq_rq_fill_req_o = wq_rq_fill_req;
  assign rq_wq_fill_ready_o = rq_wq_fill_ready;
  assign rq_wq_fill_withdraw_o = rq_wq_fill_withdraw;

  // QUEUES
  qdc_read_queue u_read_queue (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .fe_rq_install_i           (fe_rq_install_i),
      .wq_rq_lookup_i            (wq_rq_lookup),
      .wq_rq_fill_req_i          (wq_rq_fill_req),
      .rq_wq_fill_ready_o        (rq_wq_fill_ready),
      .wq_rq_fill_full_i         (wq_rq_fill_full),
      .wq_rq_fill_foreign_i      (wq_rq_fill_foreign),
      .sched_rq_grant_owner_i    ('0),
      .part_capped_i             (part_capped_i),
      .part_act_limited_i        (part_act_limited_i),
      .rq_wq_fill_withdraw_o     (rq_wq_fill_withdraw),
      .scrub_rq_valid_i          (1'b0),
      .scrub_rq_addr_i           ('0),
      .rq_scrub_accept_o         (),
      .tc_issue_i                (tc_issue),
      .tc_bank_state_i           (tc_bank_state),
      .phy_fatal_i               (phy_fatal_i),
      .rq_sched_entry_o          (rq_sched_entry),
      .rq_sched_older_same_part_o(rq_sched_older_same_part),
      .rq_sched_cap_exempt_o     (rq_sched_cap_exempt),
      .rq_wq_pending_o           (rq_wq_pending),
      .rq_wq_addr_o              (rq_wq_addr),
      .rq_rb_cpl_o               (rq_rb_cpl_o),
      .rq_wq_fill_abort_o        (rq_wq_fill_abort)
  );

  qdc_write_queue u_write_queue (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .part_capped_i             (part_capped_i),
      .part_act_limited_i        (part_act_limited_i),
      .fe_wq_install_i           (fe_wq_install_i),
      .wq_fe_install_ready_o     (wq_fe_install_ready_o),
      .scrub_wq_valid_i          (scrub_wq_valid_i),
      .scrub_wq_addr_i           (scrub_wq_addr_i),
      .wq_scrub_accept_o         (wq_scrub_accept_o),
      .fe_rq_install_i           (fe_rq_install_i),
      .wq_rq_lookup_o            (wq_rq_lookup),
      .rq_wq_pending_i           (rq_wq_pending),
      .rq_wq_addr_i              (rq_wq_addr),
      .wq_rq_fill_req_o          (wq_rq_fill_req),
      .rq_wq_fill_ready_i        (rq_wq_fill_ready),
      .rq_wq_fill_abort_i        (rq_wq_fill_abort),
      .rq_wq_fill_withdraw_i     (rq_wq_fill_withdraw),
      .wq_rq_fill_full_o         (wq_rq_fill_full),
      .wq_rq_fill_foreign_o      (wq_rq_fill_foreign),
      .dec_out_i                 (dec_out_i),
      .sched_col_pick_i          (sched_col_pick_i),
      .tc_issue_i                (tc_issue),
      .tc_bank_state_i           (tc_bank_state),
      .phy_wq_wdb_rd_i           (phy_wq_wdb_rd_i),
      .wq_enc_data_o             (wq_enc_data_o),
      .wq_rb_fwd_o               (wq_rb_fwd_o),
      .rb_wq_fwd_ready_i         (rb_wq_fwd_ready_i),
      .phy_fatal_i               (phy_fatal_i),
      .wq_sched_entry_o          (wq_sched_entry),
      .wq_sched_older_same_part_o(wq_sched_older_same_part),
      .wq_sched_progress_count_o (wq_sched_progress_count_o),
      .wq_sched_force_write_o    (wq_sched_force_write_o),
      .wq_fe_release_o           (wq_fe_release_o),
      .wq_regs_poisoned_fill_o   (wq_regs_poisoned_fill_o)
  );

endmodule
