// Patrol scrub: walks every line, reads it at the lowest priority and writes back corrected lines.
module qdc_scrub
  import qdc_pkg::*;
  import qdc_obs_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  qdc_map_cfg_t      map_cfg_i,
    input  qdc_scrub_cfg_t    regs_scrub_cfg_i,
    input  logic              regs_scrub_ctrl_enable_i,
    input  logic              ref_scrub_init_done_i,
    input  logic              phy_fatal_i,
    // Only scrub results are taken, and the corrected data is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  qdc_dec_out_t      dec_out_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              scrub_rq_valid_o,
    output qdc_dram_addr_t    scrub_rq_addr_o,
    input  logic              rq_scrub_accept_i,
    output logic              scrub_wq_valid_o,
    output qdc_dram_addr_t    scrub_wq_addr_o,
    input  logic              wq_scrub_accept_i,
    output qdc_scrub_status_t scrub_regs_status_o
);

  localparam int unsigned LOW_FIELDS_W = BG_W + COL_W + BA_W;
  localparam int unsigned ROW_BITS_W = $bits(map_cfg_i.row_bits);

  typedef enum logic [2:0] {
    ST_WAIT  = 3'd0,  // interval timer running or scrub disabled
    ST_MAP   = 3'd1,  // line registered, address map next
    ST_READ  = 3'd2,  // read offered to the read queue
    ST_CHECK = 3'd3,  // read queued, waiting for its decoder result
    ST_WRITE = 3'd4   // corrected, write-back offered to the write queue
  } state_e;

  state_e                                state_q;
  logic           [     LINE_ADDR_W-1:0] pos_q;
  logic                                  pos_carry_q;  // stepped past the largest line address
  logic           [  SCRUB_PASSES_W-1:0] passes_q;
  logic           [SCRUB_INTERVAL_W-1:0] timer_q;
  logic           [     LINE_ADDR_W-1:0] line_q;
  qdc_dram_addr_t                        addr_q;
  logic           [     LINE_ADDR_W-1:0] capacity_mask_q;  // line bits at or above the capacity

  // CAPACITY
  // Row counts outside the address map's range are clamped as the map clamps them.
  logic           [      ROW_BITS_W-1:0] row_bits;
  logic           [     LINE_ADDR_W-1:0] capacity_mask;

  always_comb begin
    row_bits = map_cfg_i.row_bits;
    if (row_bits < ROW_BITS_W'(ROW_BITS_MIN)) begin
      row_bits = ROW_BITS_W'(ROW_BITS_MIN);
    end else if (row_bits > ROW_BITS_W'(ROW_W)) begin
      row_bits = ROW_BITS_W'(ROW_W);
    end
    for (int unsigned bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      capacity_mask[bit_index] =
          bit_index >= LOW_FIELDS_W + 32'(row_bits) + 32'(map_cfg_i.two_ranks);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capacity_mask_q <= '0;
    end else begin
      capacity_mask_q <= capacity_mask;
    end
  end

  // EVENTS
  logic start;
  logic wrap;
  logic [LINE_ADDR_W-1:0] line;
  logic result;
  logic corrected;
  logic done;

  assign start = (state_q == ST_WAIT) && (timer_q == '0) && regs_scrub_cfg_i.enable
      && regs_scrub_ctrl_enable_i && ref_scrub_init_done_i && !phy_fatal_i;
  assign wrap = pos_carry_q || |(pos_q & capacity_mask_q);
  assign line = wrap ? '0 : pos_q;
  assign result = (state_q == ST_CHECK) && dec_out_i.valid && (dec_out_i.tag.kind == RTAG_SCRUB);
  assign corrected = dec_out_i.ce && !dec_out_i.ue;
  assign done = (result && !corrected) || ((state_q == ST_WRITE) && wq_scrub_accept_i);

  // STATE
  // A fatal PHY error ends the walk. A read already queued is completed or dropped by the read
  // queue, and a write-back not yet installed is dropped, as host writes are.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_WAIT;
    end else if (phy_fatal_i) begin
      state_q <= ST_WAIT;
    end else begin
      unique case (state_q)
        ST_WAIT: begin
          if (start) begin
            state_q <= ST_MAP;
          end
        end
        ST_MAP: begin
          state_q <= ST_READ;
        end
        ST_READ: begin
          if (rq_scrub_accept_i) begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (result) begin
            state_q <= corrected ? ST_WRITE : ST_WAIT;
          end
        end
        ST_WRITE: begin
          if (wq_scrub_accept_i) begin
            state_q <= ST_WAIT;
          end
        end
        default: begin
          state_q <= ST_WAIT;
        end
      endcase
    end
  end

  // WALK POSITION
  // A SCRUB_POS write wins over the step of the same cycle. With the largest capacity the step
  // past the last line leaves LINE at 0, and the carry makes the next read count the pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q       <= '0;
      pos_carry_q <= 1'b0;
    end else if (regs_scrub_cfg_i.pos_write) begin
      pos_q       <= regs_scrub_cfg_i.pos;
      pos_carry_q <= 1'b0;
    end else if (start) begin
      {pos_carry_q, pos_q} <= {1'b0, line} + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= '0;
    end else if (start && wrap) begin
      passes_q <= passes_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (start) begin
      line_q <= line;
    end
  end

  // INTERVAL TIMER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (done) begin
      timer_q <= regs_scrub_cfg_i.interval;
    end else if (timer_q != '0) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  // ADDRESS MAP
  qdc_dram_addr_t map_addr;

  /* verilator lint_off UNUSEDSIGNAL */
  logic map_out_of_range;
  logic map_misaligned;
  /* verilator lint_on UNUSEDSIGNAL */

  qdc_addr_map u_addr_map (
      .map_cfg_i(map_cfg_i),
      .addr_i({{(AXI_ADDR_W - LINE_ADDR_W - LINE_OFFSET_W) {1'b0}}, line_q, {LINE_OFFSET_W{1'b0}}}),
      .dram_addr_o(map_addr),
      .out_of_range_o(map_out_of_range),
      .misaligned_o(map_misaligned)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
    end else if (state_q == ST_MAP) begin
      addr_q <= map_addr;
    end
  end

  // OUTPUTS
  assign scrub_rq_valid_o = (state_q == ST_READ) && !phy_fatal_i;
  assign scrub_rq_addr_o = addr_q;
  assign scrub_wq_valid_o = (state_q == ST_WRITE) && !phy_fatal_i;
  assign scrub_wq_addr_o = addr_q;
  assign scrub_regs_status_o = '{pos: pos_q, passes: passes_q};

endmodule
