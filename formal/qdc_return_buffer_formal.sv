module qdc_return_buffer_formal
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned ID_W = 1,
    parameter int unsigned LEN_W = 2,
    parameter bit          FAIR = 1'b0  // host and completions of the bounded release
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  phy_fatal_i,
    input logic                  fe_rb_ar_handshake_i,
    input logic                  fe_rb_alloc_valid_i,
    input logic [  RQ_IDX_W-1:0] fe_rb_alloc_idx_i,
    input logic [      ID_W-1:0] fe_rb_alloc_id_i,
    input logic [    PART_W-1:0] fe_rb_alloc_part_i,
    input logic [           1:0] fe_rb_alloc_resp_i,
    input logic [     LEN_W-1:0] fe_rb_alloc_len_i,
    input qdc_dec_out_t          dec_out_i,
    input qdc_fwd_t              wq_rb_fwd_i,
    input qdc_rd_cpl_t           rq_rb_cpl_i,
    input logic                  s_axi_rready
);

  logic                  rb_wq_fwd_ready;
  logic [  ID_W-1:0] s_axi_rid;
  logic [AXI_DATA_W-1:0] s_axi_rdata;
  logic [           1:0] s_axi_rresp;
  logic                  s_axi_rlast;
  logic                  s_axi_rvalid;
  logic                  rb_fe_release_valid;
  logic [  RQ_IDX_W-1:0] rb_fe_release_idx;
  logic [    PART_W-1:0] rb_fe_release_part;
  qdc_rd_lat_t           rb_perf_rd_lat;

  qdc_return_buffer #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .LEN_W  (LEN_W)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .phy_fatal_i         (phy_fatal_i),
      .fe_rb_ar_handshake_i(fe_rb_ar_handshake_i),
      .fe_rb_alloc_valid_i (fe_rb_alloc_valid_i),
      .fe_rb_alloc_idx_i   (fe_rb_alloc_idx_i),
      .fe_rb_alloc_id_i    (fe_rb_alloc_id_i),
      .fe_rb_alloc_part_i  (fe_rb_alloc_part_i),
      .fe_rb_alloc_resp_i  (fe_rb_alloc_resp_i),
      .fe_rb_alloc_len_i   (fe_rb_alloc_len_i),
      .dec_out_i           (dec_out_i),
      .wq_rb_fwd_i         (wq_rb_fwd_i),
      .rb_wq_fwd_ready_o   (rb_wq_fwd_ready),
      .rq_rb_cpl_i         (rq_rb_cpl_i),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .rb_fe_release_valid_o(rb_fe_release_valid),
      .rb_fe_release_idx_o (rb_fe_release_idx),
      .rb_fe_release_part_o(rb_fe_release_part),
      .rb_perf_rd_lat_o    (rb_perf_rd_lat)
  );

  // RESET
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // SHADOW ENTRIES
  logic [ENTRIES-1:0]               live_q;
  logic [ENTRIES-1:0]               done_q;
  logic [ENTRIES-1:0][ID_W-1:0] id_q;
  logic [ENTRIES-1:0][ENTRIES-1:0]  older_q;  // [entry][other]: other was allocated first
  logic                             dec_host;
  logic                             fwd_accept;

  assign dec_host   = dec_out_i.valid && dec_out_i.tag.kind == RTAG_HOST;
  assign fwd_accept = wq_rb_fwd_i.valid && rb_wq_fwd_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      done_q  <= '0;
      older_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (rb_fe_release_valid && rb_fe_release_idx == RQ_IDX_W'(entry)) begin
          live_q[entry] <= 1'b0;
        end
        if ((dec_host && dec_out_i.tag.idx == RQ_IDX_W'(entry))
            || (fwd_accept && wq_rb_fwd_i.idx == RQ_IDX_W'(entry))
            || (rq_rb_cpl_i.valid && rq_rb_cpl_i.idx == RQ_IDX_W'(entry))) begin
          done_q[entry] <= 1'b1;
        end
        if (fe_rb_alloc_valid_i && fe_rb_alloc_idx_i == RQ_IDX_W'(entry)) begin
          live_q[entry]  <= 1'b1;
          done_q[entry]  <= fe_rb_alloc_resp_i != AXI_RESP_OKAY;
          id_q[entry]    <= fe_rb_alloc_id_i;
          older_q[entry] <= live_q;
          for (int unsigned other = 0; other < ENTRIES; other++) begin
            older_q[other][entry] <= 1'b0;
          end
        end
      end
    end
  end

  // ALLOCATION AND COMPLETION RULES
  // The front end hands out only free indices, and the read queue, the forward path and
  // the decoder each finish a read once, on a live entry that needs data.
  always_comb begin
    if (reset_seen_q && rst_ni) begin
      if (fe_rb_alloc_valid_i) begin
        assume (fe_rb_alloc_idx_i < RQ_IDX_W'(ENTRIES) && !live_q[fe_rb_alloc_idx_i]);
      end
      if (dec_host) begin
        assume (dec_out_i.tag.idx < RQ_IDX_W'(ENTRIES) && live_q[dec_out_i.tag.idx]
                && !done_q[dec_out_i.tag.idx]);
      end
      if (wq_rb_fwd_i.valid) begin
        assume (wq_rb_fwd_i.idx < RQ_IDX_W'(ENTRIES) && live_q[wq_rb_fwd_i.idx]
                && !done_q[wq_rb_fwd_i.idx]);
      end
      if (rq_rb_cpl_i.valid) begin
        assume (rq_rb_cpl_i.idx < RQ_IDX_W'(ENTRIES) && live_q[rq_rb_cpl_i.idx]
                && !done_q[rq_rb_cpl_i.idx]);
      end
      assume (!(dec_host && wq_rb_fwd_i.valid && dec_out_i.tag.idx == wq_rb_fwd_i.idx));
      assume (!(dec_host && rq_rb_cpl_i.valid && dec_out_i.tag.idx == rq_rb_cpl_i.idx));
      assume (!(wq_rb_fwd_i.valid && rq_rb_cpl_i.valid && wq_rb_fwd_i.idx == rq_rb_cpl_i.idx));
    end
  end

  // R BEAT BEFORE RELEASE
  logic                last_beat_q;
  logic [ID_W-1:0] last_beat_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_beat_q <= 1'b0;
    end else begin
      last_beat_q <= s_axi_rvalid && s_axi_rready && s_axi_rlast;
    end
  end

  always_ff @(posedge clk_i) begin
    last_beat_id_q <= s_axi_rid;
  end

  // FAIR ENVIRONMENT
  // The bounded release below holds for a host that always takes R and for completions that
  // come within COMPLETE_WAIT cycles of the allocation. The decoder finishes one read per
  // cycle, and reads are allocated one per cycle, so a late read can always be finished.
  localparam int unsigned COMPLETE_WAIT = 2;
  localparam int unsigned BEATS_MAX = 1 << LEN_W;
  // Completion and done flag, take, read stage, skid push, the beats of every other entry
  // and its own, and the release flop.
  localparam int unsigned RELEASE_WAIT = COMPLETE_WAIT + 1 + 3 + ENTRIES * BEATS_MAX + 1;
  localparam int unsigned AGE_W = $clog2(RELEASE_WAIT + 2);

  logic [ENTRIES-1:0][AGE_W-1:0] age_q;
  logic                          age_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (fe_rb_alloc_valid_i && fe_rb_alloc_idx_i == RQ_IDX_W'(entry)) begin
          age_q[entry] <= '0;
        end else if (live_q[entry] && age_q[entry] != '1) begin
          age_q[entry] <= age_q[entry] + AGE_W'(1);
        end
      end
    end
  end

  always_comb begin
    if (FAIR && reset_seen_q && rst_ni) begin
      assume (s_axi_rready);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (live_q[entry] && !done_q[entry] && age_q[entry] >= AGE_W'(COMPLETE_WAIT)) begin
          assume (dec_host && dec_out_i.tag.idx == RQ_IDX_W'(entry));
        end
      end
    end
  end

  always_comb begin
    age_ok = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      age_ok &= !live_q[entry] || age_q[entry] <= AGE_W'(RELEASE_WAIT);
    end
  end

  // PROPERTIES
  logic release_live;
  logic release_in_id_order;
  logic release_after_last_beat;

  always_comb begin
    release_live = live_q[rb_fe_release_idx] && done_q[rb_fe_release_idx]
        && rb_fe_release_idx < RQ_IDX_W'(ENTRIES);
    release_in_id_order = 1'b1;
    for (int unsigned other = 0; other < ENTRIES; other++) begin
      if (live_q[other] && older_q[rb_fe_release_idx][other]
          && id_q[other] == id_q[rb_fe_release_idx]) begin
        release_in_id_order = 1'b0;
      end
    end
    release_after_last_beat = rb_fe_release_valid == last_beat_q
        && (!last_beat_q || last_beat_id_q == id_q[rb_fe_release_idx]);
  end

  always_ff @(posedge clk_i) begin
    if (reset_seen_q && rst_ni) begin
      rb_release_once : assert (!rb_fe_release_valid || release_live);
      rb_release_in_id_order : assert (!rb_fe_release_valid || release_in_id_order);
      rb_beat_matches_release : assert (release_after_last_beat);
      rb_release_within_bound : assert (age_ok);
    end
  end

endmodule
