module qdc_fe_write_formal
  import qdc_pkg::*;
#(
    parameter bit FAIR = 1'b0  // host and write queue of the bounded B
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable_i,
    input logic                             accept_i,
    input logic                             phy_fatal_i,
    input qdc_map_cfg_t                     map_cfg_i,
    input qdc_part_cfg_t   [  NUM_PART-1:0] part_cfg_i,
    input logic            [  NUM_PART-1:0] capped_i,
    input logic            [  NUM_PART-1:0] act_limited_i,
    input logic            [  AXI_ID_W-1:0] s_axi_awid,
    input logic            [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic            [           7:0] s_axi_awlen,
    input logic            [           2:0] s_axi_awsize,
    input logic            [           1:0] s_axi_awburst,
    input logic            [AXI_USER_W-1:0] s_axi_awuser,
    input logic                             s_axi_awvalid,
    input logic            [AXI_DATA_W-1:0] s_axi_wdata,
    input logic            [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                             s_axi_wvalid,
    input logic                             s_axi_bready,
    input logic                             wq_fe_install_ready_i,
    input qdc_wq_release_t                  wq_fe_release_i,
    input logic                             track_i  // follow the write accepted now
);

  localparam int unsigned COUNT_W = 6;

  logic                  s_axi_awready;
  logic                  s_axi_wready;
  logic [  AXI_ID_W-1:0] s_axi_bid;
  logic [           1:0] s_axi_bresp;
  logic                  s_axi_bvalid;
  logic [  NUM_PART-1:0] wr_part_ready;
  qdc_wr_install_t       fe_wq_install;

  qdc_fe_write u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .enable_i             (enable_i),
      .accept_i             (accept_i),
      .phy_fatal_i          (phy_fatal_i),
      .map_cfg_i            (map_cfg_i),
      .part_cfg_i           (part_cfg_i),
      .capped_i             (capped_i),
      .act_limited_i        (act_limited_i),
      .s_axi_awid           (s_axi_awid),
      .s_axi_awaddr         (s_axi_awaddr),
      .s_axi_awlen          (s_axi_awlen),
      .s_axi_awsize         (s_axi_awsize),
      .s_axi_awburst        (s_axi_awburst),
      .s_axi_awuser         (s_axi_awuser),
      .s_axi_awvalid        (s_axi_awvalid),
      .s_axi_awready        (s_axi_awready),
      .s_axi_wdata          (s_axi_wdata),
      .s_axi_wstrb          (s_axi_wstrb),
      .s_axi_wvalid         (s_axi_wvalid),
      .s_axi_wready         (s_axi_wready),
      .s_axi_bid            (s_axi_bid),
      .s_axi_bresp          (s_axi_bresp),
      .s_axi_bvalid         (s_axi_bvalid),
      .s_axi_bready         (s_axi_bready),
      .wr_part_ready_o      (wr_part_ready),
      .fe_wq_install_o      (fe_wq_install),
      .wq_fe_install_ready_i(wq_fe_install_ready_i),
      .wq_fe_release_i      (wq_fe_release_i)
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

  // AXI RULES
  // A valid stays high with a steady payload until its handshake.
  logic                  aw_waiting_q;
  logic                  w_waiting_q;
  logic [  AXI_ID_W-1:0] aw_id_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [           7:0] aw_len_q;
  logic [           2:0] aw_size_q;
  logic [           1:0] aw_burst_q;
  logic [AXI_USER_W-1:0] aw_user_q;
  logic [AXI_STRB_W-1:0] w_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
      w_waiting_q  <= 1'b0;
    end else begin
      aw_waiting_q <= s_axi_awvalid && !s_axi_awready;
      w_waiting_q  <= s_axi_wvalid && !s_axi_wready;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_id_q    <= s_axi_awid;
    aw_addr_q  <= s_axi_awaddr;
    aw_len_q   <= s_axi_awlen;
    aw_size_q  <= s_axi_awsize;
    aw_burst_q <= s_axi_awburst;
    aw_user_q  <= s_axi_awuser;
    w_strb_q   <= s_axi_wstrb;
  end

  always_comb begin
    if (checking && aw_waiting_q) begin
      assume (s_axi_awvalid && s_axi_awid == aw_id_q && s_axi_awaddr == aw_addr_q
              && s_axi_awlen == aw_len_q && s_axi_awsize == aw_size_q
              && s_axi_awburst == aw_burst_q && s_axi_awuser == aw_user_q);
    end
    if (checking && w_waiting_q) begin
      assume (s_axi_wvalid && s_axi_wstrb == w_strb_q);
    end
  end

  // WRITE QUEUE RULE
  // The write queue frees or merges only entries that were installed.
  logic [COUNT_W-1:0] installed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installed_q <= '0;
    end else begin
      installed_q <= installed_q
          + COUNT_W'(fe_wq_install.valid && wq_fe_install_ready_i)
          - COUNT_W'(wq_fe_release_i.free_valid) - COUNT_W'(wq_fe_release_i.merge_valid);
    end
  end

  always_comb begin
    if (checking) begin
      assume (COUNT_W'(wq_fe_release_i.free_valid) + COUNT_W'(wq_fe_release_i.merge_valid)
              <= installed_q);
    end
  end

  // TRACKED WRITE
  // One write, chosen freely at its AW handshake, is followed to its B. Every B before
  // it belongs to an older write.
  logic                aw_handshake;
  logic                b_handshake;
  logic [COUNT_W-1:0]  outstanding_q;  // accepted writes without their B
  logic                tracking_q;
  logic [COUNT_W-1:0]  ahead_q;  // older writes still owed a B
  logic [AXI_ID_W-1:0] tracked_id_q;

  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign b_handshake  = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(aw_handshake) - COUNT_W'(b_handshake);
      if (tracking_q && b_handshake) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - COUNT_W'(1);
        end
      end
      if (!tracking_q && aw_handshake && track_i) begin
        tracking_q <= 1'b1;
        ahead_q <= outstanding_q - COUNT_W'(b_handshake);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && aw_handshake && track_i) begin
      tracked_id_q <= s_axi_awid;
    end
  end

  // B FIFO INVARIANTS
  // Induction steps start from any state, so the order proof carries where the tracked
  // write is: in the AW hold register, in a B slot or in the B output register.
  localparam int unsigned B_SLOT_W = $clog2(BFIFO_DEPTH);
  localparam int unsigned B_COUNT_W = $clog2(BFIFO_DEPTH + 1);

  logic                tracked_taken_q;
  logic                tracked_shown_q;
  logic [B_SLOT_W-1:0] tracked_slot_q;
  logic [B_SLOT_W-1:0] tracked_distance;
  logic                counts_ok;
  logic                tracked_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_taken_q <= 1'b0;
      tracked_shown_q <= 1'b0;
    end else begin
      if (!tracking_q && aw_handshake && track_i) begin
        tracked_taken_q <= u_dut.write_take;
        tracked_shown_q <= 1'b0;
      end else if (tracking_q && !tracked_taken_q && u_dut.write_take) begin
        tracked_taken_q <= 1'b1;
      end
      if (tracking_q && tracked_taken_q && u_dut.b_move && u_dut.b_rd_ptr_q == tracked_slot_q) begin
        tracked_shown_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((!tracking_q && aw_handshake && track_i) || (tracking_q && !tracked_taken_q)) begin
      tracked_slot_q <= u_dut.b_wr_ptr_q;
    end
  end

  always_comb begin
    tracked_distance = tracked_slot_q - u_dut.b_rd_ptr_q;
    counts_ok = outstanding_q == COUNT_W'(u_dut.b_pending_q) + COUNT_W'(u_dut.aw_hold_valid_q)
        && u_dut.b_pending_q == u_dut.b_stored_q + B_COUNT_W'(u_dut.b_valid_q)
        && u_dut.b_stored_q <= B_COUNT_W'(BFIFO_DEPTH)
        && B_SLOT_W'(u_dut.b_stored_q) == u_dut.b_wr_ptr_q - u_dut.b_rd_ptr_q;
    if (!tracking_q) begin
      tracked_ok = 1'b1;
    end else if (!tracked_taken_q) begin
      tracked_ok = u_dut.aw_hold_valid_q && u_dut.aw_hold_q.id == tracked_id_q
          && ahead_q == COUNT_W'(u_dut.b_pending_q) && !tracked_shown_q;
    end else if (!tracked_shown_q) begin
      tracked_ok = B_COUNT_W'(tracked_distance) < u_dut.b_stored_q
          && u_dut.b_id_q[tracked_slot_q] == tracked_id_q
          && ahead_q == COUNT_W'(tracked_distance) + COUNT_W'(u_dut.b_valid_q);
    end else begin
      tracked_ok = u_dut.b_valid_q && ahead_q == '0 && u_dut.b_out_id_q == tracked_id_q;
    end
  end

  // FAIR ENVIRONMENT
  // The bounded B holds for a host that always takes B and a write queue that always takes
  // installs. A write is timed from its take, which for an error burst follows its last W
  // beat, because the host may send those beats at any pace.
  localparam int unsigned B_WAIT = BFIFO_DEPTH + 4;
  localparam int unsigned AGE_W = $clog2(B_WAIT + 2);

  logic [AGE_W-1:0] taken_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_age_q <= '0;
    end else if (!tracking_q || !tracked_taken_q) begin
      taken_age_q <= '0;
    end else if (taken_age_q != '1) begin
      taken_age_q <= taken_age_q + AGE_W'(1);
    end
  end

  always_comb begin
    if (FAIR && checking) begin
      assume (s_axi_bready && wq_fe_install_ready_i);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (checking) begin
      fe_write_b_fifo_invariant : assert (counts_ok && tracked_ok);
      fe_write_b_within_bound : assert (!tracking_q || !tracked_taken_q
                                        || 32'(taken_age_q) <= B_WAIT);
      fe_write_b_has_write : assert (!b_handshake || outstanding_q != '0);
      fe_write_b_in_order : assert (!(tracking_q && b_handshake && ahead_q == '0)
                                    || s_axi_bid == tracked_id_q);
    end
  end

endmodule
