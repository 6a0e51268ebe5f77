module ckd_ls_rotate #(
    parameter int unsigned AWidth = 18,
    parameter int unsigned BWidth = 17,
    parameter int unsigned OutWidth = 18,
    parameter int unsigned Shift = 15
) (
    input  logic                         clk_i,
    input  logic                         en_i,
    input  logic signed [    AWidth-1:0] a_re_i,
    input  logic signed [    AWidth-1:0] a_im_i,
    input  logic signed [      AWidth:0] a_sum_i,
    input  logic signed [    BWidth-1:0] b_re_i,
    input  logic signed [      BWidth:0] b_sum_i,
    input  logic signed [      BWidth:0] b_diff_i,
    output logic        [2*OutWidth-1:0] p_o
);

  localparam int unsigned ProductWidth = AWidth + BWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam logic signed [SumWidth-1:0] OutMax = SumWidth'((64'sd1 <<< (OutWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] OutMin = -SumWidth'(64'sd1 <<< (OutWidth - 1));
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(64'sd1 <<< (Shift - 1));

  function automatic logic [OutWidth-1:0] saturate(logic signed [SumWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax[OutWidth-1:0];
    end else if (value < OutMin) begin
      return OutMin[OutWidth-1:0];
    end
    return value[OutWidth-1:0];
  endfunction

  // three products instead of four, from registered operands and sums:
  // re = b_re (a_re + a_im) - a_im (b_re + b_im), im = b_re (a_re + a_im) + a_re (b_im - b_re)
  logic signed [ProductWidth-1:0] common_q;
  logic signed [ProductWidth-1:0] re_part_q;
  logic signed [ProductWidth-1:0] im_part_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      common_q  <= ProductWidth'(b_re_i) * ProductWidth'(a_sum_i);
      re_part_q <= ProductWidth'(a_im_i) * ProductWidth'(b_sum_i);
      im_part_q <= ProductWidth'(a_re_i) * ProductWidth'(b_diff_i);
    end
  end

  // sum, round and saturate
  logic signed [SumWidth-1:0] sum_re;
  logic signed [SumWidth-1:0] sum_im;
  logic signed [SumWidth-1:0] scaled_re;
  logic signed [SumWidth-1:0] scaled_im;
  logic [OutWidth-1:0] out_re_q;
  logic [OutWidth-1:0] out_im_q;

  assign sum_re = SumWidth'(common_q) - SumWidth'(re_part_q);
  assign sum_im = SumWidth'(common_q) + SumWidth'(im_part_q);
  assign scaled_re = (sum_re + Half) >>> Shift;
  assign scaled_im = (sum_im + Half) >>> Shift;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      out_re_q <= saturate(scaled_re);
      out_im_q <= saturate(scaled_im);
    end
  end

  assign p_o = {out_im_q, out_re_q};

`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown(en_i))
  else $error("ckd_ls_rotate: enable is unknown");

`endif

endmodule
