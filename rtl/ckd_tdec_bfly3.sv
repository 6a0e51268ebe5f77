module ckd_tdec_bfly3
  import ckd_tdec_pkg::*;
(
    input  logic    clk_i,
    input  logic    en_i,
    input  sample_t x_i [3],
    output sample_t y_o [3]
);

  localparam int unsigned SumWidth = SampleWidth + 1;
  localparam int unsigned ProductWidth = 36;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  // pre-adds
  logic signed [SampleWidth-1:0] x0r_q, x0i_q;
  sum_t sr_q, si_q, er_q, ei_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      x0r_q <= x_i[0].i;
      x0i_q <= x_i[0].q;
      sr_q  <= sum_t'(x_i[1].i) + sum_t'(x_i[2].i);
      si_q  <= sum_t'(x_i[1].q) + sum_t'(x_i[2].q);
      er_q  <= sum_t'(x_i[1].i) - sum_t'(x_i[2].i);
      ei_q  <= sum_t'(x_i[1].q) - sum_t'(x_i[2].q);
    end
  end

  // products
  logic signed [SumWidth:0] y0r_q, y0i_q;
  product_t tr_q, ti_q, zr_q, zi_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y0r_q <= (SumWidth + 1)'(x0r_q) + (SumWidth + 1)'(sr_q);
      y0i_q <= (SumWidth + 1)'(x0i_q) + (SumWidth + 1)'(si_q);
      tr_q  <= (product_t'(x0r_q) <<< 16) - (product_t'(sr_q) <<< 15);
      ti_q  <= (product_t'(x0i_q) <<< 16) - (product_t'(si_q) <<< 15);
      zr_q  <= product_t'(er_q * Sqrt3Half);
      zi_q  <= product_t'(ei_q * Sqrt3Half);
    end
  end

  // post-adds
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y_o[0].i <= round_sat(40'(y0r_q), 1);
      y_o[0].q <= round_sat(40'(y0i_q), 1);
      y_o[1].i <= round_sat(40'(tr_q) - 40'(zi_q), 17);
      y_o[1].q <= round_sat(40'(ti_q) + 40'(zr_q), 17);
      y_o[2].i <= round_sat(40'(tr_q) + 40'(zi_q), 17);
      y_o[2].q <= round_sat(40'(ti_q) - 40'(zr_q), 17);
    end
  end

endmodule
