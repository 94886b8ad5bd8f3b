// Two-port RAM with one write port under a bit mask and one registered read port.
module qdc_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 512
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic [        WIDTH-1:0] wr_mask_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o
);

  // Read data appears the cycle after rd_en_i and holds until the next read.
  // A read of the address written in the same cycle returns the old data.

`ifdef QDC_ASAP7
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned MACRO_BITS = MACRO_DEPTH * MACRO_WIDTH;
  localparam bit USE_MACRO = DEPTH * WIDTH > MACRO_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end

`ifdef QDC_ASAP7
  if (USE_MACRO) begin : g_macro

    // MACRO ARRAY
    // Rows of macros split the depth and columns split the width. Padding bits
    // of the last column are masked off on writes and dropped on reads.
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] wr_mask_pad;
    logic [MACRO_ADDR_W-1:0] wr_addr_low;
    logic [MACRO_ADDR_W-1:0] rd_addr_low;
    logic [ROW_SEL_W-1:0] wr_row;
    logic [ROW_SEL_W-1:0] rd_row;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_data;
    // The padding columns of the last macro are read but never used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_WIDTH-1:0] rd_data_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_data_pad = PAD_WIDTH'(wr_data_i);
    assign wr_mask_pad = PAD_WIDTH'(wr_mask_i);

    if (ROWS > 1) begin : g_rows
      logic [ROW_SEL_W-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign wr_addr_low = wr_addr_i[MACRO_ADDR_W-1:0];
      assign rd_addr_low = rd_addr_i[MACRO_ADDR_W-1:0];
      assign wr_row      = ROW_SEL_W'(wr_addr_i >> MACRO_ADDR_W);
      assign rd_row      = ROW_SEL_W'(rd_addr_i >> MACRO_ADDR_W);
      assign rd_data_pad = row_data[rd_row_q];
    end else begin : g_one_row
      assign wr_addr_low = MACRO_ADDR_W'(wr_addr_i);
      assign rd_addr_low = MACRO_ADDR_W'(rd_addr_i);
      assign wr_row      = '0;
      assign rd_row      = '0;
      assign rd_data_pad = row_data[0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (wr_en_i && (wr_row == ROW_SEL_W'(row))),
            .waddr_in (wr_addr_low),
            .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk_i),
            .ren_in   (rd_en_i && (rd_row == ROW_SEL_W'(row))),
            .raddr_in (rd_addr_low),
            .rdata_out(row_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rd_data_o = rd_data_pad[WIDTH-1:0];

  end
`endif

endmodule
