// Sum of GF(2^8) symbols, each multiplied by a constant weight.
module qdc_gf_dot
  import qdc_gf256::*;
#(
    parameter int unsigned             COUNT   = RS_N,
    parameter gf_t         [COUNT-1:0] WEIGHTS = '0
) (
    input  gf_t [COUNT-1:0] symbols_i,
    output gf_t             sum_o
);

  gf_t [COUNT-1:0] product;

  for (genvar index = 0; index < COUNT; index++) begin : g_product
    assign product[index] = gf_mul(symbols_i[index], WEIGHTS[index]);
  end

  always_comb begin
    sum_o = '0;
    for (int unsigned index = 0; index < COUNT; index++) begin
      sum_o ^= product[index];
    end
  end

endmodule
