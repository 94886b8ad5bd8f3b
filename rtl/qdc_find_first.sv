// Lowest set bit of a vector, as a balanced tree of index multiplexers.
module qdc_find_first #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned IDX_W = $clog2(WIDTH)
) (
    input  logic [WIDTH-1:0] bits_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] idx_o,
    output logic [WIDTH-1:0] onehot_o
);

  localparam int unsigned LEVELS = IDX_W;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] node_valid[LEVELS+1];
  logic [ IDX_W-1:0] node_idx  [LEVELS+1] [LEAVES];

  // TREE
  // Node j of level l+1 covers nodes 2j and 2j+1 of level l, the lower one first, and adds
  // index bit l.
  always_comb begin
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      node_valid[0][leaf] = (leaf < WIDTH) ? bits_i[leaf] : 1'b0;
      node_idx[0][leaf]   = '0;
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned node = 0; node < LEAVES; node++) begin
        if (node < (LEAVES >> (level + 1))) begin
          node_valid[level+1][node] = node_valid[level][2*node] || node_valid[level][2*node+1];
          node_idx[level+1][node] = node_valid[level][2*node] ? node_idx[level][2*node]
              : (node_idx[level][2*node+1] | IDX_W'(1 << level));
        end else begin
          node_valid[level+1][node] = 1'b0;
          node_idx[level+1][node]   = '0;
        end
      end
    end
  end

  assign valid_o = node_valid[LEVELS][0];
  assign idx_o   = node_idx[LEVELS][0];

  // ONE-HOT
  // Built from a log-depth prefix OR rather than by decoding the index, so it is ready as early.
  always_comb begin
    logic [WIDTH-1:0] prefix;
    prefix = bits_i;
    for (int unsigned shift = 1; shift < WIDTH; shift = shift << 1) begin
      prefix |= prefix << shift;
    end
    onehot_o = bits_i & ~(prefix << 1);
  end

endmodule
