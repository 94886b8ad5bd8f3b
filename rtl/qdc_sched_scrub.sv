// Scheduler S1a for the scrub read: registered column, ACT and PRE candidates of read index 63.
module qdc_sched_scrub
  import qdc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pick_enable_i,
    input  logic                            write_mode_i,
    // Only the valid, hit, bank and tag kind fields of the entry are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_sched_entry_t                entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [NUM_BANK-1:0] bank_rd_ok_i,
    input  logic             [NUM_BANK-1:0] bank_act_ok_i,
    input  logic             [NUM_BANK-1:0] bank_pre_ok_i,
    input  logic                            auto_precharge_i,
    input  logic             [NUM_BANK-1:0] bank_hit_any_i,
    // Only the fields that name the last picks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_col_pick_t                   sched_col_pick_i,
    input  qdc_issue_t                      tc_issue_col_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            col_s1a_o,
    output logic                            act_s1a_o,
    output logic                            pre_s1a_o,
    output logic                            ap_s1a_o
);

  localparam logic [RQ_IDX_W-1:0] SCRUB_IDX = RQ_IDX_W'(RQ_DEPTH - 1);

  logic wants;
  logic picked;

  // Every other hit to a bank counts against auto-precharge, because the scrub read is not in
  // the queues' hit summaries. Scrub reads go in read mode only, so they never turn the bus around inside a write batch.
  assign wants = pick_enable_i && entry_i.valid && (entry_i.tag.kind == RTAG_SCRUB) && !write_mode_i;
  assign picked = (sched_col_pick_i.valid && !sched_col_pick_i.write
                   && (sched_col_pick_i.idx == SCRUB_IDX))
      || (tc_issue_col_i.valid && (tc_issue_col_i.cmd == CMD_RD) && !tc_issue_col_i.write
          && (tc_issue_col_i.idx == SCRUB_IDX));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_s1a_o <= 1'b0;
      act_s1a_o <= 1'b0;
      pre_s1a_o <= 1'b0;
      ap_s1a_o  <= 1'b0;
    end else begin
      col_s1a_o <= wants && entry_i.hit && bank_rd_ok_i[entry_i.bank] && !picked;
      act_s1a_o <= wants && !entry_i.hit && bank_act_ok_i[entry_i.bank];
      pre_s1a_o <= wants && !entry_i.hit && bank_pre_ok_i[entry_i.bank];
      ap_s1a_o  <= auto_precharge_i && !bank_hit_any_i[entry_i.bank];
    end
  end

endmodule
