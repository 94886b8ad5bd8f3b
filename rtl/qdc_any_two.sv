// Which bits are set in at least one and in at least two of a set of vectors, as a balanced tree.
module qdc_any_two #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned COUNT = 64
) (
    input  logic [WIDTH-1:0] rows_i[COUNT],
    output logic [WIDTH-1:0] any_o,
    output logic [WIDTH-1:0] two_o
);

  logic [WIDTH-1:0] any_set[COUNT];
  logic [WIDTH-1:0] two_set[COUNT];

  // TREE
  // Node i of each level absorbs node i+step, so node 0 ends up covering every row.
  always_comb begin
    any_set = rows_i;
    for (int i = 0; i < COUNT; i++) begin
      two_set[i] = '0;
    end
    for (int step = 1; step < COUNT; step = step * 2) begin
      for (int i = 0; i + step < COUNT; i = i + 2 * step) begin
        two_set[i] = two_set[i] | two_set[i+step] | (any_set[i] & any_set[i+step]);
        any_set[i] = any_set[i] | any_set[i+step];
      end
    end
  end

  assign any_o = any_set[0];
  assign two_o = two_set[0];

endmodule
