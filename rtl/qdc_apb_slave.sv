// APB4 slave on pclk that hands each access to the core domain over a four-phase handshake.
module qdc_apb_slave
  import qdc_pkg::*;
(
    input logic pclk_i,
    input logic prst_ni, // synchronized to pclk_i

    // APB4
    input  logic                    psel_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // To the core domain
    output logic                  apb_regs_req_o,
    output logic                  apb_regs_alive_o,
    output logic                  apb_regs_phase_o,
    output logic                  apb_regs_write_o,
    output logic [APB_ADDR_W-1:0] apb_regs_addr_o,
    output logic [APB_DATA_W-1:0] apb_regs_wdata_o,

    // From the core domain, not yet synchronized
    input logic                  regs_apb_core_up_i,
    input logic                  regs_apb_ack_i,
    input logic                  regs_apb_link_i,
    input logic                  regs_apb_link_phase_i,
    input logic                  regs_apb_need_low_i,
    input logic [APB_DATA_W-1:0] regs_apb_rdata_i,
    input logic                  regs_apb_err_i
);

  localparam int unsigned RESET_WAIT_CYCLES = 16;
  localparam int unsigned RESET_WAIT_W = $clog2(RESET_WAIT_CYCLES + 1);
  localparam int unsigned SYNC_W = 6;

  // SYNCHRONIZERS
  logic core_up_sync;
  logic ack_sync;
  logic link_sync;
  logic link_phase_sync;
  logic need_low_sync;
  logic sync_valid;

  // The constant bit marks when the synchronizer holds real samples after an
  // APB reset, so its reset zeros are never taken for a core status.
  qdc_sync #(
      .WIDTH(SYNC_W)
  ) u_sync (
      .clk_i(pclk_i),
      .rst_ni(prst_ni),
      .d_i({
        regs_apb_core_up_i,
        regs_apb_ack_i,
        regs_apb_link_i,
        regs_apb_link_phase_i,
        regs_apb_need_low_i,
        1'b1
      }),
      .q_o({core_up_sync, ack_sync, link_sync, link_phase_sync, need_low_sync, sync_valid})
  );

  // LINK
  // Alive is dropped after either reset and whenever the core reports its own
  // reset, and the phase flips at every drop. The core echoes the phase of the
  // alive level it last acted on, so a status left over from an earlier low or
  // high period never matches and the link is only rebuilt on the core's answer
  // to the present one.
  logic alive_q;
  logic phase_q;
  logic linked_q;
  logic core_lost;
  logic core_down;
  logic core_linked;

  assign core_lost = sync_valid && (need_low_sync || !core_up_sync);
  assign core_down = sync_valid && !core_lost && !link_sync && link_phase_sync == phase_q;
  assign core_linked = sync_valid && !core_lost && link_sync && link_phase_sync == phase_q
      && !ack_sync;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      alive_q  <= 1'b0;
      phase_q  <= 1'b0;
      linked_q <= 1'b0;
    end else if (!alive_q) begin
      if (core_down) begin
        alive_q <= 1'b1;
      end
    end else if (core_lost) begin
      alive_q  <= 1'b0;
      phase_q  <= !phase_q;
      linked_q <= 1'b0;
    end else if (!linked_q && core_linked) begin
      linked_q <= 1'b1;
    end
  end

  // TRANSFER
  logic                    req_q;
  logic                    pready_q;
  logic                    pslverr_q;
  logic [  APB_DATA_W-1:0] prdata_q;
  logic [RESET_WAIT_W-1:0] reset_wait_q;
  logic                    start;
  logic                    pending;
  logic                    strobe_error;
  logic                    reset_error;
  logic                    abort;
  logic                    finish;

  assign pending = psel_i && !pready_q && !req_q;
  assign strobe_error = pwrite_i && (pstrb_i != '1);
  assign reset_error = !core_up_sync && (reset_wait_q == RESET_WAIT_W'(RESET_WAIT_CYCLES));
  assign start = pending && !strobe_error && linked_q && !core_lost && !ack_sync;
  assign abort = req_q && !ack_sync && core_lost;
  assign finish = req_q && ack_sync;

  // A core loss seen in the first two cycles of a request was sampled before the
  // request rose, so the core was already in reset and cannot have taken it. The
  // transfer then waits for the new link and starts again instead of failing.
  logic [1:0] req_new_q;  // request rose one or two cycles ago
  logic       retry;

  assign retry = abort && req_new_q != '0;

  // An access that finds the core in reset waits a few cycles before it
  // fails, so an access just after the core reset ends is not refused.
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      reset_wait_q <= '0;
    end else if (!pending || core_up_sync || strobe_error) begin
      reset_wait_q <= '0;
    end else if (!reset_error) begin
      reset_wait_q <= reset_wait_q + 1'b1;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      req_q <= 1'b0;
    end else if (start) begin
      req_q <= 1'b1;
    end else if (finish || abort) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      req_new_q <= '0;
    end else begin
      req_new_q <= {req_new_q[0], start};
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (pready_q) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (finish) begin
      pready_q  <= 1'b1;
      pslverr_q <= regs_apb_err_i;
      prdata_q  <= regs_apb_rdata_i;
    end else if ((abort && !retry) || (pending && (strobe_error || reset_error))) begin
      pready_q  <= 1'b1;
      pslverr_q <= 1'b1;
    end
  end

  // Request fields are held from start to the end of the handshake and are
  // not reset, so an APB reset cannot change them under a core sample.
  logic                  write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;

  always_ff @(posedge pclk_i) begin
    if (start) begin
      write_q <= pwrite_i;
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
    end
  end

  // OUTPUTS
  assign prdata_o         = prdata_q;
  assign pready_o         = pready_q;
  assign pslverr_o        = pslverr_q;
  assign apb_regs_req_o   = req_q;
  assign apb_regs_alive_o = alive_q;
  assign apb_regs_phase_o = phase_q;
  assign apb_regs_write_o = write_q;
  assign apb_regs_addr_o  = addr_q;
  assign apb_regs_wdata_o = wdata_q;

endmodule
