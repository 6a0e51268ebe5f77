module ckd_tdec_plan
  import ckd_tdec_pkg::*;
  import ckd_tdec_twiddle_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [            8:0] prbs_i,
    output logic                          ready_o,
    output logic        [ PointWidth-1:0] points_o,
    output logic        [           16:0] gain_o,
    output logic        [  SlotCount-1:0] active_o,
    output logic        [LengthWidth-1:0] length_o   [SlotCount],
    output logic        [ PhaseWidth-1:0] step_o     [SlotCount],
    output logic signed [   PointWidth:0] increment_o[SlotCount]
);

  localparam int unsigned SettleCycles = 2 * SlotCount + 2;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  // size table, registered
  logic [8:0] prbs_q;
  size_t size_q;
  logic [SettleWidth-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prbs_q   <= '0;
      size_q   <= '0;
      settle_q <= '0;
    end else begin
      prbs_q <= prbs_i;
      size_q <= size_of(prbs_i);
      if (prbs_q != prbs_i) begin
        settle_q <= '0;
      end else if (settle_q != SettleWidth'(SettleCycles)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign ready_o = size_q.valid && (prbs_q == prbs_i) && (settle_q == SettleWidth'(SettleCycles));

  // stages in use
  logic [SlotCount-1:0] active_q;

  always_ff @(posedge clk_i) begin
    active_q[FixedFourSlot] <= 1'b1;
    for (int unsigned slot = 1; slot < 5; slot++) begin
      active_q[slot] <= size_q.twos[3:1] > 3'(slot - 1);
    end
    active_q[5] <= size_q.twos[0];
    for (int unsigned slot = 6; slot < 11; slot++) begin
      active_q[slot] <= size_q.threes > 3'(slot - 6);
    end
    for (int unsigned slot = 11; slot < FixedThreeSlot; slot++) begin
      active_q[slot] <= size_q.fives > 2'(slot - 11);
    end
    active_q[FixedThreeSlot] <= 1'b1;
  end

  // lengths from the last stage, strides and twiddle steps from the first
  logic [LengthWidth-1:0] length_q[SlotCount];
  logic [StrideWidth-1:0] stride_q[SlotCount+1];
  logic [PhaseWidth-1:0] step_q[SlotCount];
  logic [PointWidth-1:0] points_q;
  logic signed [PointWidth:0] increment_q[SlotCount];

  always_ff @(posedge clk_i) begin
    length_q[FixedThreeSlot] <= LengthWidth'(1);
    for (int unsigned slot = 0; slot < FixedThreeSlot; slot++) begin
      length_q[slot] <= active_q[slot+1] ? length_q[slot+1] * LengthWidth'(SlotRadix[slot+1]) :
          length_q[slot+1];
    end

    stride_q[0] <= StrideWidth'(1);
    step_q[0]   <= size_q.step;
    for (int unsigned slot = 1; slot <= SlotCount; slot++) begin
      stride_q[slot] <= active_q[slot-1] ? stride_q[slot-1] * StrideWidth'(SlotRadix[slot-1]) :
          stride_q[slot-1];
    end
    for (int unsigned slot = 1; slot < SlotCount; slot++) begin
      step_q[slot] <= active_q[slot-1] ? step_q[slot-1] * SlotRadix[slot-1] : step_q[slot-1];
    end

    points_q <= PointWidth'(prbs_q) * 12'd12;
    // address step when digit s counts up and every later digit wraps
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      increment_q[slot] <= $signed({1'b0, stride_q[slot]} * (PointWidth + 1)'(SlotRadix[slot] + 1) -
                                   {1'b0, points_q});
    end
  end

  assign points_o = points_q;
  assign gain_o = size_q.gain;
  assign active_o = active_q;
  assign length_o = length_q;
  assign step_o = step_q;
  assign increment_o = increment_q;

endmodule
