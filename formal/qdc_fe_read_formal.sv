module qdc_fe_read_formal
  import qdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable_i,
    input logic                             phy_fatal_i,
    input qdc_map_cfg_t                     map_cfg_i,
    input qdc_part_cfg_t   [  NUM_PART-1:0] part_cfg_i,
    input logic            [  NUM_PART-1:0] capped_i,
    input logic            [  NUM_PART-1:0] act_limited_i,
    input logic            [  AXI_ID_W-1:0] s_axi_arid,
    input logic            [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic            [           7:0] s_axi_arlen,
    input logic            [           2:0] s_axi_arsize,
    input logic            [           1:0] s_axi_arburst,
    input logic            [AXI_USER_W-1:0] s_axi_aruser,
    input logic                             s_axi_arvalid,
    input logic                             rb_fe_release_valid_i,
    input logic            [  RQ_IDX_W-1:0] rb_fe_release_idx_i,
    input logic            [    PART_W-1:0] rb_fe_release_part_i
);

  logic                  s_axi_arready;
  logic [  NUM_PART-1:0] rd_part_ready;
  qdc_rd_install_t       fe_rq_install;
  logic                  fe_rb_alloc_valid;
  logic [  RQ_IDX_W-1:0] fe_rb_alloc_idx;
  logic [  AXI_ID_W-1:0] fe_rb_alloc_id;
  logic [    PART_W-1:0] fe_rb_alloc_part;
  logic [           1:0] fe_rb_alloc_resp;
  logic [           7:0] fe_rb_alloc_len;

  qdc_fe_read u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .enable_i             (enable_i),
      .phy_fatal_i          (phy_fatal_i),
      .map_cfg_i            (map_cfg_i),
      .part_cfg_i           (part_cfg_i),
      .capped_i             (capped_i),
      .act_limited_i        (act_limited_i),
      .s_axi_arid           (s_axi_arid),
      .s_axi_araddr         (s_axi_araddr),
      .s_axi_arlen          (s_axi_arlen),
      .s_axi_arsize         (s_axi_arsize),
      .s_axi_arburst        (s_axi_arburst),
      .s_axi_aruser         (s_axi_aruser),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .rd_part_ready_o      (rd_part_ready),
      .fe_rq_install_o      (fe_rq_install),
      .fe_rb_alloc_valid_o  (fe_rb_alloc_valid),
      .fe_rb_alloc_idx_o    (fe_rb_alloc_idx),
      .fe_rb_alloc_id_o     (fe_rb_alloc_id),
      .fe_rb_alloc_part_o   (fe_rb_alloc_part),
      .fe_rb_alloc_resp_o   (fe_rb_alloc_resp),
      .fe_rb_alloc_len_o    (fe_rb_alloc_len),
      .rb_fe_release_valid_i(rb_fe_release_valid_i),
      .rb_fe_release_idx_i  (rb_fe_release_idx_i),
      .rb_fe_release_part_i (rb_fe_release_part_i)
  );

  // RESET
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  // SHADOW INDEXES
  logic [RQ_HOST-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned index = 0; index < RQ_HOST; index++) begin
        if (rb_fe_release_valid_i && rb_fe_release_idx_i == RQ_IDX_W'(index)) begin
          held_q[index] <= 1'b0;
        end
        if (fe_rb_alloc_valid && fe_rb_alloc_idx == RQ_IDX_W'(index)) begin
          held_q[index] <= 1'b1;
        end
      end
    end
  end

  // RETURN BUFFER RULE
  // The return buffer releases only an index it holds, once.
  always_comb begin
    if (reset_seen_q && rst_ni && rb_fe_release_valid_i) begin
      assume (rb_fe_release_idx_i < RQ_IDX_W'(RQ_HOST) && held_q[rb_fe_release_idx_i]);
    end
  end

  // FREE LIST INVARIANTS
  // Induction steps start from any state, so the proof of a free index carries these.
  logic [ RQ_HOST-1:0] taken_now;
  logic [RQ_IDX_W-1:0] candidate_idx;
  logic                candidate_ok;

  always_comb begin
    candidate_idx = '0;
    for (int unsigned index = 0; index < RQ_HOST; index++) begin
      taken_now[index] = held_q[index]
          || (fe_rb_alloc_valid && fe_rb_alloc_idx == RQ_IDX_W'(index));
      if (u_dut.alloc_onehot[index]) begin
        candidate_idx = candidate_idx | RQ_IDX_W'(index);
      end
    end
    candidate_ok = (u_dut.alloc_onehot & ~u_dut.free_q) == '0
        && (u_dut.alloc_onehot & (u_dut.alloc_onehot - RQ_HOST'(1))) == '0
        && u_dut.alloc_idx == candidate_idx
        && (u_dut.alloc_onehot != '0 || u_dut.part_open == '0);
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (reset_seen_q && rst_ni) begin
      fe_read_free_list_invariant : assert (u_dut.free_q == ~taken_now && candidate_ok);
      fe_read_index_free : assert (!fe_rb_alloc_valid
                                   || (fe_rb_alloc_idx < RQ_IDX_W'(RQ_HOST)
                                       && !held_q[fe_rb_alloc_idx]));
      fe_read_install_matches : assert (fe_rq_install.valid == (fe_rb_alloc_valid
                                         && fe_rb_alloc_resp == AXI_RESP_OKAY)
                                        && (!fe_rq_install.valid
                                            || fe_rq_install.idx == fe_rb_alloc_idx));
    end
  end

endmodule
