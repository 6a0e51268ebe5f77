module ckd_wgt_shift #(
    parameter int unsigned InWidth = 64,
    parameter int unsigned OutWidth = 32,
    parameter int unsigned ShiftWidth = 7,
    parameter int unsigned MaxLeft = 0
) (
    input  logic signed [   InWidth-1:0] value_i,
    input  logic signed [ShiftWidth-1:0] shift_i,
    output logic signed [  OutWidth-1:0] value_o
);

  localparam int unsigned WideWidth =
      (InWidth + MaxLeft + 1 > OutWidth + 1) ? InWidth + MaxLeft + 1 : OutWidth + 1;
  localparam int unsigned UpperWidth = WideWidth - OutWidth;

  logic signed [WideWidth-1:0] wide;
  logic signed [WideWidth:0] doubled;
  logic signed [WideWidth:0] half;
  logic signed [WideWidth-1:0] shifted;
  logic [UpperWidth-1:0] upper;

  // rnd(x, s) is taken as ((2x >>> s) + 1) >>> 1, so the rounding add is an
  // increment after the shift and the saturation is a test of the upper bits
  always_comb begin
    wide = WideWidth'(value_i);
    doubled = {wide, 1'b0};
    if (shift_i > 0) begin
      half = doubled >>> shift_i;
      shifted = WideWidth'((half + (WideWidth + 1)'(1)) >>> 1);
    end else begin
      half = '0;
      shifted = wide <<< (-shift_i);
    end
    upper = shifted[WideWidth-2:OutWidth-1];
    if (!shifted[WideWidth-1] && (upper != '0)) begin
      value_o = {1'b0, {(OutWidth - 1) {1'b1}}};
    end else if (shifted[WideWidth-1] && (upper != '1)) begin
      value_o = {1'b1, {(OutWidth - 1) {1'b0}}};
    end else begin
      value_o = shifted[OutWidth-1:0];
    end
  end

endmodule
