module qdc_wq_forward_formal
  import qdc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                lookup_valid_i,
    input logic [RQ_IDX_W-1:0] lookup_read_i,
    input logic [WQ_IDX_W-1:0] lookup_entry_idx_i,
    input logic [WQ_DEPTH-1:0] entry_ready_i,
    input logic [WQ_DEPTH-1:0] entry_poison_i,
    input logic                phy_fatal_i,
    input logic                buf_busy_i,
    input logic                buf_write_valid_i,
    input logic [WQ_IDX_W-1:0] buf_write_idx_i,
    input logic                rb_wq_fwd_ready_i,
    input logic                track_i            // follow the read looked up now
);

  logic [WQ_DEPTH-1:0] lookup_entry;
  logic [WQ_DEPTH-1:0] entry_pinned;
  logic                buf_rd_en;
  logic [WQ_IDX_W-1:0] buf_rd_idx;
  logic                fwd_valid;
  logic [RQ_IDX_W-1:0] fwd_idx;
  logic                fwd_err;

  assign lookup_entry = WQ_DEPTH'(1) << lookup_entry_idx_i;

  qdc_wq_forward u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_valid_i   (lookup_valid_i),
      .lookup_read_i    (lookup_read_i),
      .lookup_entry_i   (lookup_entry),
      .entry_ready_i    (entry_ready_i),
      .entry_poison_i   (entry_poison_i),
      .phy_fatal_i      (phy_fatal_i),
      .buf_busy_i       (buf_busy_i),
      .buf_write_valid_i(buf_write_valid_i),
      .buf_write_idx_i  (buf_write_idx_i),
      .rb_wq_fwd_ready_i(rb_wq_fwd_ready_i),
      .entry_pinned_o   (entry_pinned),
      .buf_rd_en_o      (buf_rd_en),
      .buf_rd_idx_o     (buf_rd_idx),
      .fwd_valid_o      (fwd_valid),
      .fwd_idx_o        (fwd_idx),
      .fwd_err_o        (fwd_err)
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

  // READS WAITING
  logic                complete;
  logic [RQ_DEPTH-1:0] waiting_q;  // looked up and not yet forwarded

  assign complete = fwd_valid && rb_wq_fwd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      if (complete) begin
        waiting_q[fwd_idx] <= 1'b0;
      end
      if (lookup_valid_i) begin
        waiting_q[lookup_read_i] <= 1'b1;
      end
    end
  end

  // READ QUEUE RULE
  // A read index is reused only after its read has been forwarded and released.
  always_comb begin
    if (checking && lookup_valid_i) begin
      assume (32'(lookup_read_i) < RQ_HOST && !waiting_q[lookup_read_i]);
    end
  end

  // TRACKED PAIR
  // The read chosen at its lookup is followed with the next read looked up on its entry while
  // it waits. The second must not be forwarded first.
  logic                first_q;
  logic                second_q;
  logic [RQ_IDX_W-1:0] first_read_q;
  logic [RQ_IDX_W-1:0] second_read_q;
  logic [WQ_IDX_W-1:0] track_entry_q;
  logic                first_done;

  assign first_done = complete && fwd_idx == first_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else if (first_q) begin
      if (first_done) begin
        first_q  <= 1'b0;
        second_q <= 1'b0;
      end else if (!second_q && lookup_valid_i && lookup_entry_idx_i == track_entry_q) begin
        second_q <= 1'b1;
      end
    end else begin
      first_q  <= lookup_valid_i && track_i;
      second_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!first_q && lookup_valid_i && track_i) begin
      first_read_q  <= lookup_read_i;
      track_entry_q <= lookup_entry_idx_i;
    end
    if (first_q && !second_q && lookup_valid_i) begin
      second_read_q <= lookup_read_i;
    end
  end

  // INVARIANTS
  // Induction steps start from any state, so the proof carries the links between the pair.
  logic link_ok;

  logic state_ok;

  always_comb begin
    logic [RQ_DEPTH-1:0] staged;
    staged = u_dut.stage_valid_q ? (RQ_DEPTH'(1) << u_dut.stage_read_q) : '0;
    state_ok = waiting_q == (u_dut.pending_q | staged)
        && (u_dut.pending_q & staged) == '0
        && (u_dut.ready_q & ~u_dut.pending_q) == '0
        && (u_dut.ready_q & u_dut.pred_valid_q) == '0
        && (u_dut.pred_valid_q & ~u_dut.pending_q) == '0
        && u_dut.sel_onehot_q == (u_dut.sel_q.valid ? (RQ_DEPTH'(1) << u_dut.sel_q.read) : '0)
        && u_dut.out_onehot_q == (u_dut.out_q.valid ? (RQ_DEPTH'(1) << u_dut.out_q.read) : '0)
        && (!u_dut.sel_q.valid || (u_dut.pending_q[u_dut.sel_q.read]
                                   && !u_dut.pred_valid_q[u_dut.sel_q.read]))
        && (!u_dut.out_q.valid || (u_dut.pending_q[u_dut.out_q.read]
                                   && !u_dut.pred_valid_q[u_dut.out_q.read]));
    for (int r = 0; r < RQ_DEPTH; r++) begin
      if (u_dut.pred_valid_q[r]) begin
        state_ok &= waiting_q[u_dut.pred_q[r]] && u_dut.pred_q[r] != RQ_IDX_W'(r);
      end
    end
  end

  always_comb begin
    link_ok = state_ok && (first_q || !second_q);
    if (first_q && second_q) begin
      link_ok &= waiting_q[second_read_q] && second_read_q != first_read_q;
      if (u_dut.stage_valid_q && u_dut.stage_read_q == second_read_q) begin
        link_ok &= u_dut.stage_pred_valid_q && u_dut.stage_pred_q == first_read_q;
      end else begin
        link_ok &= u_dut.pred_valid_q[second_read_q] && u_dut.pred_q[second_read_q] == first_read_q;
      end
    end
    if (first_q) begin
      link_ok &= waiting_q[first_read_q];
      if (!second_q) begin
        link_ok &= u_dut.tail_valid_q[track_entry_q] && u_dut.tail_q[track_entry_q] == first_read_q;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (checking) begin
      fwd_pair_invariant : assert (link_ok);
      fwd_in_lookup_order : assert (!(first_q && second_q && complete
                                      && fwd_idx == second_read_q));
    end
  end

endmodule
