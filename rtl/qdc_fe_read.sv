// AR channel acceptance, request checks, host read index allocation and read credit.
module qdc_fe_read
  import qdc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  logic                             accept_i,
    input  logic                             phy_fatal_i,
    input  qdc_map_cfg_t                     map_cfg_i,
    input  qdc_part_cfg_t   [  NUM_PART-1:0] part_cfg_i,
    input  logic            [  NUM_PART-1:0] capped_i,
    input  logic            [  NUM_PART-1:0] act_limited_i,
    input  logic            [  AXI_ID_W-1:0] s_axi_arid,
    input  logic            [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic            [           7:0] s_axi_arlen,
    input  logic            [           2:0] s_axi_arsize,
    input  logic            [           1:0] s_axi_arburst,
    input  logic            [AXI_USER_W-1:0] s_axi_aruser,
    input  logic                             s_axi_arvalid,
    output logic                             s_axi_arready,
    output logic            [  NUM_PART-1:0] rd_part_ready_o,
    output qdc_rd_install_t                  fe_rq_install_o,
    output logic                             fe_rb_alloc_valid_o,
    output logic            [  RQ_IDX_W-1:0] fe_rb_alloc_idx_o,
    output logic            [  AXI_ID_W-1:0] fe_rb_alloc_id_o,
    output logic            [    PART_W-1:0] fe_rb_alloc_part_o,
    output logic            [           1:0] fe_rb_alloc_resp_o,
    output logic            [           7:0] fe_rb_alloc_len_o,
    input  logic                             rb_fe_release_valid_i,
    input  logic            [  RQ_IDX_W-1:0] rb_fe_release_idx_i,
    input  logic            [    PART_W-1:0] rb_fe_release_part_i
);

  localparam logic [2:0] LINE_SIZE = 3'(LINE_OFFSET_W);
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PART_W-1:0]   part;
    qdc_dram_addr_t      addr;
    logic                error;
    logic [1:0]          resp;
    logic [7:0]          len;
  } ar_request_t;

  qdc_dram_addr_t                ar_dram_addr;
  logic                          ar_out_of_range;
  logic                          ar_misaligned;
  logic                          ar_slverr;
  ar_request_t                   ar_live;
  logic                          arready_q;
  logic                          arready_d;
  logic                          ar_handshake;
  logic                          hold_valid_q;
  logic                          hold_valid_d;
  ar_request_t                   hold_q;
  logic                          head_valid;
  ar_request_t                   head;
  logic                          ar_take;

  logic           [ RQ_HOST-1:0] free_q;
  logic           [ RQ_HOST-1:0] free_d;
  logic           [ RQ_HOST-1:0] alloc_onehot;
  logic           [RQ_IDX_W-1:0] alloc_idx;
  logic           [ RQ_HOST-1:0] rest;  // free indexes other than the candidate
  logic           [ RQ_HOST-1:0] first_all_onehot;
  logic           [RQ_IDX_W-1:0] first_all_idx;
  logic           [ RQ_HOST-1:0] first_rest_onehot;
  logic           [RQ_IDX_W-1:0] first_rest_idx;
  logic                          free_next;

  localparam int unsigned RESERVE_W = $bits(part_cfg_i[0].reserve);

  logic           [NUM_PART-1:0]                part_ready;
  logic           [NUM_PART-1:0]                part_open;  // cap and ACT limit aside
  logic           [NUM_PART-1:0]                port_ready;
  logic           [NUM_PART-1:0]                dram_capped;
  logic           [NUM_PART-1:0]                dram_act_limited;
  logic           [NUM_PART-1:0][RESERVE_W-1:0] reserve;

  logic                                         install_valid_q;
  logic           [RQ_IDX_W-1:0]                install_idx_q;
  logic           [  PART_W-1:0]                install_part_q;
  qdc_dram_addr_t                               install_addr_q;
  logic                                         rb_alloc_valid_q;
  logic           [RQ_IDX_W-1:0]                rb_alloc_idx_q;
  logic           [AXI_ID_W-1:0]                rb_alloc_id_q;
  logic           [  PART_W-1:0]                rb_alloc_part_q;
  logic           [         1:0]                rb_alloc_resp_q;
  logic           [         7:0]                rb_alloc_len_q;

  // REQUEST CHECKS
  qdc_addr_map u_addr_map (
      .map_cfg_i     (map_cfg_i),
      .addr_i        (s_axi_araddr),
      .dram_addr_o   (ar_dram_addr),
      .out_of_range_o(ar_out_of_range),
      .misaligned_o  (ar_misaligned)
  );

  assign ar_slverr = s_axi_arlen != '0
      || s_axi_arsize != LINE_SIZE
      || (s_axi_arburst != BURST_FIXED && s_axi_arburst != BURST_INCR)
      || ar_misaligned;

  assign ar_live.id = s_axi_arid;
  assign ar_live.part = s_axi_aruser;
  assign ar_live.addr = ar_dram_addr;
  assign ar_live.error = ar_slverr || ar_out_of_range;
  assign ar_live.resp = ar_slverr ? AXI_RESP_SLVERR
                      : (ar_out_of_range ? AXI_RESP_DECERR : AXI_RESP_OKAY);
  assign ar_live.len = s_axi_arlen;

  // HANDSHAKE AND HOLD REGISTER
  // ARREADY comes from a flop. A request accepted in a cycle in which it cannot get
  // its index and credit waits in the hold register, and ARREADY stays low until it
  // has left. An error read needs no DRAM, so a capped or ACT-limited partition may
  // still take one from its reserve or the pool.
  assign s_axi_arready = arready_q && accept_i;
  assign ar_handshake = s_axi_arvalid && s_axi_arready;
  assign head_valid = hold_valid_q || ar_handshake;
  assign head = hold_valid_q ? hold_q : ar_live;
  assign ar_take = head_valid && (head.error ? part_open[head.part] : part_ready[head.part]);
  assign hold_valid_d = head_valid && !ar_take;
  assign arready_d = enable_i && !hold_valid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      arready_q <= arready_d;
      hold_valid_q <= hold_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_handshake && !ar_take) begin
      hold_q <= ar_live;
    end
  end

  // FREE LIST
  // The index for the next AR is held in a register. Its successor is found from
  // registered state both with and without the candidate, and the take only
  // picks one, which keeps the find-first off the AXI input path. A released index
  // becomes a candidate one cycle later.
  function automatic logic [RQ_HOST-1:0] lowest_one(logic [RQ_HOST-1:0] bits);
    logic [RQ_HOST-1:0] onehot;
    for (int unsigned index = 0; index < RQ_HOST; index++) begin
      onehot[index] = bits[index] && !(|(bits & ((RQ_HOST'(1) << index) - RQ_HOST'(1))));
    end
    return onehot;
  endfunction

  function automatic logic [RQ_IDX_W-1:0] index_of(logic [RQ_HOST-1:0] onehot);
    logic [RQ_IDX_W-1:0] index_value;
    index_value = '0;
    for (int unsigned index = 0; index < RQ_HOST; index++) begin
      if (onehot[index]) begin
        index_value = index_value | RQ_IDX_W'(index);
      end
    end
    return index_value;
  endfunction

  assign rest = free_q & ~alloc_onehot;
  assign first_all_onehot = lowest_one(free_q);
  assign first_all_idx = index_of(first_all_onehot);
  assign first_rest_onehot = lowest_one(rest);
  assign first_rest_idx = index_of(first_rest_onehot);
  assign free_next = ar_take ? |rest : |free_q;

  always_comb begin
    free_d = free_q;
    if (ar_take) begin
      free_d = rest;
    end
    if (rb_fe_release_valid_i) begin
      free_d[rb_fe_release_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      alloc_onehot <= RQ_HOST'(1);
      alloc_idx <= '0;
    end else begin
      free_q <= free_d;
      alloc_onehot <= ar_take ? first_rest_onehot : first_all_onehot;
      alloc_idx <= ar_take ? first_rest_idx : first_all_idx;
    end
  end

  // PARTITION CREDIT
  // Every read counts in its partition's occupancy until its R handshake. After a fatal PHY
  // error no read needs the DRAM, so cap and ACT limit no longer close a partition.
  assign dram_capped = capped_i & ~{NUM_PART{phy_fatal_i}};
  assign dram_act_limited = act_limited_i & ~{NUM_PART{phy_fatal_i}};

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      reserve[part] = part_cfg_i[part].reserve;
    end
  end

  qdc_part_credit #(
      .SIZE     (RQ_HOST),
      .RESERVE_W(RESERVE_W)
  ) u_credit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .reserve_i       (reserve),
      .capped_i        (dram_capped),
      .act_limited_i   (dram_act_limited),
      .alloc_valid_i   (ar_take),
      .alloc_part_i    (head.part),
      .release_valid_i ({1'b0, rb_fe_release_valid_i}),
      .release_part_i  ({PART_W'(0), rb_fe_release_part_i}),
      .room_next_i     (free_next),
      .port_open_next_i(arready_d),
      .port_any_next_i (1'b0),
      .part_ready_o    (part_ready),
      .part_open_o     (part_open),
      .port_ready_o    (port_ready)
  );

  assign rd_part_ready_o = port_ready & {NUM_PART{accept_i}};

  // DECODE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q  <= 1'b0;
      rb_alloc_valid_q <= 1'b0;
    end else begin
      install_valid_q  <= ar_take && !head.error;
      rb_alloc_valid_q <= ar_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      install_idx_q   <= alloc_idx;
      install_part_q  <= head.part;
      install_addr_q  <= head.addr;
      rb_alloc_idx_q  <= alloc_idx;
      rb_alloc_id_q   <= head.id;
      rb_alloc_part_q <= head.part;
      rb_alloc_resp_q <= head.resp;
      rb_alloc_len_q  <= head.len;
    end
  end

  assign fe_rq_install_o.valid = install_valid_q;
  assign fe_rq_install_o.idx = install_idx_q;
  assign fe_rq_install_o.part = install_part_q;
  assign fe_rq_install_o.addr = install_addr_q;
  assign fe_rb_alloc_valid_o = rb_alloc_valid_q;
  assign fe_rb_alloc_idx_o = rb_alloc_idx_q;
  assign fe_rb_alloc_id_o = rb_alloc_id_q;
  assign fe_rb_alloc_part_o = rb_alloc_part_q;
  assign fe_rb_alloc_resp_o = rb_alloc_resp_q;
  assign fe_rb_alloc_len_o = rb_alloc_len_q;

endmodule
