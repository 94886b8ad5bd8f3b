// Scheduler S1a for patrol scrub: registered column and row picks of the scrub requester.
module qdc_sched_scrub
  import qdc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            pick_enable_i,
    input  logic                            write_mode_i,
    input  qdc_sched_entry_t                rq_entry_i      [RQ_INTERNAL],
    input  qdc_sched_entry_t                wq_entry_i,
    input  logic             [NUM_BANK-1:0] bank_rd_ok_i,
    input  logic             [NUM_BANK-1:0] bank_wr_ok_i,
    input  logic             [NUM_BANK-1:0] bank_act_ok_i,
    input  logic             [NUM_BANK-1:0] bank_pre_ok_i,
    // Only the fields that name the last picks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_col_pick_t                   sched_col_pick_i,
    input  qdc_issue_t                      tc_issue_col_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output qdc_col_pick_t                   col_pick_s1a_o,
    output qdc_row_pick_t                   row_pick_s1a_o
);

  localparam int unsigned SCRUB_SLOT = RQ_INTERNAL - 1;  // read index 63, the scrub read's own

  // OWN ENTRIES
  // The requester owns the scrub read, the write-back in write entry 63 and that entry's fill.
  // The write-back goes first, then its fill, then the next scrub read. Scrub RDs and the
  // write-back go only in their own direction, so they never turn the bus around inside a
  // batch, while the fill goes in either, like every fill.
  logic             [RQ_INTERNAL-1:0] read_own;
  logic                               write_own;
  logic                               select_valid;
  logic                               select_write;
  logic             [   RQ_IDX_W-1:0] select_idx;
  // Validity and direction are already in select_valid.
  /* verilator lint_off UNUSEDSIGNAL */
  qdc_sched_entry_t                   select_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < RQ_INTERNAL; k++) begin
      logic is_fill;
      logic is_scrub;
      is_fill = (rq_entry_i[k].tag.kind == RTAG_FILL)
          && (rq_entry_i[k].tag.idx == RQ_IDX_W'(WQ_SCRUB_IDX));
      is_scrub = (k == SCRUB_SLOT) && (rq_entry_i[k].tag.kind == RTAG_SCRUB) && !write_mode_i;
      read_own[k] = rq_entry_i[k].valid && (is_fill || is_scrub);
    end
    write_own = wq_entry_i.valid && write_mode_i;

    select_valid = write_own;
    select_write = 1'b1;
    select_idx = RQ_IDX_W'(WQ_SCRUB_IDX);
    select_entry = wq_entry_i;
    if (!write_own) begin
      for (int k = RQ_INTERNAL - 1; k >= 0; k--) begin
        if (read_own[k]) begin
          select_valid = 1'b1;
          select_write = 1'b0;
          select_idx   = RQ_IDX_W'(RQ_HOST + k);
          select_entry = rq_entry_i[k];
        end
      end
    end
  end

  // PICK MASK
  logic picked;

  assign picked = (sched_col_pick_i.valid && (sched_col_pick_i.write == select_write)
                   && (sched_col_pick_i.idx == select_idx))
      || (tc_issue_col_i.valid && (tc_issue_col_i.cmd == CMD_RD || tc_issue_col_i.cmd == CMD_WR)
          && (tc_issue_col_i.write == select_write) && (tc_issue_col_i.idx == select_idx));

  // CANDIDATES
  logic          wants;
  logic          col_ok;
  qdc_col_pick_t col_pick;
  qdc_row_pick_t row_pick;

  assign wants  = pick_enable_i && select_valid;
  assign col_ok = select_write ? bank_wr_ok_i[select_entry.bank] : bank_rd_ok_i[select_entry.bank];

  always_comb begin
    col_pick = '{
        valid: wants && select_entry.hit && col_ok && !picked,
        write: select_write,
        ap: 1'b0,  // set in S2 from the row-hit summaries
        idx: select_idx,
        bank: select_entry.bank,
        row: select_entry.row,
        col: select_entry.col,
        part: select_entry.part,
        tag: select_entry.tag
    };
    row_pick = '{
        valid:
        wants
        && !
        select_entry.hit
        && (
        bank_act_ok_i[select_entry.bank] || bank_pre_ok_i[select_entry.bank]
        ),
        pre: bank_pre_ok_i[select_entry.bank],
        write: select_write,
        idx: select_idx,
        bank: select_entry.bank,
        row: select_entry.row,
        part: select_entry.part,
        charged: 1'b0
    };
  end

  // S1A FLOPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_pick_s1a_o <= '0;
      row_pick_s1a_o <= '0;
    end else begin
      col_pick_s1a_o <= col_pick;
      row_pick_s1a_o <= row_pick;
    end
  end

endmodule
