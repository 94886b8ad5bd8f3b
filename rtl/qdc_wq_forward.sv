// Reads served from the write data buffer, forwarded in lookup order per entry.
module qdc_wq_forward
  import qdc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                lookup_valid_i,     // read matched an entry this cycle
    input  logic [RQ_IDX_W-1:0] lookup_read_i,
    input  logic [WQ_DEPTH-1:0] lookup_entry_i,     // one-hot
    input  logic [WQ_DEPTH-1:0] entry_ready_i,      // every byte of the line is in the buffer
    input  logic [WQ_DEPTH-1:0] entry_poison_i,
    input  logic                phy_fatal_i,
    input  logic                buf_busy_i,         // WR read takes the port
    input  logic                buf_write_valid_i,
    input  logic [WQ_IDX_W-1:0] buf_write_idx_i,
    input  logic                rb_wq_fwd_ready_i,
    output logic [WQ_DEPTH-1:0] entry_pinned_o,
    output logic                buf_rd_en_o,
    output logic [WQ_IDX_W-1:0] buf_rd_idx_o,
    output logic                fwd_valid_o,
    output logic [RQ_IDX_W-1:0] fwd_idx_o,
    output logic                fwd_err_o
);

  typedef struct packed {
    logic                valid;
    logic [RQ_IDX_W-1:0] read;
    logic [WQ_IDX_W-1:0] entry;
  } slot_t;

  // PER ENTRY
  logic [RQ_IDX_W-1:0] tail_q[WQ_DEPTH];  // youngest read waiting on the entry
  logic [WQ_DEPTH-1:0] tail_valid_q;

  // LOOKUP STAGE
  logic stage_valid_q;
  logic [RQ_IDX_W-1:0] stage_read_q;
  logic [WQ_IDX_W-1:0] stage_entry_q;
  logic stage_pred_valid_q;
  logic [RQ_IDX_W-1:0] stage_pred_q;
  logic [WQ_IDX_W-1:0] lookup_entry_idx;
  logic lookup_pred_valid;
  logic [RQ_IDX_W-1:0] lookup_pred;

  // PER READ
  logic [RQ_DEPTH-1:0] pending_q;
  logic [RQ_DEPTH-1:0] pending_d;
  logic [WQ_IDX_W-1:0] entry_q[RQ_DEPTH];
  logic [WQ_IDX_W-1:0] entry_d[RQ_DEPTH];
  logic [RQ_DEPTH-1:0] pred_valid_q;
  logic [RQ_DEPTH-1:0] pred_valid_d;
  logic [RQ_IDX_W-1:0] pred_q[RQ_DEPTH];
  logic [RQ_DEPTH-1:0] ready_q;  // may be picked
  logic [RQ_DEPTH-1:0] ready_d;

  // PICK AND READ
  slot_t sel_q;
  slot_t out_q;
  logic out_err_q;
  logic [RQ_DEPTH-1:0] sel_onehot_q;
  logic [RQ_DEPTH-1:0] out_onehot_q;
  logic [RQ_DEPTH-1:0] upper_mask_q;  // reads after the last one picked
  logic [RQ_DEPTH-1:0] upper_onehot;
  logic [RQ_DEPTH-1:0] any_onehot;
  logic [RQ_DEPTH-1:0] pick_onehot;
  logic [RQ_DEPTH-1:0] pick_above;
  logic [WQ_IDX_W-1:0] pick_entry;
  logic [RQ_DEPTH-1:0] candidates;
  logic [RQ_DEPTH-1:0] upper;
  logic upper_valid;
  logic [RQ_IDX_W-1:0] upper_pick;
  logic [RQ_IDX_W-1:0] any_pick;
  logic pick_valid;
  logic [RQ_IDX_W-1:0] pick;
  logic sel_advance;
  logic sel_load;
  logic complete;
  logic [RQ_DEPTH-1:0] install_onehot;
  logic [RQ_DEPTH-1:0] complete_onehot;
  logic install_pred_valid;

  // LOOKUP
  always_comb begin
    lookup_entry_idx  = '0;
    lookup_pred_valid = 1'b0;
    lookup_pred       = '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (lookup_entry_i[e]) begin
        lookup_entry_idx |= WQ_IDX_W'(e);
        lookup_pred_valid |= tail_valid_q[e];
        lookup_pred |= tail_q[e];
      end
    end
  end

  assign complete = out_q.valid && rb_wq_fwd_ready_i;

  // ENTRY TAILS
  // A read matching an entry becomes its tail in the lookup cycle, so the entry is pinned
  // before the read's own state exists.
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : gen_tail
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q[e]       <= '0;
        tail_valid_q[e] <= 1'b0;
      end else if (lookup_valid_i && lookup_entry_i[e]) begin
        tail_q[e]       <= lookup_read_i;
        tail_valid_q[e] <= 1'b1;
      end else if (complete && (out_q.entry == WQ_IDX_W'(e)) && (tail_q[e] == out_q.read)) begin
        tail_valid_q[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q      <= 1'b0;
      stage_read_q       <= '0;
      stage_entry_q      <= '0;
      stage_pred_valid_q <= 1'b0;
      stage_pred_q       <= '0;
    end else begin
      stage_valid_q <= lookup_valid_i;
      if (lookup_valid_i) begin
        stage_read_q       <= lookup_read_i;
        stage_entry_q      <= lookup_entry_idx;
        stage_pred_valid_q <= lookup_pred_valid;
        stage_pred_q       <= lookup_pred;
      end
    end
  end

  // READ STATE
  // The predecessor taken at lookup may have completed in the lookup cycle or this one.
  assign install_pred_valid = stage_pred_valid_q && pending_q[stage_pred_q]
      && !(complete && (out_q.read == stage_pred_q));

  always_comb begin
    install_onehot  = '0;
    complete_onehot = '0;
    if (stage_valid_q) begin
      install_onehot[stage_read_q] = 1'b1;
    end
    if (complete) begin
      complete_onehot[out_q.read] = 1'b1;
    end

    for (int r = 0; r < RQ_DEPTH; r++) begin
      pending_d[r] = (pending_q[r] && !complete_onehot[r]) || install_onehot[r];
      if (install_onehot[r]) begin
        entry_d[r]      = stage_entry_q;
        pred_valid_d[r] = install_pred_valid;
      end else begin
        entry_d[r]      = entry_q[r];
        pred_valid_d[r] = pred_valid_q[r] && !(complete && (pred_q[r] == out_q.read));
      end
      ready_d[r] = pending_d[r] && !pred_valid_d[r] && entry_ready_i[entry_d[r]];
    end
  end

  for (genvar r = 0; r < RQ_DEPTH; r++) begin : gen_read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[r] <= '0;
        pred_q[r]  <= '0;
      end else if (install_onehot[r]) begin
        entry_q[r] <= stage_entry_q;
        pred_q[r]  <= stage_pred_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      pred_valid_q <= '0;
      ready_q      <= '0;
    end else begin
      pending_q    <= pending_d;
      pred_valid_q <= pred_valid_d;
      ready_q      <= ready_d;
    end
  end

  // PICK
  // Rotating priority from the read after the last one picked. Reads in the two buffer stages
  // are left out through their one-hot masks.
  assign candidates = ready_q & ~sel_onehot_q & ~out_onehot_q;
  assign upper = candidates & upper_mask_q;

  qdc_find_first #(
      .WIDTH(RQ_DEPTH)
  ) u_pick_upper (
      .bits_i  (upper),
      .valid_o (upper_valid),
      .idx_o   (upper_pick),
      .onehot_o(upper_onehot)
  );

  qdc_find_first #(
      .WIDTH(RQ_DEPTH)
  ) u_pick_any (
      .bits_i  (candidates),
      .valid_o (pick_valid),
      .idx_o   (any_pick),
      .onehot_o(any_onehot)
  );

  always_comb begin
    pick        = upper_valid ? upper_pick : any_pick;
    pick_onehot = upper_valid ? upper_onehot : any_onehot;
    pick_entry  = '0;
    for (int r = 0; r < RQ_DEPTH; r++) begin
      if (pick_onehot[r]) begin
        pick_entry |= entry_q[r];
      end
    end
  end

  // The rotation mask follows the registered pick, one cycle late, to keep the prefix OR off
  // the pick path. The read being read is masked anyway.
  always_comb begin
    logic [RQ_DEPTH-1:0] prefix;
    prefix = sel_onehot_q;
    for (int unsigned shift = 1; shift < RQ_DEPTH; shift = shift << 1) begin
      prefix |= prefix << shift;
    end
    pick_above = prefix << 1;
  end

  // BUFFER READ
  // A forward waits while the WR read owns the port or the entry is being written this cycle,
  // because the buffer gives no defined data on a read of the address being written.
  assign sel_advance = sel_q.valid && !buf_busy_i
      && !(buf_write_valid_i && (buf_write_idx_i == sel_q.entry));
  assign sel_load = pick_valid && (!sel_q.valid || sel_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q        <= '0;
      sel_onehot_q <= '0;
      out_q        <= '0;
      out_onehot_q <= '0;
      out_err_q    <= 1'b0;
      upper_mask_q <= '0;
    end else begin
      if (sel_load) begin
        sel_q        <= '{valid: 1'b1, read: pick, entry: pick_entry};
        sel_onehot_q <= pick_onehot;
      end else if (sel_advance) begin
        sel_q.valid  <= 1'b0;
        sel_onehot_q <= '0;
      end
      if (sel_q.valid) begin
        upper_mask_q <= pick_above;
      end
      out_q.valid  <= sel_advance;
      out_onehot_q <= sel_advance ? sel_onehot_q : '0;
      if (sel_advance) begin
        out_q.read  <= sel_q.read;
        out_q.entry <= sel_q.entry;
        out_err_q   <= entry_poison_i[sel_q.entry] || phy_fatal_i;
      end
    end
  end

  assign entry_pinned_o = tail_valid_q;
  assign buf_rd_en_o    = sel_advance;
  assign buf_rd_idx_o   = sel_q.entry;
  assign fwd_valid_o    = out_q.valid;
  assign fwd_idx_o      = out_q.read;
  assign fwd_err_o      = out_err_q;

endmodule
