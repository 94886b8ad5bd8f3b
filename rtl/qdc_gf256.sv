// GF(2^8) arithmetic and RS(10,8) constants for the line code.
package qdc_gf256;

  localparam int unsigned GF_W = 8;
  localparam logic [GF_W-1:0] GF_POLY_LOW = 8'h1D;  // x^8 + x^4 + x^3 + x^2 + 1
  localparam int unsigned GF_ORDER = 255;
  localparam int unsigned RS_N = 10;
  localparam int unsigned RS_K = 8;

  typedef logic [GF_W-1:0] gf_t;

  // MULTIPLY BY ALPHA
  function automatic gf_t gf_xtime(gf_t a);
    return {a[GF_W-2:0], 1'b0} ^ (a[GF_W-1] ? GF_POLY_LOW : '0);
  endfunction

  // PRODUCT
  // Used with one constant operand only, so synthesis reduces it to an XOR network.
  function automatic gf_t gf_mul(gf_t a, gf_t k);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int unsigned bit_index = 0; bit_index < GF_W; bit_index++) begin
      if (k[bit_index]) product ^= shifted;
      shifted = gf_xtime(shifted);
    end
    return product;
  endfunction

  // ALPHA POWERS
  // The exponent must lie in 0..254; alpha^-p is passed as alpha^(255-p).
  function automatic gf_t gf_alpha_pow(int unsigned exponent);
    gf_t power;
    power = 8'h01;
    for (int unsigned step = 0; step < exponent; step++) begin
      power = gf_xtime(power);
    end
    return power;
  endfunction

  function automatic gf_t gf_alpha_inv_pow(int unsigned exponent);
    return (exponent == 0) ? 8'h01 : gf_alpha_pow(GF_ORDER - exponent);
  endfunction

  // GENERATOR (x - alpha)(x - alpha^2) = x^2 + G1 x + G0
  localparam gf_t RS_G1 = 8'h06;
  localparam gf_t RS_G0 = 8'h08;

  // Remainder of x^power modulo the generator, returned as {coefficient of x, coefficient of 1}.
  function automatic logic [2*GF_W-1:0] rs_pow_remainder(int unsigned power);
    gf_t rem_x;
    gf_t rem_one;
    gf_t next_x;
    rem_x   = '0;
    rem_one = 8'h01;
    for (int unsigned step = 0; step < power; step++) begin
      next_x  = gf_mul(rem_x, RS_G1) ^ rem_one;
      rem_one = gf_mul(rem_x, RS_G0);
      rem_x   = next_x;
    end
    return {rem_x, rem_one};
  endfunction

  // Coefficient index of a device symbol: data device d is x^(9-d), device 8 is x^1, device 9 is x^0.
  function automatic int unsigned rs_position(int unsigned device);
    return RS_N - 1 - device;
  endfunction

  // Check symbol weights of data device d: c1 = sum(w1[d] * m[d]), c0 = sum(w0[d] * m[d]).
  function automatic gf_t rs_check_weight(int unsigned device, bit coefficient_x);
    logic [2*GF_W-1:0] remainder;
    remainder = rs_pow_remainder(rs_position(device));
    return coefficient_x ? remainder[GF_W+:GF_W] : remainder[0+:GF_W];
  endfunction

  function automatic gf_t [RS_K-1:0] rs_check_weights(bit coefficient_x);
    gf_t [RS_K-1:0] weights;
    for (int unsigned device = 0; device < RS_K; device++) begin
      weights[device] = rs_check_weight(device, coefficient_x);
    end
    return weights;
  endfunction

  // SYNDROME WEIGHTS
  // Syndrome j weighs device d by alpha^(j * position of d).
  function automatic gf_t [RS_N-1:0] rs_syndrome_weights(int unsigned order);
    gf_t [RS_N-1:0] weights;
    for (int unsigned device = 0; device < RS_N; device++) begin
      weights[device] = gf_alpha_pow(order * rs_position(device));
    end
    return weights;
  endfunction

endpackage
