module ckd_tdec_bfly5
  import ckd_tdec_pkg::*;
(
    input  logic    clk_i,
    input  logic    en_i,
    input  sample_t x_i [5],
    output sample_t y_o [5]
);

  // The products are rearranged exactly: C1 + C2 is -2^15, so
  // C1·a1 + C2·a2 and C2·a1 + C1·a2 come from one product of a1 - a2, and
  // the sine terms take three products as in a complex multiply.
  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned QuadWidth = SampleWidth + 2;

  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [QuadWidth-1:0] quad_t;

  typedef struct packed {
    logic signed [SampleWidth-1:0] x0;
    quad_t a_sum;
    quad_t a_diff;
    pair_t b1;
    pair_t b2;
    quad_t b_sum;
  } pre_t;

  typedef struct packed {
    logic signed [SampleWidth+2:0] y0;
    logic signed [SampleWidth-1:0] x0;
    quad_t a_sum;
    logic signed [37:0] m2;
    logic signed [35:0] k1;
    logic signed [35:0] k2;
    logic signed [33:0] k3;
  } product_t;

  typedef struct packed {
    logic signed [SampleWidth+2:0] y0;
    logic signed [36:0] u1;
    logic signed [36:0] u2;
    logic signed [35:0] i1;
    logic signed [35:0] i2;
  } sum_t;

  function automatic pre_t pre_add(
      logic signed [SampleWidth-1:0] x0, logic signed [SampleWidth-1:0] x1,
      logic signed [SampleWidth-1:0] x2, logic signed [SampleWidth-1:0] x3,
      logic signed [SampleWidth-1:0] x4);
    pre_t value;
    value.x0 = x0;
    value.a_sum = quad_t'(x1) + quad_t'(x2) + quad_t'(x3) + quad_t'(x4);
    value.a_diff = quad_t'(x1) + quad_t'(x4) - quad_t'(x2) - quad_t'(x3);
    value.b1 = pair_t'(x1) - pair_t'(x4);
    value.b2 = pair_t'(x2) - pair_t'(x3);
    value.b_sum = quad_t'(x1) - quad_t'(x4) + quad_t'(x2) - quad_t'(x3);
    return value;
  endfunction

  function automatic product_t multiply(pre_t value);
    product_t product;
    product.y0 = 21'(value.x0) + 21'(value.a_sum);
    product.x0 = value.x0;
    product.a_sum = value.a_sum;
    product.m2 = 38'(value.a_diff * CosDiff);
    product.k1 = 36'(value.b_sum * Sin1);
    product.k2 = 36'(value.b1 * SinSum);
    product.k3 = 34'(value.b2 * SinDiff);
    return product;
  endfunction

  // u1 = 2^16 x0 + C1 a1 + C2 a2, u2 = 2^16 x0 + C2 a1 + C1 a2, i1 = S1 b1 + S2 b2,
  // i2 = S2 b1 - S1 b2; the halved sums are even
  function automatic sum_t add(product_t product);
    sum_t sum;
    logic signed [38:0] m1;
    logic signed [38:0] both;
    logic signed [38:0] apart;
    m1 = -(39'(product.a_sum) <<< 15);
    both = m1 + 39'(product.m2);
    apart = m1 - 39'(product.m2);
    sum.y0 = product.y0;
    sum.u1 = (37'(product.x0) <<< 16) + 37'(both >>> 1);
    sum.u2 = (37'(product.x0) <<< 16) + 37'(apart >>> 1);
    sum.i1 = product.k1 - 36'(product.k3);
    sum.i2 = product.k2 - product.k1;
    return sum;
  endfunction

  pre_t pre_r_q, pre_i_q;
  product_t product_r_q, product_i_q;
  sum_t sum_r_q, sum_i_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      pre_r_q <= pre_add(x_i[0].i, x_i[1].i, x_i[2].i, x_i[3].i, x_i[4].i);
      pre_i_q <= pre_add(x_i[0].q, x_i[1].q, x_i[2].q, x_i[3].q, x_i[4].q);
      product_r_q <= multiply(pre_r_q);
      product_i_q <= multiply(pre_i_q);
      sum_r_q <= add(product_r_q);
      sum_i_q <= add(product_i_q);
    end
  end

  // outputs
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y_o[0].i <= round_sat(40'(sum_r_q.y0), 1);
      y_o[0].q <= round_sat(40'(sum_i_q.y0), 1);
      y_o[1].i <= round_sat(40'(sum_r_q.u1) - 40'(sum_i_q.i1), 17);
      y_o[1].q <= round_sat(40'(sum_i_q.u1) + 40'(sum_r_q.i1), 17);
      y_o[2].i <= round_sat(40'(sum_r_q.u2) - 40'(sum_i_q.i2), 17);
      y_o[2].q <= round_sat(40'(sum_i_q.u2) + 40'(sum_r_q.i2), 17);
      y_o[3].i <= round_sat(40'(sum_r_q.u2) + 40'(sum_i_q.i2), 17);
      y_o[3].q <= round_sat(40'(sum_i_q.u2) - 40'(sum_r_q.i2), 17);
      y_o[4].i <= round_sat(40'(sum_r_q.u1) + 40'(sum_i_q.i1), 17);
      y_o[4].q <= round_sat(40'(sum_i_q.u1) - 40'(sum_r_q.i1), 17);
    end
  end

endmodule
