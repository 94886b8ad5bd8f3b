// Line address to DRAM coordinates with XOR bank hashing and range check.
module qdc_addr_map
  import qdc_pkg::*;
(
    input  qdc_map_cfg_t                    map_cfg_i,
    input  logic           [AXI_ADDR_W-1:0] addr_i,
    output qdc_dram_addr_t                  dram_addr_o,
    output logic                            out_of_range_o,
    output logic                            misaligned_o
);

  localparam int unsigned LOW_FIELDS_W = BG_W + COL_W + BA_W;  // la bits below the row
  localparam int unsigned TOP_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W - LINE_ADDR_W;
  localparam int unsigned ROW_BITS_W = $bits(map_cfg_i.row_bits);

  logic [LINE_ADDR_W-1:0] line_addr;
  logic [ ROW_BITS_W-1:0] row_bits;
  logic [      ROW_W-1:0] row_mask;
  logic [LINE_ADDR_W-1:0] range_mask;
  logic [      ROW_W-1:0] row;
  logic [     RANK_W-1:0] rank_raw;

  assign line_addr = addr_i[LINE_OFFSET_W+:LINE_ADDR_W];

  // ROW WIDTH
  // Out-of-spec row counts are clamped so the range check and the rank bit stay inside la.
  always_comb begin
    row_bits = map_cfg_i.row_bits;
    if (row_bits < ROW_BITS_W'(ROW_BITS_MIN)) begin
      row_bits = ROW_BITS_W'(ROW_BITS_MIN);
    end else if (row_bits > ROW_BITS_W'(ROW_W)) begin
      row_bits = ROW_BITS_W'(ROW_W);
    end
  end

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < ROW_W; bit_index++) begin
      row_mask[bit_index] = ROW_BITS_W'(bit_index) < row_bits;
    end
  end

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      range_mask[bit_index] = bit_index < LOW_FIELDS_W + 32'(row_bits) + 32'(map_cfg_i.two_ranks);
    end
  end

  // RAW FIELDS
  assign row = line_addr[LOW_FIELDS_W+:ROW_W] & row_mask;

  always_comb begin
    rank_raw = '0;
    if (map_cfg_i.two_ranks) begin
      rank_raw = line_addr[LOW_FIELDS_W+32'(row_bits)+:RANK_W];
    end
  end

  // HASH
  always_comb begin
    dram_addr_o.row = row;
    dram_addr_o.col = line_addr[BG_W+:COL_W];
    dram_addr_o.bg  = line_addr[0+:BG_W];
    dram_addr_o.bg[0] ^= ^(row & map_cfg_i.hash_bg0);
    dram_addr_o.bg[1] ^= ^(row & map_cfg_i.hash_bg1);
    dram_addr_o.bg[2] ^= ^(row & map_cfg_i.hash_bg2);
    dram_addr_o.ba = line_addr[BG_W+COL_W+:BA_W];
    dram_addr_o.ba[0] ^= ^(row & map_cfg_i.hash_ba0);
    dram_addr_o.ba[1] ^= ^(row & map_cfg_i.hash_ba1);
    dram_addr_o.rank = rank_raw ^ (map_cfg_i.two_ranks & ^(row & map_cfg_i.hash_rank));
  end

  // RANGE AND ALIGNMENT CHECKS
  assign misaligned_o   = |addr_i[LINE_OFFSET_W-1:0];

  assign out_of_range_o = |(line_addr & ~range_mask) || |addr_i[AXI_ADDR_W-1-:TOP_ADDR_W];

endmodule
