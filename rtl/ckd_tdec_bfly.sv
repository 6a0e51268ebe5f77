module ckd_tdec_bfly
  import ckd_tdec_pkg::*;
#(
    parameter bit HasTwo   = 1'b1,
    parameter bit HasThree = 1'b1,
    parameter bit HasFour  = 1'b1,
    parameter bit HasFive  = 1'b1
) (
    input  logic    clk_i,
    input  logic    en_i,
    input  radix_t  radix_i,
    input  sample_t x_i    [5],
    output sample_t y_o    [5]
);

  // Radix 3 and 5 register their products and share the output sums: radix 3
  // sets base = t, k1 = z and the rest to zero, so its y1 and y2 are the
  // radix-5 y1 and y4. The radix-5 products are rearranged exactly: C1 + C2 is
  // -2^15, so both cosine sums come from one product of a1 - a2, and the sine
  // sums take three products. Every rounding constant is added once, into a
  // term that all the outputs of its shift share.
  //
  // Where radix 3 or 5 is built, radix 2 and 4 take the same registered path
  // with shifts for products, so the slot has one latency and no second set of
  // output adders. Only a radix-4 slot without them is combinational.
  localparam bit Registered = HasThree || HasFive;
  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned QuadWidth = SampleWidth + 2;
  localparam int unsigned BaseWidth = 36;
  localparam int unsigned CosineWidth = 37;
  localparam int unsigned SineWidth = 36;

  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [QuadWidth-1:0] quad_t;

  typedef struct packed {
    logic signed [QuadWidth:0] y0;
    logic signed [BaseWidth-1:0] base;
    logic signed [CosineWidth-1:0] cosine;
    logic signed [SineWidth-1:0] k1;
    logic signed [SineWidth-1:0] k2;
    logic signed [SineWidth-1:0] k3;
  } product_t;

  // products of one part, with the inputs past the radix at zero
  function automatic product_t multiply(
      radix_t radix, logic signed [SampleWidth-1:0] x0, logic signed [SampleWidth-1:0] x1,
      logic signed [SampleWidth-1:0] x2, logic signed [SampleWidth-1:0] x3,
      logic signed [SampleWidth-1:0] x4);
    product_t product;
    quad_t a_sum;
    quad_t a_diff;
    pair_t b1;
    pair_t b2;
    quad_t b_sum;
    pair_t sum;
    pair_t diff;
    logic signed [SampleWidth-1:0] partner;
    product = '0;
    a_sum = quad_t'(x1) + quad_t'(x2) + quad_t'(x3) + quad_t'(x4);
    product.y0 = (QuadWidth + 1)'(x0) + (QuadWidth + 1)'(a_sum) + (QuadWidth + 1)'(1);
    // radix 3 pairs x1 with x2, radix 2 and 4 pair x1 with x3
    partner = (HasThree && radix == radix_t'(3)) ? x2 : x3;
    sum = pair_t'(x1) + pair_t'(partner);
    diff = pair_t'(x1) - pair_t'(partner);
    if (HasFive && radix == radix_t'(5)) begin
      a_diff = quad_t'(x1) + quad_t'(x4) - quad_t'(x2) - quad_t'(x3);
      b1 = pair_t'(x1) - pair_t'(x4);
      b2 = pair_t'(x2) - pair_t'(x3);
      b_sum = quad_t'(x1) - quad_t'(x4) + quad_t'(x2) - quad_t'(x3);
      product.base = ((BaseWidth'(x0) + BaseWidth'(1)) <<< 16) - (BaseWidth'(a_sum) <<< 14);
      product.cosine = CosineWidth'(times_constant(22'(a_diff), CosHalfDiff));
      product.k1 = SineWidth'(times_constant(22'(b_sum), Sin1));
      product.k2 = SineWidth'(times_constant(22'(b1), SinSum));
      product.k3 = SineWidth'(times_constant(22'(b2), SinDiff));
    end else if (HasThree && radix == radix_t'(3)) begin
      product.base = ((BaseWidth'(x0) + BaseWidth'(1)) <<< 16) - (BaseWidth'(sum) <<< 15);
      product.k1   = SineWidth'(times_constant(22'(diff), Sqrt3Half));
    end else if (HasTwo || HasFour) begin
      // u1 = 2^16 (x0 - x2), u2 = 2^16 (x0 + x2 - c) and i1 = 2^16 e, so y1 and y3 are
      // u1 +- j i1 and y2 is u2
      product.base = ((BaseWidth'(x0) + BaseWidth'(1)) <<< 16) - (BaseWidth'(sum) <<< 15);
      product.cosine = (CosineWidth'(sum) <<< 15) - (CosineWidth'(x2) <<< 16);
      product.k1 = SineWidth'(diff) <<< 16;
      product.k2 = SineWidth'(diff) <<< 16;
    end
    return product;
  endfunction

  // inputs past the radix
  sample_t x[5];

  always_comb begin
    x = x_i;
    if (radix_i == radix_t'(2)) begin
      x[2] = '0;
    end
    if (radix_i == radix_t'(2) || radix_i == radix_t'(3)) begin
      x[3] = '0;
    end
    if (radix_i != radix_t'(5)) begin
      x[4] = '0;
    end
  end

  product_t real_q;
  product_t imag_q;

  always_ff @(posedge clk_i) begin
    if (Registered && en_i) begin
      real_q <= multiply(radix_i, x[0].i, x[1].i, x[2].i, x[3].i, x[4].i);
      imag_q <= multiply(radix_i, x[0].q, x[1].q, x[2].q, x[3].q, x[4].q);
    end
  end

  // output sums, for radix 5: u1 = 2^16 x0 + C1 a1 + C2 a2, u2 = 2^16 x0 + C2 a1 + C1 a2,
  // i1 = S1 b1 + S2 b2, i2 = S2 b1 - S1 b2
  typedef logic signed [39:0] wide_t;

  wide_t u1r, u1i, u2r, u2i, i1r, i1i, i2r, i2i;
  sample_t odd_y[5];

  assign u1r = wide_t'(real_q.base) + wide_t'(real_q.cosine);
  assign u1i = wide_t'(imag_q.base) + wide_t'(imag_q.cosine);
  assign u2r = wide_t'(real_q.base) - wide_t'(real_q.cosine);
  assign u2i = wide_t'(imag_q.base) - wide_t'(imag_q.cosine);
  assign i1r = wide_t'(real_q.k1) - wide_t'(real_q.k3);
  assign i1i = wide_t'(imag_q.k1) - wide_t'(imag_q.k3);
  assign i2r = wide_t'(real_q.k2) - wide_t'(real_q.k1);
  assign i2i = wide_t'(imag_q.k2) - wide_t'(imag_q.k1);

  always_comb begin
    odd_y[0].i = shift_sat(wide_t'(real_q.y0), 1);
    odd_y[0].q = shift_sat(wide_t'(imag_q.y0), 1);
    odd_y[1].i = shift_sat(u1r - i1i, 17);
    odd_y[1].q = shift_sat(u1i + i1r, 17);
    odd_y[2].i = shift_sat(u2r - i2i, 17);
    odd_y[2].q = shift_sat(u2i + i2r, 17);
    odd_y[3].i = shift_sat(u2r + i2i, 17);
    odd_y[3].q = shift_sat(u2i - i2r, 17);
    odd_y[4].i = shift_sat(u1r + i1i, 17);
    odd_y[4].q = shift_sat(u1i - i1r, 17);
  end

  // combinational radix 4, and radix 2 as a radix 4 with x2 = x3 = 0
  typedef logic signed [SampleWidth+1:0] sum_t;

  sum_t ar, ai, br, bi, cr, ci, er, ei;
  sample_t even_y[4];

  assign ar = sum_t'(x[0].i) + sum_t'(x[2].i) + sum_t'(1);
  assign ai = sum_t'(x[0].q) + sum_t'(x[2].q) + sum_t'(1);
  assign br = sum_t'(x[0].i) - sum_t'(x[2].i) + sum_t'(1);
  assign bi = sum_t'(x[0].q) - sum_t'(x[2].q) + sum_t'(1);
  assign cr = sum_t'(x[1].i) + sum_t'(x[3].i);
  assign ci = sum_t'(x[1].q) + sum_t'(x[3].q);
  assign er = sum_t'(x[1].i) - sum_t'(x[3].i);
  assign ei = sum_t'(x[1].q) - sum_t'(x[3].q);

  always_comb begin
    even_y[0].i = shift_sat(wide_t'(ar) + wide_t'(cr), 1);
    even_y[0].q = shift_sat(wide_t'(ai) + wide_t'(ci), 1);
    even_y[1].i = shift_sat(wide_t'(br) - wide_t'(ei), 1);
    even_y[1].q = shift_sat(wide_t'(bi) + wide_t'(er), 1);
    even_y[2].i = shift_sat(wide_t'(ar) - wide_t'(cr), 1);
    even_y[2].q = shift_sat(wide_t'(ai) - wide_t'(ci), 1);
    even_y[3].i = shift_sat(wide_t'(br) + wide_t'(ei), 1);
    even_y[3].q = shift_sat(wide_t'(bi) - wide_t'(er), 1);
  end

  // outputs in order y0 to y(R-1)
  always_comb begin
    for (int unsigned index = 0; index < 5; index++) begin
      y_o[index] = '0;
    end
    if (Registered) begin
      y_o[0] = odd_y[0];
      case (radix_i)
        radix_t'(2): y_o[1] = odd_y[2];
        radix_t'(3): begin
          y_o[1] = odd_y[1];
          y_o[2] = odd_y[4];
        end
        radix_t'(4): begin
          y_o[1] = odd_y[1];
          y_o[2] = odd_y[2];
          y_o[3] = odd_y[4];
        end
        default: y_o = odd_y;
      endcase
    end else begin
      case (radix_i)
        radix_t'(2): begin
          y_o[0] = even_y[0];
          y_o[1] = even_y[2];
        end
        default: begin
          for (int unsigned index = 0; index < 4; index++) begin
            y_o[index] = even_y[index];
          end
        end
      endcase
    end
  end

endmodule
