module ckd_cmul #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    parameter int unsigned OutWidth = 16,
    parameter int unsigned Shift = 15,
    // a_i is {a_re + a_im, a_im, a_re} and b_i is {b_im - b_re, b_re + b_im, b_re},
    // registered by the caller, and three products replace four
    parameter bit OperandSums = 1'b0
) (
    input logic clk_i,
    input logic en_i,
    // the conjugate of b is formed by the caller with operand sums
    /* verilator lint_off UNUSEDSIGNAL */
    input logic conj_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [(OperandSums ? 3 * AWidth + 1 : 2 * AWidth)-1:0] a_i,
    input logic [(OperandSums ? 3 * BWidth + 2 : 2 * BWidth)-1:0] b_i,
    output logic [2*OutWidth-1:0] p_o
);

  localparam int unsigned ProductWidth = AWidth + BWidth;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam logic signed [SumWidth-1:0] OutMax = SumWidth'((64'sd1 <<< (OutWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] OutMin = -SumWidth'(64'sd1 <<< (OutWidth - 1));
  localparam logic signed [SumWidth-1:0] Half =
      (Shift == 0) ? '0 : SumWidth'(64'sd1 <<< (Shift - 1));

  logic signed [AWidth-1:0] a_re;
  logic signed [AWidth-1:0] a_im;
  logic signed [BWidth-1:0] b_re;
  logic signed [SumWidth-1:0] sum_re;
  logic signed [SumWidth-1:0] sum_im;
  logic signed [SumWidth-1:0] scaled_re;
  logic signed [SumWidth-1:0] scaled_im;
  logic [OutWidth-1:0] out_re_q;
  logic [OutWidth-1:0] out_im_q;

  function automatic logic [OutWidth-1:0] saturate(logic signed [SumWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax[OutWidth-1:0];
    end else if (value < OutMin) begin
      return OutMin[OutWidth-1:0];
    end
    return value[OutWidth-1:0];
  endfunction

  assign a_re = $signed(a_i[AWidth-1:0]);
  assign a_im = $signed(a_i[2*AWidth-1:AWidth]);
  assign b_re = $signed(b_i[BWidth-1:0]);

  if (OperandSums) begin : g_three
    // re = b_re (a_re + a_im) - a_im (b_re + b_im), im = b_re (a_re + a_im) + a_re (b_im - b_re)
    localparam int unsigned WideWidth = ProductWidth + 1;

    logic signed [AWidth:0] a_sum;
    logic signed [BWidth:0] b_sum;
    logic signed [BWidth:0] b_diff;
    logic signed [WideWidth-1:0] common_q;
    logic signed [WideWidth-1:0] re_part_q;
    logic signed [WideWidth-1:0] im_part_q;

    assign a_sum  = $signed(a_i[3*AWidth:2*AWidth]);
    assign b_sum  = $signed(b_i[2*BWidth:BWidth]);
    assign b_diff = $signed(b_i[3*BWidth+1:2*BWidth+1]);

    // products
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        common_q  <= WideWidth'(b_re) * WideWidth'(a_sum);
        re_part_q <= WideWidth'(a_im) * WideWidth'(b_sum);
        im_part_q <= WideWidth'(a_re) * WideWidth'(b_diff);
      end
    end

    // sum, round and saturate
    assign sum_re = SumWidth'(common_q) - SumWidth'(re_part_q);
    assign sum_im = SumWidth'(common_q) + SumWidth'(im_part_q);
  end else begin : g_four
    logic signed [BWidth-1:0] b_im;
    logic signed [ProductWidth-1:0] re_re_q;
    logic signed [ProductWidth-1:0] im_im_q;
    logic signed [ProductWidth-1:0] im_re_q;
    logic signed [ProductWidth-1:0] re_im_q;
    logic conj_q;

    assign b_im = $signed(b_i[2*BWidth-1:BWidth]);

    // products
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        re_re_q <= ProductWidth'(a_re) * ProductWidth'(b_re);
        im_im_q <= ProductWidth'(a_im) * ProductWidth'(b_im);
        im_re_q <= ProductWidth'(a_im) * ProductWidth'(b_re);
        re_im_q <= ProductWidth'(a_re) * ProductWidth'(b_im);
        conj_q  <= conj_i;
      end
    end

    // sum, round and saturate
    always_comb begin
      if (conj_q) begin
        sum_re = SumWidth'(re_re_q) + SumWidth'(im_im_q);
        sum_im = SumWidth'(im_re_q) - SumWidth'(re_im_q);
      end else begin
        sum_re = SumWidth'(re_re_q) - SumWidth'(im_im_q);
        sum_im = SumWidth'(im_re_q) + SumWidth'(re_im_q);
      end
    end
  end

  always_comb begin
    scaled_re = (sum_re + Half) >>> Shift;
    scaled_im = (sum_im + Half) >>> Shift;
  end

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
  else $error("ckd_cmul: enable is unknown");

  output_width_fits :
  assert property (@(posedge clk_i) OutWidth <= SumWidth)
  else $error("ckd_cmul: output wider than the exact sum");
`endif

endmodule
