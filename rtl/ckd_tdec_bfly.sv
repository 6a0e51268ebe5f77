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

  // Radix 2 and 4 are combinational. Radix 3 and 5 register their products
  // and share the output sums: radix 3 sets base = t, k1 = z and the rest to
  // zero, so its y1 and y2 are the radix-5 y1 and y4. The radix-5 products are
  // rearranged exactly: C1 + C2 is -2^15, so both cosine sums come from one
  // product of a1 - a2, and the sine sums take three products. Every rounding
  // constant is added once, into a term that all the outputs of its shift share.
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

  // products of one part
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
    product = '0;
    if (HasFive && radix == radix_t'(5)) begin
      a_sum = quad_t'(x1) + quad_t'(x2) + quad_t'(x3) + quad_t'(x4);
      a_diff = quad_t'(x1) + quad_t'(x4) - quad_t'(x2) - quad_t'(x3);
      b1 = pair_t'(x1) - pair_t'(x4);
      b2 = pair_t'(x2) - pair_t'(x3);
      b_sum = quad_t'(x1) - quad_t'(x4) + quad_t'(x2) - quad_t'(x3);
      product.y0 = (QuadWidth + 1)'(x0) + (QuadWidth + 1)'(a_sum) + (QuadWidth + 1)'(1);
      product.base = ((BaseWidth'(x0) + BaseWidth'(1)) <<< 16) - (BaseWidth'(a_sum) <<< 14);
      product.cosine = CosineWidth'(times_constant(22'(a_diff), CosHalfDiff));
      product.k1 = SineWidth'(times_constant(22'(b_sum), Sin1));
      product.k2 = SineWidth'(times_constant(22'(b1), SinSum));
      product.k3 = SineWidth'(times_constant(22'(b2), SinDiff));
    end else if (HasThree) begin
      sum = pair_t'(x1) + pair_t'(x2);
      diff = pair_t'(x1) - pair_t'(x2);
      product.y0 = (QuadWidth + 1)'(x0) + (QuadWidth + 1)'(sum) + (QuadWidth + 1)'(1);
      product.base = ((BaseWidth'(x0) + BaseWidth'(1)) <<< 16) - (BaseWidth'(sum) <<< 15);
      product.k1 = SineWidth'(times_constant(22'(diff), Sqrt3Half));
    end
    return product;
  endfunction

  product_t real_q;
  product_t imag_q;

  always_ff @(posedge clk_i) begin
    if (en_i && (radix_i == radix_t'(3) || radix_i == radix_t'(5))) begin
      real_q <= multiply(radix_i, x_i[0].i, x_i[1].i, x_i[2].i, x_i[3].i, x_i[4].i);
      imag_q <= multiply(radix_i, x_i[0].q, x_i[1].q, x_i[2].q, x_i[3].q, x_i[4].q);
    end
  end

  // radix 3 and 5 sums: u1 = 2^16 x0 + C1 a1 + C2 a2, u2 = 2^16 x0 + C2 a1 + C1 a2,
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

  // radix 4, and radix 2 as a radix 4 with x2 = x3 = 0
  typedef logic signed [SampleWidth+1:0] sum_t;

  sample_t even_x[4];
  sample_t even_y[4];
  sum_t ar, ai, br, bi, cr, ci, er, ei;

  always_comb begin
    even_x[0] = x_i[0];
    even_x[1] = x_i[1];
    even_x[2] = (radix_i == radix_t'(2)) ? '0 : x_i[2];
    even_x[3] = (radix_i == radix_t'(2)) ? '0 : x_i[3];
  end

  assign ar = sum_t'(even_x[0].i) + sum_t'(even_x[2].i) + sum_t'(1);
  assign ai = sum_t'(even_x[0].q) + sum_t'(even_x[2].q) + sum_t'(1);
  assign br = sum_t'(even_x[0].i) - sum_t'(even_x[2].i) + sum_t'(1);
  assign bi = sum_t'(even_x[0].q) - sum_t'(even_x[2].q) + sum_t'(1);
  assign cr = sum_t'(even_x[1].i) + sum_t'(even_x[3].i);
  assign ci = sum_t'(even_x[1].q) + sum_t'(even_x[3].q);
  assign er = sum_t'(even_x[1].i) - sum_t'(even_x[3].i);
  assign ei = sum_t'(even_x[1].q) - sum_t'(even_x[3].q);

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
    case (radix_i)
      radix_t'(2): begin
        if (HasTwo) begin
          y_o[0] = even_y[0];
          y_o[1] = even_y[2];
        end
      end
      radix_t'(3): begin
        if (HasThree) begin
          y_o[0] = odd_y[0];
          y_o[1] = odd_y[1];
          y_o[2] = odd_y[4];
        end
      end
      radix_t'(4): begin
        if (HasFour) begin
          for (int unsigned index = 0; index < 4; index++) begin
            y_o[index] = even_y[index];
          end
        end
      end
      default: begin
        if (HasFive) begin
          y_o = odd_y;
        end
      end
    endcase
  end

endmodule
