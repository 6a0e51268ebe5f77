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
    output logic        [ DigitCount-1:0] active_o,
    output radix_t                        radix_o    [DigitCount],
    output logic        [LengthWidth-1:0] length_o   [ SlotCount],
    output logic        [ PhaseWidth-1:0] step_o     [ SlotCount],
    output logic signed [   PointWidth:0] increment_o[DigitCount]
);

  localparam int unsigned SettleCycles = 2 * DigitCount + 4;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  localparam int unsigned BoundWidth = 4;

  typedef logic [BoundWidth-1:0] bound_t;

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
      size_q <= size_of(prbs_q);
      if (prbs_q != prbs_i) begin
        settle_q <= '0;
      end else if (settle_q != SettleWidth'(SettleCycles)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // The count compare is registered, so a new size closes the input one cycle after it
  // arrives. A transfer taken in that cycle waits in the input skid buffer until the plan settles.
  assign ready_o = size_q.valid && (settle_q == SettleWidth'(SettleCycles));

  // radix of each slot: the fixed 4, 4s, a 2 and 3s from the front, 5s up to the last slot
  bound_t fours_q;
  bound_t twos_q;
  bound_t threes_q;
  bound_t first_five_q;
  logic [DigitCount-1:0] active_q;
  radix_t radix_q[DigitCount];

  always_ff @(posedge clk_i) begin
    fours_q <= bound_t'(size_q.twos[3:1]);
    twos_q <= bound_t'(size_q.twos[3:1]) + bound_t'(size_q.twos[0]);
    threes_q <= bound_t'(size_q.twos[3:1]) + bound_t'(size_q.twos[0]) + bound_t'(size_q.threes);
    first_five_q <= bound_t'(SlotCount) - bound_t'(size_q.fives);

    active_q[0] <= 1'b1;
    radix_q[0] <= radix_t'(4);
    for (int unsigned slot = 1; slot < SlotCount; slot++) begin
      active_q[slot] <= (bound_t'(slot - 1) < threes_q) || (bound_t'(slot) >= first_five_q);
      if (bound_t'(slot - 1) < fours_q) begin
        radix_q[slot] <= radix_t'(4);
      end else if (bound_t'(slot - 1) < twos_q) begin
        radix_q[slot] <= radix_t'(2);
      end else if (bound_t'(slot - 1) < threes_q) begin
        radix_q[slot] <= radix_t'(3);
      end else begin
        radix_q[slot] <= radix_t'(5);
      end
    end
    active_q[SlotCount] <= 1'b1;
    radix_q[SlotCount]  <= radix_t'(3);
  end

  // lengths from the point back, strides and twiddle steps from the first stage
  logic [LengthWidth-1:0] length_q[SlotCount];
  logic [StrideWidth-1:0] stride_q[DigitCount];
  logic [PhaseWidth-1:0] step_q[SlotCount];
  logic [PointWidth-1:0] points_q;
  logic signed [PointWidth:0] increment_q[DigitCount];

  always_ff @(posedge clk_i) begin
    length_q[SlotCount-1] <= LengthWidth'(3);
    for (int unsigned slot = 0; slot + 1 < SlotCount; slot++) begin
      length_q[slot] <= active_q[slot+1] ? length_q[slot+1] * LengthWidth'(radix_q[slot+1]) :
          length_q[slot+1];
    end

    stride_q[0] <= StrideWidth'(1);
    step_q[0]   <= size_q.step;
    for (int unsigned slot = 1; slot < DigitCount; slot++) begin
      stride_q[slot] <= active_q[slot-1] ? stride_q[slot-1] * StrideWidth'(radix_q[slot-1]) :
          stride_q[slot-1];
    end
    for (int unsigned slot = 1; slot < SlotCount; slot++) begin
      step_q[slot] <= active_q[slot-1] ? step_q[slot-1] * PhaseWidth'(radix_q[slot-1]) :
          step_q[slot-1];
    end

    points_q <= PointWidth'(prbs_q) * 12'd12;
    // address step when digit s counts up and every later digit wraps
    for (int unsigned slot = 0; slot < DigitCount; slot++) begin
      increment_q[slot] <= $signed({1'b0, stride_q[slot]} *
                                   (PointWidth + 1)'(radix_q[slot] + 1'b1) - {1'b0, points_q});
    end
  end

  assign points_o = points_q;
  assign gain_o = size_q.gain;
  assign active_o = active_q;
  assign radix_o = radix_q;
  assign length_o = length_q;
  assign step_o = step_q;
  assign increment_o = increment_q;

endmodule
