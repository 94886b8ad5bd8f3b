// Assertions for the AR hold register, the ready-bit promise and the host read index free list.
/* verilator lint_off UNUSEDSIGNAL */
module qdc_fe_read_checker
  import qdc_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable_i,
    input logic                             accept_i,
    input logic            [  AXI_ID_W-1:0] s_axi_arid,
    input logic            [AXI_USER_W-1:0] s_axi_aruser,
    input logic                             s_axi_arvalid,
    input logic                             s_axi_arready,
    input logic            [  NUM_PART-1:0] rd_part_ready_o,
    input logic                             ar_handshake,
    input logic                             ar_take,
    input logic                             hold_valid_q,
    input logic            [  AXI_ID_W-1:0] head_id,
    input logic            [    PART_W-1:0] head_part,
    input logic                             head_error,
    input logic            [  NUM_PART-1:0] part_ready,
    input logic            [   RQ_HOST-1:0] free_q,
    input logic            [   RQ_HOST-1:0] alloc_onehot,
    input logic                             rb_fe_release_valid_i,
    input logic            [  RQ_IDX_W-1:0] rb_fe_release_idx_i,
    input logic                             fe_rb_alloc_valid_o,
    input logic            [  RQ_IDX_W-1:0] fe_rb_alloc_idx_o,
    input logic            [           1:0] fe_rb_alloc_resp_o,
    input qdc_rd_install_t                  fe_rq_install_o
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

  // READY-BIT PROMISE
  // A set bit means the request is taken at the port and leaves the channel head in
  // the same cycle, so it can never block the requests behind it.
  a_promise_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (s_axi_arvalid && rd_part_ready_o[s_axi_aruser]) |-> ar_handshake && ar_take);

  a_port_bits_need_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rd_part_ready_o != '0 |-> s_axi_arready);

  // A read that needs the DRAM is taken only while its partition is neither capped nor
  // ACT-limited, or from its reserve.
  a_dram_read_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ar_take && !head_error) |-> part_ready[head_part]);

  a_ready_needs_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !enable_i |=> !s_axi_arready && rd_part_ready_o == '0);

  a_ready_needs_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !accept_i |-> !s_axi_arready && rd_part_ready_o == '0);

  // HOLD REGISTER
  // A shadow of the request taken at the port and not yet taken from the head. At
  // most one may wait, and the head must hand out exactly that request next.
  logic [AXI_ID_W-1:0] shadow_id_q;
  logic [  PART_W-1:0] shadow_part_q;
  logic [         1:0] shadow_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + 2'(ar_handshake) - 2'(ar_take);
      if (ar_handshake && !ar_take) begin
        shadow_id_q   <= s_axi_arid;
        shadow_part_q <= PART_W'(s_axi_aruser);
      end
    end
  end

  a_hold_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ar_handshake |-> !hold_valid_q);

  a_hold_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    shadow_count_q == 2'(hold_valid_q));

  a_take_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ar_take |-> hold_valid_q || ar_handshake);

  a_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (hold_valid_q && !ar_take) |=> hold_valid_q && $stable(
      {head_id, head_part}
  ));

  a_take_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ar_take && shadow_count_q != '0) |-> head_id == shadow_id_q && head_part == shadow_part_q);

  a_take_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (ar_take && shadow_count_q == '0) |-> head_id == s_axi_arid && head_part == PART_W'(s_axi_aruser));

  // FREE LIST
  a_alloc_from_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) ar_take |-> $onehot(
      alloc_onehot
  ) && (alloc_onehot & ~free_q) == '0);

  a_candidate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $onehot0(
      alloc_onehot
  ) && (alloc_onehot & ~free_q) == '0);

  // Only an index released last cycle may be free below the candidate.
  a_candidate_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ((alloc_onehot - RQ_HOST'(1)) & free_q & $past(
      free_q
  )) == '0);

  a_release_of_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    rb_fe_release_valid_i |-> rb_fe_release_idx_i < RQ_IDX_W'(RQ_HOST)
        && !free_q[rb_fe_release_idx_i]);

  // COVER POINTS
  c_read_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) hold_valid_q && !ar_take);

  c_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) ar_take && head_error);

  // INDEX OWNERSHIP
  // Indexes handed to the return buffer and not yet released, kept from the ports alone.
  logic [RQ_HOST-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned index = 0; index < RQ_HOST; index++) begin
        if (rb_fe_release_valid_i && rb_fe_release_idx_i == RQ_IDX_W'(index)) begin
          held_q[index] <= 1'b0;
        end
        if (fe_rb_alloc_valid_o && fe_rb_alloc_idx_o == RQ_IDX_W'(index)) begin
          held_q[index] <= 1'b1;
        end
      end
    end
  end

  a_index_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !fe_rb_alloc_valid_o
        || (fe_rb_alloc_idx_o < RQ_IDX_W'(RQ_HOST) && !held_q[fe_rb_alloc_idx_o]));

  a_install_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fe_rq_install_o.valid == (fe_rb_alloc_valid_o && fe_rb_alloc_resp_o == AXI_RESP_OKAY)
        && (!fe_rq_install_o.valid || fe_rq_install_o.idx == fe_rb_alloc_idx_o));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
