// Assertions for the AW and W hold registers, the write install stage, the error-beat drain and the B FIFO.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_fe_write_checker
  import qdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable_i,
    input logic                             accept_i,
    input logic                             phy_fatal_i,
    input logic [             AXI_ID_W-1:0] s_axi_awid,
    input logic [           AXI_USER_W-1:0] s_axi_awuser,
    input logic                             s_axi_awvalid,
    input logic                             s_axi_awready,
    input logic [           AXI_DATA_W-1:0] s_axi_wdata,
    input logic [           AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                             s_axi_wvalid,
    input logic                             s_axi_wready,
    input logic [             NUM_PART-1:0] wr_part_ready_o,
    input logic                             aw_handshake,
    input logic                             w_first,
    input logic                             write_take,
    input logic                             pair_burst,
    input logic                             aw_install,
    input logic                             aw_hold_valid_q,
    input logic                             w_hold_valid_q,
    input logic [             AXI_ID_W-1:0] pair_id,
    input logic [               PART_W-1:0] pair_part,
    input logic [           AXI_DATA_W-1:0] pair_data,
    input logic [           AXI_STRB_W-1:0] pair_strb,
    input logic [                      1:0] pair_resp,
    input logic                             drain_q,
    input logic                             inst_pop,
    input logic [                      1:0] inst_valid_q,
    input logic [$clog2(BFIFO_DEPTH+1)-1:0] b_pending_q,
    input logic [$clog2(BFIFO_DEPTH+1)-1:0] b_stored_q,
    input logic [    $clog2(WQ_HOST+1)-1:0] free_count_q,
    input logic [    $clog2(WQ_HOST+1)-1:0] free_base,
    input logic [             AXI_ID_W-1:0] s_axi_bid,
    input logic                             s_axi_bvalid,
    input logic                             s_axi_bready,
    input logic                             wq_fe_install_ready_i
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // The properties are disabled by the reset that the design uses asynchronously.
  /* verilator lint_off SYNCASYNCNET */

  // READY OUTPUTS AND PROMISE
  // An error burst is taken after its remaining beats, so the promise covers only its handshake.
  a_promise_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_awvalid && s_axi_wvalid && wr_part_ready_o[s_axi_awuser])
        |-> aw_handshake && w_first && (write_take || pair_burst));

  a_port_bits_need_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    wr_part_ready_o != '0 |-> s_axi_awready && s_axi_wready && !drain_q);

  a_ready_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (!aw_hold_valid_q && !w_hold_valid_q && !drain_q) |-> s_axi_awready == s_axi_wready);

  a_ready_needs_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !enable_i |=> !s_axi_awready && !s_axi_wready && wr_part_ready_o == '0);

  // With CTRL.ENABLE low only the partner of a half-accepted write or the rest of an
  // error burst may be taken.
  a_ready_needs_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !accept_i |-> wr_part_ready_o == '0
        && (!s_axi_awready || (w_hold_valid_q && !aw_hold_valid_q))
        && (!s_axi_wready || (aw_hold_valid_q && !w_hold_valid_q) || drain_q));

  // HOLD REGISTERS
  // Shadows of the AW and the first W beat taken at the ports and not yet taken as a
  // pair. At most one of each may wait, and the pair must be made of exactly those.
  logic [  AXI_ID_W-1:0] shadow_id_q;
  logic [    PART_W-1:0] shadow_part_q;
  logic [AXI_DATA_W-1:0] shadow_data_q;
  logic [AXI_STRB_W-1:0] shadow_strb_q;
  logic [           1:0] shadow_aw_count_q;
  logic [           1:0] shadow_w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_aw_count_q <= '0;
      shadow_w_count_q  <= '0;
    end else begin
      shadow_aw_count_q <= shadow_aw_count_q + 2'(aw_handshake) - 2'(write_take);
      shadow_w_count_q  <= shadow_w_count_q + 2'(w_first) - 2'(write_take);
      if (aw_handshake && !write_take) begin
        shadow_id_q   <= s_axi_awid;
        shadow_part_q <= PART_W'(s_axi_awuser);
      end
      if (w_first && !write_take) begin
        shadow_data_q <= s_axi_wdata;
        shadow_strb_q <= s_axi_wstrb;
      end
    end
  end

  a_aw_hold_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    aw_handshake |-> !aw_hold_valid_q);

  a_w_hold_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    w_first |-> !w_hold_valid_q);

  a_hold_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    shadow_aw_count_q == 2'(aw_hold_valid_q) && shadow_w_count_q == 2'(w_hold_valid_q));

  a_take_needs_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    write_take |-> (aw_hold_valid_q || aw_handshake) && (w_hold_valid_q || w_first));

  a_aw_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (aw_hold_valid_q && !write_take) |=> aw_hold_valid_q && $stable(
      {pair_id, pair_part}
  ));

  a_w_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (w_hold_valid_q && !write_take) |=> w_hold_valid_q && $stable(
      {pair_data, pair_strb}
  ));

  a_pair_aw_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    write_take |-> (shadow_aw_count_q != '0
        ? pair_id == shadow_id_q && pair_part == shadow_part_q
        : pair_id == s_axi_awid && pair_part == PART_W'(s_axi_awuser)));

  a_pair_w_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    write_take |-> (shadow_w_count_q != '0
        ? pair_data == shadow_data_q && pair_strb == shadow_strb_q
        : pair_data == s_axi_wdata && pair_strb == s_axi_wstrb));

  // FATAL PHY ERROR
  a_fatal_bypass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (write_take && phy_fatal_i) |-> !aw_install && pair_resp == AXI_RESP_SLVERR);

  // INSTALL STAGE, DRAIN AND B FIFO
  a_install_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    aw_install |-> !inst_valid_q[1] || inst_pop);

  a_install_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) inst_valid_q[1] |-> inst_valid_q[0]);

  a_no_aw_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) drain_q |-> !s_axi_awready && !write_take);

  // The drained beats need no B slot, so WREADY stays high through them.
  a_drain_wready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    enable_i |=> !drain_q || s_axi_wready);

  a_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) write_take |-> b_pending_q < ($clog2(
      BFIFO_DEPTH + 1
  ))'(BFIFO_DEPTH));

  a_b_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) b_stored_q <= b_pending_q);

  a_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) aw_install |-> free_base != '0);

  // B ORDER
  // IDs of accepted writes in AW order, each owed exactly one B.
  localparam int unsigned OWED_DEPTH = 2 * BFIFO_DEPTH;
  localparam int unsigned OWED_W = $clog2(OWED_DEPTH);

  logic [OWED_DEPTH-1:0][AXI_ID_W-1:0] owed_id_q;
  logic [    OWED_W-1:0]               owed_head_q;
  logic [    OWED_W-1:0]               owed_tail_q;
  logic [      OWED_W:0]               owed_count_q;
  logic                                b_handshake;

  assign b_handshake = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_head_q  <= '0;
      owed_tail_q  <= '0;
      owed_count_q <= '0;
    end else begin
      if (aw_handshake) begin
        owed_id_q[owed_tail_q] <= s_axi_awid;
        owed_tail_q <= owed_tail_q + OWED_W'(1);
      end
      if (b_handshake) begin
        owed_head_q <= owed_head_q + OWED_W'(1);
      end
      owed_count_q <= owed_count_q + (OWED_W + 1)'(aw_handshake) - (OWED_W + 1)'(b_handshake);
    end
  end

  a_b_has_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !b_handshake || owed_count_q != '0);

  a_b_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !b_handshake || s_axi_bid == owed_id_q[owed_head_q]);

  // B WITHIN A BOUND
  // A taken write gets its B within B_WAIT cycles in which BREADY and the write queue's ready
  // are both high. An error burst is taken after its last W beat, because W beats come at the
  // host's pace.
  localparam int unsigned B_WAIT = BFIFO_DEPTH + 4;
  localparam int unsigned B_SLOT_W = $clog2(BFIFO_DEPTH);
  localparam int unsigned B_AGE_W = $clog2(B_WAIT + 2);

  logic [BFIFO_DEPTH-1:0][B_AGE_W-1:0] b_age_q;
  logic [BFIFO_DEPTH-1:0]              b_owed_q;
  logic [   B_SLOT_W-1:0]              b_take_slot_q;
  logic [   B_SLOT_W-1:0]              b_out_slot_q;
  logic                                b_fair;
  logic                                b_age_ok;

  assign b_fair = s_axi_bready && wq_fe_install_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q      <= '0;
      b_take_slot_q <= '0;
      b_out_slot_q  <= '0;
    end else begin
      for (int slot = 0; slot < BFIFO_DEPTH; slot++) begin
        if (b_owed_q[slot] && b_fair && b_age_q[slot] != '1) begin
          b_age_q[slot] <= b_age_q[slot] + B_AGE_W'(1);
        end
      end
      if (b_handshake) begin
        b_owed_q[b_out_slot_q] <= 1'b0;
        b_out_slot_q <= b_out_slot_q + B_SLOT_W'(1);
      end
      if (write_take) begin
        b_owed_q[b_take_slot_q] <= 1'b1;
        b_age_q[b_take_slot_q] <= '0;
        b_take_slot_q <= b_take_slot_q + B_SLOT_W'(1);
      end
    end
  end

  always_comb begin
    b_age_ok = 1'b1;
    for (int slot = 0; slot < BFIFO_DEPTH; slot++) begin
      b_age_ok &= !b_owed_q[slot] || b_age_q[slot] <= B_AGE_W'(B_WAIT);
    end
  end

  a_b_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) b_age_ok);

  // COVER POINTS
  c_aw_before_w :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    aw_hold_valid_q && !w_hold_valid_q);

  c_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    w_hold_valid_q && !aw_hold_valid_q);

  c_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    write_take && (pair_resp != 2'b00));

  c_write_after_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) write_take && phy_fatal_i);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
