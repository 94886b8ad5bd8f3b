module qdc_part_acct_formal
  import qdc_pkg::*;
#(
    parameter int unsigned VT_W = 24
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input qdc_cfg_t                        cfg_i,
    input qdc_part_cfg_t   [ NUM_PART-1:0] part_cfg_i,
    input qdc_issue_t      [ NUM_LANE-1:0] tc_issue_i,
    input qdc_sched_entry_t [RQ_DEPTH-1:0] rq_sched_entry_i,
    input qdc_sched_entry_t [WQ_DEPTH-1:0] wq_sched_entry_i,
    input logic                            sched_acct_write_mode_i,
    input logic            [ NUM_BANK-1:0] ref_acct_block_i,
    input logic                            ref_acct_init_done_i
);

  localparam logic [VT_W-1:0] VT_SPAN = VT_W'(1) << (VT_W - 4);

  qdc_part_cfg_t    part_cfg        [NUM_PART];
  qdc_issue_t       tc_issue        [NUM_LANE];
  qdc_sched_entry_t rq_sched_entry  [RQ_DEPTH];
  qdc_sched_entry_t wq_sched_entry  [WQ_DEPTH];
  logic             acct_window_end;
  qdc_part_order_t  acct_part_order;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      part_cfg[p] = part_cfg_i[p];
    end
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      tc_issue[lane] = tc_issue_i[lane];
    end
    for (int entry = 0; entry < RQ_DEPTH; entry++) begin
      rq_sched_entry[entry] = rq_sched_entry_i[entry];
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      wq_sched_entry[entry] = wq_sched_entry_i[entry];
    end
  end

  qdc_part_acct #(
      .VT_W(VT_W)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg_i),
      .part_cfg_i             (part_cfg),
      .tc_issue_i             (tc_issue),
      .rq_sched_entry_i       (rq_sched_entry),
      .wq_sched_entry_i       (wq_sched_entry),
      .sched_acct_write_mode_i(sched_acct_write_mode_i),
      .ref_acct_block_i       (ref_acct_block_i),
      .ref_acct_init_done_i   (ref_acct_init_done_i),
      .acct_regs_window_end_o (acct_window_end),
      .acct_part_order_o      (acct_part_order)
  );

  // RESET
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  assign checking = reset_seen_q && rst_ni;

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // VIRTUAL-TIME WINDOW
  // Every virtual time lies within VT_SPAN of the Vmin of the cycle before, so all of them lie
  // within half the range above the smallest, which the partition-order proof takes.
  logic [VT_W-1:0] vmin_q;
  logic            window_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vmin_q <= '0;
    end else begin
      vmin_q <= u_dut.vmin;
    end
  end

  always_comb begin
    window_ok = 1'b1;
    for (int p = 0; p < NUM_PART; p++) begin
      window_ok &= u_dut.vt_q[p] - vmin_q + VT_SPAN <= (VT_SPAN << 1);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (checking) begin
      acct_vt_within_span : assert (window_ok);
    end
  end

endmodule
