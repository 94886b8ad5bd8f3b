// AW and W acceptance, write checks, install stage toward the write queue and in-order B responses.
module qdc_fe_write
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
    input  logic            [  AXI_ID_W-1:0] s_axi_awid,
    input  logic            [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic            [           7:0] s_axi_awlen,
    input  logic            [           2:0] s_axi_awsize,
    input  logic            [           1:0] s_axi_awburst,
    input  logic            [AXI_USER_W-1:0] s_axi_awuser,
    input  logic                             s_axi_awvalid,
    output logic                             s_axi_awready,
    input  logic            [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic            [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                             s_axi_wvalid,
    output logic                             s_axi_wready,
    output logic            [  AXI_ID_W-1:0] s_axi_bid,
    output logic            [           1:0] s_axi_bresp,
    output logic                             s_axi_bvalid,
    input  logic                             s_axi_bready,
    output logic            [  NUM_PART-1:0] wr_part_ready_o,
    output qdc_wr_install_t                  fe_wq_install_o,
    input  logic                             wq_fe_install_ready_i,
    input  qdc_wq_release_t                  wq_fe_release_i
);

  localparam logic [2:0] LINE_SIZE = 3'(LINE_OFFSET_W);
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned INSTALL_DEPTH = 2;
  localparam int unsigned B_SLOT_W = $clog2(BFIFO_DEPTH);
  localparam int unsigned B_COUNT_W = $clog2(BFIFO_DEPTH + 1);
  localparam int unsigned FREE_COUNT_W = $clog2(WQ_HOST + 1);
  localparam int unsigned RESERVE_W = $bits(part_cfg_i[0].reserve);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PART_W-1:0]   part;
    qdc_dram_addr_t      addr;
    logic                error;
    logic [1:0]          resp;
    logic [7:0]          len;
  } aw_request_t;

  // REQUEST CHECKS
  qdc_dram_addr_t aw_dram_addr;
  logic           aw_out_of_range;
  logic           aw_misaligned;
  logic           aw_slverr;
  aw_request_t    aw_live;

  qdc_addr_map u_addr_map (
      .map_cfg_i     (map_cfg_i),
      .addr_i        (s_axi_awaddr),
      .dram_addr_o   (aw_dram_addr),
      .out_of_range_o(aw_out_of_range),
      .misaligned_o  (aw_misaligned)
  );

  assign aw_slverr = s_axi_awlen != '0
      || s_axi_awsize != LINE_SIZE
      || (s_axi_awburst != BURST_FIXED && s_axi_awburst != BURST_INCR)
      || aw_misaligned;

  assign aw_live.id = s_axi_awid;
  assign aw_live.part = s_axi_awuser;
  assign aw_live.addr = aw_dram_addr;
  assign aw_live.error = aw_slverr || aw_out_of_range;
  assign aw_live.resp = aw_slverr ? AXI_RESP_SLVERR
                      : (aw_out_of_range ? AXI_RESP_DECERR : AXI_RESP_OKAY);
  assign aw_live.len = s_axi_awlen;

  // HANDSHAKE AND HOLD REGISTERS
  // AWREADY and WREADY come from flops and rise together. AW and the first W beat
  // of a write are paired from the ports or from a hold register each. A transfer
  // that arrives without its partner, or a pair that cannot be taken yet, waits in
  // the hold registers, and the ready of a channel stays low while its hold register
  // is full. Writes that bypass the queue (error, all-zero strobe, or after a fatal
  // PHY error) need a B slot but no partition credit. An error burst is taken only
  // after its remaining beats are drained, so those beats never wait for a B slot.
  logic                         awready_q;
  logic                         awready_d;
  logic                         wready_q;
  logic                         wready_d;
  logic                         aw_handshake;
  logic                         w_handshake;
  logic                         w_first;  // first beat of a write, not a drained beat
  logic                         aw_hold_valid_q;
  logic                         aw_hold_valid_d;
  aw_request_t                  aw_hold_q;
  logic                         w_hold_valid_q;
  logic                         w_hold_valid_d;
  logic        [AXI_DATA_W-1:0] w_hold_data_q;
  logic        [AXI_STRB_W-1:0] w_hold_strb_q;
  logic                         aw_present;
  logic                         w_present;
  logic                         pair_valid;
  aw_request_t                  pair;
  logic        [AXI_DATA_W-1:0] pair_data;
  logic        [AXI_STRB_W-1:0] pair_strb;
  logic                         pair_no_op;
  logic                         pair_bypass;
  logic                         pair_burst;  // error write with beats after the first
  logic        [           1:0] pair_resp;
  logic                         write_take;
  logic                         aw_install;
  logic                         aux_ready_q;
  logic                         aux_ready_d;
  logic        [  NUM_PART-1:0] part_ready;
  // Error writes take no write entry, so they need no credit at all.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  NUM_PART-1:0] part_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         drain_q;
  logic                         drain_d;
  logic                         drained_q;  // the held error burst has no beats left

  // With CTRL.ENABLE low a channel stays ready only for the partner of a write that
  // is already half accepted, or for the rest of an error burst.
  assign s_axi_awready = awready_q && (accept_i || w_hold_valid_q);
  assign s_axi_wready = wready_q && (accept_i || aw_hold_valid_q || drain_q);
  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign w_handshake = s_axi_wvalid && s_axi_wready;
  assign w_first = w_handshake && !drain_q;

  assign aw_present = aw_hold_valid_q || aw_handshake;
  assign w_present = w_hold_valid_q || w_first;
  assign pair_valid = aw_present && w_present;
  assign pair = aw_hold_valid_q ? aw_hold_q : aw_live;
  assign pair_data = w_hold_valid_q ? w_hold_data_q : s_axi_wdata;
  assign pair_strb = w_hold_valid_q ? w_hold_strb_q : s_axi_wstrb;
  assign pair_no_op = pair_strb == '0;
  assign pair_bypass = pair.error || pair_no_op || phy_fatal_i;
  assign pair_burst = pair.error && pair.len != '0;
  assign pair_resp = phy_fatal_i ? AXI_RESP_SLVERR : pair.resp;

  assign write_take = pair_valid && (pair_bypass
      ? aux_ready_q && (!pair_burst || drained_q) : part_ready[pair.part]);
  assign aw_install = write_take && !pair_bypass;

  assign aw_hold_valid_d = aw_present && !write_take;
  assign w_hold_valid_d = w_present && !write_take;
  assign awready_d = enable_i && !aw_hold_valid_d && !drain_d;
  assign wready_d = enable_i && (drain_d || !w_hold_valid_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      aw_hold_valid_q <= 1'b0;
      w_hold_valid_q <= 1'b0;
    end else begin
      awready_q <= awready_d;
      wready_q <= wready_d;
      aw_hold_valid_q <= aw_hold_valid_d;
      w_hold_valid_q <= w_hold_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_handshake && !write_take) begin
      aw_hold_q <= aw_live;
    end
    if (w_first && !write_take) begin
      w_hold_data_q <= s_axi_wdata;
      w_hold_strb_q <= s_axi_wstrb;
    end
  end

  // ERROR BEAT DRAIN
  // The beats after the first of an error write are taken and dropped while the
  // pair waits in the hold registers.
  logic [         7:0] drain_left_q;
  logic                drain_beat;
  logic                drain_last;
  logic                drain_start;
  logic [B_SLOT_W-1:0] b_wr_ptr_q;

  assign drain_beat = drain_q && w_handshake;
  assign drain_last = drain_beat && drain_left_q == 8'd1;
  assign drain_start = pair_valid && pair_burst && !drain_q && !drained_q;
  assign drain_d = drain_start || (drain_q && !drain_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      drained_q <= 1'b0;
      drain_left_q <= '0;
    end else begin
      drain_q <= drain_d;
      if (drain_last) begin
        drained_q <= 1'b1;
      end else if (write_take) begin
        drained_q <= 1'b0;
      end
      if (drain_start) begin
        drain_left_q <= pair.len;
      end else if (drain_beat) begin
        drain_left_q <= drain_left_q - 8'd1;
      end
    end
  end

  // INSTALL STAGE
  // Two entries, so a registered ready bit can promise a place whatever the write
  // queue answers in the cycle the request arrives.
  logic           [INSTALL_DEPTH-1:0]                 inst_valid_q;
  logic           [INSTALL_DEPTH-1:0][    PART_W-1:0] inst_part_q;
  qdc_dram_addr_t [INSTALL_DEPTH-1:0]                 inst_addr_q;
  logic           [INSTALL_DEPTH-1:0][AXI_STRB_W-1:0] inst_strb_q;
  logic           [INSTALL_DEPTH-1:0][AXI_DATA_W-1:0] inst_data_q;
  logic           [INSTALL_DEPTH-1:0][  B_SLOT_W-1:0] inst_slot_q;
  logic                                               inst_pop;
  logic                                               head_kept;
  logic                                               load_head;
  logic                                               load_tail;
  logic           [INSTALL_DEPTH-1:0]                 inst_valid_d;

  assign inst_pop = inst_valid_q[0] && wq_fe_install_ready_i;
  assign head_kept = inst_valid_q[0] && !inst_pop;
  assign load_head = !head_kept && (inst_valid_q[1] || aw_install);
  assign load_tail = aw_install && (inst_valid_q[1] || head_kept);
  assign inst_valid_d[0] = head_kept || inst_valid_q[1] || aw_install;
  assign inst_valid_d[1] = (inst_valid_q[1] && !inst_pop) || load_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_valid_q <= '0;
    end else begin
      inst_valid_q <= inst_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_head) begin
      if (inst_valid_q[1]) begin
        inst_part_q[0] <= inst_part_q[1];
        inst_addr_q[0] <= inst_addr_q[1];
        inst_strb_q[0] <= inst_strb_q[1];
        inst_data_q[0] <= inst_data_q[1];
        inst_slot_q[0] <= inst_slot_q[1];
      end else begin
        inst_part_q[0] <= pair.part;
        inst_addr_q[0] <= pair.addr;
        inst_strb_q[0] <= pair_strb;
        inst_data_q[0] <= pair_data;
        inst_slot_q[0] <= b_wr_ptr_q;
      end
    end
    if (load_tail) begin
      inst_part_q[1] <= pair.part;
      inst_addr_q[1] <= pair.addr;
      inst_strb_q[1] <= pair_strb;
      inst_data_q[1] <= pair_data;
      inst_slot_q[1] <= b_wr_ptr_q;
    end
  end

  assign fe_wq_install_o.valid = inst_valid_q[0];
  assign fe_wq_install_o.part  = inst_part_q[0];
  assign fe_wq_install_o.addr  = inst_addr_q[0];
  assign fe_wq_install_o.strb  = inst_strb_q[0];
  assign fe_wq_install_o.data  = inst_data_q[0];

  // B FIFO
  // Slots are taken in acceptance order. A good write's slot completes at its install
  // handshake, and a write that bypasses the queue at once.
  logic [BFIFO_DEPTH-1:0][AXI_ID_W-1:0] b_id_q;
  logic [BFIFO_DEPTH-1:0][         1:0] b_resp_q;
  logic [BFIFO_DEPTH-1:0]               b_done_q;
  logic [   B_SLOT_W-1:0]               b_rd_ptr_q;
  logic [  B_COUNT_W-1:0]               b_stored_q;
  logic [  B_COUNT_W-1:0]               b_pending_q;  // accepted writes whose B has not handshaken
  logic [  B_COUNT_W-1:0]               b_pending_d;
  logic                                 b_valid_q;
  logic [   AXI_ID_W-1:0]               b_out_id_q;
  logic [            1:0]               b_out_resp_q;
  logic                                 b_move;
  logic                                 b_pop;
  logic                                 b_room_next;

  assign b_move = b_stored_q != '0 && b_done_q[b_rd_ptr_q] && (!b_valid_q || s_axi_bready);
  assign b_pop = b_valid_q && s_axi_bready;
  assign b_pending_d = b_pending_q + B_COUNT_W'(write_take) - B_COUNT_W'(b_pop);
  assign b_room_next = b_pending_d < B_COUNT_W'(BFIFO_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_done_q <= '0;
      b_wr_ptr_q <= '0;
      b_rd_ptr_q <= '0;
      b_stored_q <= '0;
      b_pending_q <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (write_take) begin
        b_done_q[b_wr_ptr_q] <= pair_bypass;
        b_wr_ptr_q <= b_wr_ptr_q + B_SLOT_W'(1);
      end
      if (inst_pop) begin
        b_done_q[inst_slot_q[0]] <= 1'b1;
      end
      if (b_move) begin
        b_rd_ptr_q <= b_rd_ptr_q + B_SLOT_W'(1);
      end
      b_stored_q  <= b_stored_q + B_COUNT_W'(write_take) - B_COUNT_W'(b_move);
      b_pending_q <= b_pending_d;
      if (b_move) begin
        b_valid_q <= 1'b1;
      end else if (b_pop) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_take) begin
      b_id_q[b_wr_ptr_q]   <= pair.id;
      b_resp_q[b_wr_ptr_q] <= pair_resp;
    end
    if (b_move) begin
      b_out_id_q   <= b_id_q[b_rd_ptr_q];
      b_out_resp_q <= b_resp_q[b_rd_ptr_q];
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid = b_out_id_q;
  assign s_axi_bresp = b_out_resp_q;

  // ENTRY CREDIT
  // Free host entries of the write queue, where a merge gives its entry back.
  logic [FREE_COUNT_W-1:0] free_count_q;
  logic [FREE_COUNT_W-1:0] free_base;
  logic                    free_next;

  assign free_base = free_count_q
      + FREE_COUNT_W'(wq_fe_release_i.free_valid)
      + FREE_COUNT_W'(wq_fe_release_i.merge_valid);
  assign free_next = aw_install ? free_base > FREE_COUNT_W'(1) : free_base != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= FREE_COUNT_W'(WQ_HOST);
    end else begin
      free_count_q <= free_base - FREE_COUNT_W'(aw_install);
    end
  end

  // PARTITION CREDIT
  logic [NUM_PART-1:0][RESERVE_W-1:0] reserve;
  logic                               room_next;
  logic [NUM_PART-1:0]                port_ready;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PART; part++) begin
      reserve[part] = part_cfg_i[part].reserve;
    end
  end

  assign room_next = free_next && b_room_next && !inst_valid_d[1] && !drain_d;

  qdc_part_credit #(
      .SIZE     (WQ_HOST),
      .RESERVE_W(RESERVE_W)
  ) u_credit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .reserve_i       (reserve),
      .capped_i        (capped_i),
      .act_limited_i   (act_limited_i),
      .alloc_valid_i   (aw_install),
      .alloc_part_i    (pair.part),
      .release_valid_i ({wq_fe_release_i.merge_valid, wq_fe_release_i.free_valid}),
      .release_part_i  ({wq_fe_release_i.merge_part, wq_fe_release_i.free_part}),
      .room_next_i     (room_next),
      .port_open_next_i(awready_d && wready_d),
      .port_any_next_i (phy_fatal_i && aux_ready_d),
      .part_ready_o    (part_ready),
      .part_open_o     (part_open),
      .port_ready_o    (port_ready)
  );

  assign wr_part_ready_o = port_ready & {NUM_PART{accept_i}};

  // After a fatal PHY error every write bypasses the queue, so the port bits need
  // only a B slot.
  assign aux_ready_d = enable_i && b_room_next && !drain_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_ready_q <= 1'b0;
    end else begin
      aux_ready_q <= aux_ready_d;
    end
  end

endmodule
