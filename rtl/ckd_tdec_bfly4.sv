module ckd_tdec_bfly4
  import ckd_tdec_pkg::*;
(
    input  logic    clk_i,
    input  logic    en_i,
    input  sample_t x_i [4],
    output sample_t y_o [4]
);

  typedef logic signed [SampleWidth+1:0] sum_t;

  sum_t ar, ai, br, bi, cr, ci, er, ei;

  assign ar = sum_t'(x_i[0].i) + sum_t'(x_i[2].i);
  assign ai = sum_t'(x_i[0].q) + sum_t'(x_i[2].q);
  assign br = sum_t'(x_i[0].i) - sum_t'(x_i[2].i);
  assign bi = sum_t'(x_i[0].q) - sum_t'(x_i[2].q);
  assign cr = sum_t'(x_i[1].i) + sum_t'(x_i[3].i);
  assign ci = sum_t'(x_i[1].q) + sum_t'(x_i[3].q);
  assign er = sum_t'(x_i[1].i) - sum_t'(x_i[3].i);
  assign ei = sum_t'(x_i[1].q) - sum_t'(x_i[3].q);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y_o[0].i <= round_sat(40'(ar + cr), 1);
      y_o[0].q <= round_sat(40'(ai + ci), 1);
      y_o[1].i <= round_sat(40'(br - ei), 1);
      y_o[1].q <= round_sat(40'(bi + er), 1);
      y_o[2].i <= round_sat(40'(ar - cr), 1);
      y_o[2].q <= round_sat(40'(ai - ci), 1);
      y_o[3].i <= round_sat(40'(br + ei), 1);
      y_o[3].q <= round_sat(40'(bi - er), 1);
    end
  end

endmodule
