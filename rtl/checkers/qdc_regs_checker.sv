// Assertions for the register file, its core-side handshake and the APB port.
module qdc_regs_checker
  import qdc_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pclk_i,
    input logic                    prst_sync_n,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [  APB_ADDR_W-1:0] paddr_i,
    input logic [  APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input logic                    pready_o,
    input logic                    pslverr_o,
    input logic                    start,
    input logic                    apb_regs_write,
    input logic [  APB_ADDR_W-1:0] apb_regs_addr,
    input logic [  APB_DATA_W-1:0] apb_regs_wdata,
    input logic                    req_sync,
    input logic                    alive_sync,
    input logic                    access,
    input logic                    regs_apb_ack_q,
    input logic                    regs_apb_link_q,
    input logic                    regs_apb_need_low_q,
    input logic                    regs_apb_err_q,
    input logic [  APB_DATA_W-1:0] regs_apb_rdata_q,
    input logic                    cfg_hit,
    input logic                    obs_hit
);

  // START OF CHECKS
  // Every variable, the ports of this checker included, starts from a random
  // value, so a clock edge can be seen before the testbench drives the reset.
  // Checks start after the first clock edge in reset.
  logic core_checks_on;

  initial core_checks_on = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_checks_on <= 1'b1;
    end
  end

  logic apb_checks_on;

  initial apb_checks_on = 1'b0;

  always @(posedge pclk_i or negedge prst_sync_n) begin
    if (!prst_sync_n) begin
      apb_checks_on <= 1'b1;
    end
  end

  // APB PORT
  a_apb_access_follows_setup :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on)
    (psel_i && !penable_i) |=> psel_i && penable_i);

  a_apb_held_until_ready :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on)
    (psel_i && penable_i && !pready_o) |=>
        psel_i && penable_i && $stable(
      pwrite_i
  ) && $stable(
      paddr_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  a_apb_ready_in_access :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on) pready_o |-> psel_i && penable_i);

  // CORE HANDSHAKE
  a_access_needs_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    access |-> regs_apb_link_q && alive_sync && req_sync && !regs_apb_ack_q);

  a_ack_from_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) $rose(
      regs_apb_ack_q
  ) |-> $past(
      access
  ));

  a_ack_held_while_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    (regs_apb_ack_q && req_sync && alive_sync) |=> regs_apb_ack_q);

  a_response_stable_under_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) (regs_apb_ack_q && $past(
      regs_apb_ack_q
  )) |-> $stable(
      regs_apb_err_q
  ) && $stable(
      regs_apb_rdata_q
  ));

  a_link_only_after_low_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) $rose(
      regs_apb_link_q
  ) |-> $past(
      alive_sync && !regs_apb_need_low_q && !req_sync
  ));


  // REQUEST TAGS
  // Every handed request gets a new tag, held like its fields until the next start. An
  // APB reset abandons a transfer, but a request already handed over may still complete
  // in the core, so accesses are matched to requests by tag rather than to transfers.
  logic [           1:0] request_tag_q;
  logic                  request_write_q;
  logic [APB_ADDR_W-1:0] request_addr_q;
  logic [APB_DATA_W-1:0] request_wdata_q;
  logic                  accessed_q;
  logic [           1:0] access_tag_q;

  // A tag two ahead of the last access steps back by one rather than on, so starts that
  // are never accessed (each abandoned by an APB reset) cannot wrap it around to the tag
  // of that access.
  logic [           1:0] next_tag;

  assign next_tag = (request_tag_q == access_tag_q + 2'd2) ? access_tag_q + 2'd1
                                                            : request_tag_q + 2'd1;

  always_ff @(posedge pclk_i) begin
    if (start) begin
      request_tag_q   <= next_tag;
      request_write_q <= pwrite_i;
      request_addr_q  <= paddr_i;
      request_wdata_q <= pwdata_i;
    end
  end

  // Cleared only until the first core reset ends, because a later core reset may fall
  // between an access and its response.
  logic core_started;

  initial core_started = 1'b0;

  always @(posedge clk_i) begin
    if (core_checks_on && rst_ni) begin
      core_started <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!core_started) begin
      accessed_q <= 1'b0;
    end else if (access) begin
      accessed_q   <= 1'b1;
      access_tag_q <= request_tag_q;
    end
  end

  a_access_not_replayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    !access || !accessed_q || access_tag_q != request_tag_q);

  a_access_fields_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on)
    !access || (apb_regs_write == request_write_q && apb_regs_addr == request_addr_q
                && apb_regs_wdata == request_wdata_q));

  a_okay_after_access :
  assert property (@(posedge pclk_i) disable iff (!prst_sync_n || !apb_checks_on)
    !(pready_o && !pslverr_o) || (accessed_q && access_tag_q == request_tag_q));

  // DECODE
  a_banks_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !core_checks_on) !(cfg_hit && obs_hit));

endmodule
