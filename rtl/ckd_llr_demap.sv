module ckd_llr_demap
  import ckd_pkg::*;
#(
    parameter int unsigned Stages = 6
) (
    input  logic                      clk_i,
    input  logic    [Stages-1:0]      step_i,
    input  logic    [       3:0]      qm_i,
    input  cplx16_t                   x_i,
    input  logic    [      23:0]      sinr_i,
    input  logic                      odd_i,
    output logic    [ MaxQm-1:0][7:0] llr_o
);

  localparam int unsigned Dims = 2;
  localparam int unsigned MaxBits = MaxQm / 2;
  localparam int unsigned XWidth = 17;
  localparam int unsigned KqWidth = 17;
  localparam int unsigned UProductWidth = XWidth + KqWidth;
  localparam int unsigned UWidth = 16;
  localparam int unsigned SinrWidth = 24;
  localparam int unsigned TripleWidth = SinrWidth + 2;
  localparam int unsigned GainWidth = 39;
  localparam int unsigned CountWidth = $clog2(GainWidth + 1);
  localparam int unsigned MantWidth = 12;
  localparam int unsigned ExpWidth = 6;
  localparam int unsigned PositionWidth = 5;
  localparam int unsigned LevelWidth = 6;
  localparam int unsigned ScaledWidth = MantWidth + 1 + UWidth;
  localparam int unsigned HalfLevelWidth = LevelWidth - 1;
  localparam int unsigned PairProductWidth = MantWidth + 1 + HalfLevelWidth;
  localparam int unsigned ErrorWidth = 29;
  localparam int unsigned ProductWidth = 34;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned QuotientWidth = 10;
  localparam int LevelUnit = 1024;
  localparam int ShiftBase = 29;
  localparam logic signed [UProductWidth-1:0] UMax = UProductWidth'(32767);
  localparam logic signed [UProductWidth-1:0] UMin = -UProductWidth'(32768);
  localparam logic signed [QuotientWidth-1:0] QuotientMax = QuotientWidth'(255);
  localparam logic signed [QuotientWidth-1:0] QuotientMin = -QuotientWidth'(256);
  localparam logic signed [QuotientWidth-1:0] LlrMax = QuotientWidth'(127);
  localparam logic signed [QuotientWidth-1:0] LlrMin = -QuotientWidth'(127);

  typedef logic signed [LevelWidth-1:0] level_t;

  // constellation constants by modulation
  logic [KqWidth-1:0] kq;
  logic [2:0] bits;
  logic bpsk;

  always_comb begin
    bpsk = (qm_i == 4'd1);
    case (qm_i)
      4'd4: begin
        kq   = 17'd25905;
        bits = 3'd2;
      end
      4'd6: begin
        kq   = 17'd53090;
        bits = 3'd3;
      end
      4'd8: begin
        kq   = 17'd106811;
        bits = 3'd4;
      end
      default: begin
        kq   = 17'd11585;
        bits = 3'd1;
      end
    endcase
  end

  logic [MaxBits-1:0] bit_on;

  always_comb begin
    for (int unsigned j = 0; j < MaxBits; j++) begin
      bit_on[j] = (3'(j) < bits);
    end
  end

  // stage 1: products; odd pi/2-BPSK samples turn by -90 degrees first
  logic signed [Dims-1:0][XWidth-1:0] x_turned;
  logic signed [Dims-1:0][UProductWidth-1:0] u_product_q;
  logic [SinrWidth-1:0] sinr1_q;
  logic [TripleWidth-1:0] triple_q;

  always_comb begin
    if (bpsk && odd_i) begin
      x_turned[0] = XWidth'(x_i.q);
      x_turned[1] = -XWidth'(x_i.i);
    end else begin
      x_turned[0] = XWidth'(x_i.i);
      x_turned[1] = XWidth'(x_i.q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i[0]) begin
      for (int unsigned dim = 0; dim < Dims; dim++) begin
        u_product_q[dim] <= UProductWidth'($signed(x_turned[dim])) *
            UProductWidth'($signed({1'b0, kq}));
      end
      sinr1_q  <= sinr_i;
      triple_q <= TripleWidth'(sinr_i) + (TripleWidth'(sinr_i) << 1);
    end
  end

  // stage 2: level units and gain. Kn has pairs of adjacent ones, so with
  // t = 3 * sinr: 6554 = t-terms at 11, 7 and 3 plus 2, 1560 = t-terms at 9
  // and 3, 386 = a t-term at 7 plus 2, and 32768 is a shift.
  logic signed [Dims-1:0][UWidth-1:0] u2_q;
  logic [GainWidth-1:0] gain_q;
  logic [GainWidth-1:0] triple;
  logic [GainWidth-1:0] single;
  logic [3:0][GainWidth-1:0] term;

  assign triple = GainWidth'(triple_q);
  assign single = GainWidth'(sinr1_q);

  // one four-input sum, its terms chosen by modulation
  always_comb begin
    term = '0;
    case (qm_i)
      4'd4: begin
        term[0] = triple << 11;
        term[1] = triple << 7;
        term[2] = triple << 3;
        term[3] = single << 1;
      end
      4'd6: begin
        term[0] = triple << 9;
        term[1] = triple << 3;
      end
      4'd8: begin
        term[0] = triple << 7;
        term[1] = single << 1;
      end
      default: term[0] = single << 15;
    endcase
  end

  function automatic logic signed [UWidth-1:0] round_u(
      input logic signed [UProductWidth-1:0] value);
    logic signed [UProductWidth-1:0] rounded;
    logic signed [UWidth-1:0] result;
    rounded = (value + UProductWidth'(1 << 14)) >>> 15;
    if (rounded > UMax) result = UMax[UWidth-1:0];
    else if (rounded < UMin) result = UMin[UWidth-1:0];
    else result = rounded[UWidth-1:0];
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    if (step_i[1]) begin
      for (int unsigned dim = 0; dim < Dims; dim++) begin
        u2_q[dim] <= round_u(u_product_q[dim]);
      end
      gain_q <= term[0] + term[1] + term[2] + term[3];
    end
  end

  // stage 3: hard decision and the nearest level of each bit value; gain
  // mantissa and exponent
  logic [CountWidth-1:0] leading;
  logic gain_zero;
  logic [GainWidth-1:0] normal;
  logic [MantWidth:0] mant_sum;
  logic [Dims-1:0][PositionWidth-1:0] decision;
  logic [Dims-1:0][MaxBits-1:0][2*LevelWidth-1:0] levels;
  logic [MantWidth-1:0] mant_q;
  logic signed [ExpWidth-1:0] exp3_q;
  logic signed [Dims-1:0][MaxBits-1:0][HalfLevelWidth-1:0] distance_q;
  logic signed [Dims-1:0][MaxBits-1:0][HalfLevelWidth-1:0] pair_q;
  logic signed [Dims-1:0][UWidth-1:0] u3_q;

  ckd_lzc #(
      .Width(GainWidth)
  ) u_lzc (
      .value_i(gain_q),
      .count_o(leading),
      .zero_o (gain_zero)
  );

  // a mantissa that rounds up to 2^12 is clamped, the exponent stays
  assign normal = gain_q << leading;
  assign mant_sum = (MantWidth + 1)'(normal[GainWidth-1-:MantWidth]) +
      (MantWidth + 1)'(normal[GainWidth-1-MantWidth]);

  function automatic logic [PositionWidth-1:0] decide(input logic signed [UWidth-1:0] u,
                                                      input logic [2:0] q);
    logic signed [UWidth+2:0] shifted;
    logic signed [UWidth+2:0] top;
    logic [PositionWidth-1:0] result;
    shifted = ((UWidth + 3)'(u) + ((UWidth + 3)'(LevelUnit) <<< q)) >>> 11;
    top = ((UWidth + 3)'(1) <<< q) - 1'b1;
    if (shifted < 0) result = '0;
    else if (shifted > top) result = top[PositionWidth-1:0];
    else result = shifted[PositionWidth-1:0];
    return result;
  endfunction

  function automatic level_t level_of(input logic [PositionWidth-1:0] position,
                                      input logic [2:0] q);
    return level_t'({position, 1'b0}) - (level_t'(1) <<< q) + level_t'(1);
  endfunction

  // the run of equal labels around the decision is bounded by the levels
  // below and above it; the nearer one carries the other label
  function automatic logic [2*LevelWidth-1:0] bit_levels(input logic [PositionWidth-1:0] position,
                                                         input logic signed [UWidth-1:0] u,
                                                         input logic [2:0] q, input logic [2:0] j);
    logic [2:0] k;
    logic [PositionWidth-1:0] run_mask;
    logic [PositionWidth-1:0] offset;
    logic signed [PositionWidth+1:0] start;
    logic [PositionWidth-1:0] below;
    logic signed [PositionWidth+1:0] above;
    logic below_ok;
    logic above_ok;
    logic label;
    level_t own;
    level_t other;
    level_t zero_level;
    level_t one_level;
    logic signed [UWidth+1:0] middle;
    k = q - 1'b1 - j;
    run_mask = (PositionWidth'(2) << k) - 1'b1;
    offset = (position + (PositionWidth'(1) << k)) & run_mask;
    start = $signed({2'b00, position}) - $signed({2'b00, offset});
    below = PositionWidth'(start - 1'b1);
    above = start + $signed((PositionWidth + 2)'(2) << k);
    below_ok = (start > 0);
    above_ok = (above < $signed((PositionWidth + 2)'(1) << q));
    label = !(position[k] ^ position[k+1]);
    own = level_of(position, q);
    middle = (UWidth + 2)'(level_of(below, q) + level_of(above[PositionWidth-1:0], q)) <<< 9;
    if (below_ok && (!above_ok || ((UWidth + 2)'(u) < middle))) begin
      other = level_of(below, q);
    end else begin
      other = level_of(above[PositionWidth-1:0], q);
    end
    zero_level = label ? other : own;
    one_level  = label ? own : other;
    return {zero_level - one_level, zero_level + one_level};
  endfunction

  // both the distance and the sum of two odd levels are even, so their
  // halves are kept
  always_comb begin
    for (int unsigned dim = 0; dim < Dims; dim++) begin
      decision[dim] = decide(u2_q[dim], bits);
      for (int unsigned j = 0; j < MaxBits; j++) begin
        levels[dim][j] = bit_levels(decision[dim], u2_q[dim], bits, 3'(j));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i[2]) begin
      mant_q <= mant_sum[MantWidth] ? '1 : mant_sum[MantWidth-1:0];
      exp3_q <= gain_zero ? '0 : ExpWidth'(GainWidth - MantWidth) - ExpWidth'(leading);
      for (int unsigned dim = 0; dim < Dims; dim++) begin
        u3_q[dim] <= u2_q[dim];
        for (int unsigned j = 0; j < MaxBits; j++) begin
          if (bit_on[j]) begin
            distance_q[dim][j] <= levels[dim][j][2*LevelWidth-1:LevelWidth+1];
            pair_q[dim][j] <= levels[dim][j][LevelWidth-1:1];
          end
        end
      end
    end
  end

  // stage 4: the gain mantissa times U once per dimension, and times the
  // level pair of every bit. With d = s0 - s1 and p = s0 + s1,
  // mg * mt = 4 * (d/2) * (mg * U - 1024 * mg * p/2).
  logic signed [Dims-1:0][ScaledWidth-1:0] scaled_q;
  logic signed [Dims-1:0][MaxBits-1:0][PairProductWidth-1:0] pair_product_q;
  logic signed [Dims-1:0][MaxBits-1:0][HalfLevelWidth-1:0] distance4_q;
  logic signed [ExpWidth-1:0] exp4_q;
  logic signed [MantWidth:0] mant_signed;

  assign mant_signed = $signed({1'b0, mant_q});

  always_ff @(posedge clk_i) begin
    if (step_i[3]) begin
      exp4_q <= exp3_q;
      for (int unsigned dim = 0; dim < Dims; dim++) begin
        scaled_q[dim] <= ScaledWidth'(mant_signed) * ScaledWidth'($signed(u3_q[dim]));
        for (int unsigned j = 0; j < MaxBits; j++) begin
          if (bit_on[j]) begin
            pair_product_q[dim][j] <= PairProductWidth'(mant_signed) * PairProductWidth'($signed(
                pair_q[dim][j]
            ));
            distance4_q[dim][j] <= distance_q[dim][j];
          end
        end
      end
    end
  end

  // stage 5: offset from the midpoint times the level distance;
  // pi/2-BPSK sums both dimensions. The subtract ahead of the small multiply
  // is 19 bits wide, because the low 10 bits of 1024 * mg * p/2 are zero.
  logic signed [Dims-1:0][MaxBits-1:0][ErrorWidth-1:0] error;
  logic signed [Dims-1:0][MaxBits-1:0][HalfLevelWidth-1:0] factor;
  logic signed [Dims-1:0][MaxBits-1:0][ProductWidth-1:0] product;
  logic [ShiftWidth-1:0] shift_q;

  always_comb begin
    for (int unsigned dim = 0; dim < Dims; dim++) begin
      for (int unsigned j = 0; j < MaxBits; j++) begin
        error[dim][j] = ErrorWidth'($signed(scaled_q[dim])) -
            (ErrorWidth'($signed(pair_product_q[dim][j])) <<< 10);
        factor[dim][j] = distance4_q[dim][j];
      end
    end
    if (bpsk) begin
      error[0][0]  = ErrorWidth'($signed(scaled_q[0])) + ErrorWidth'($signed(scaled_q[1]));
      factor[0][0] = HalfLevelWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i[4]) begin
      shift_q <= ShiftWidth'(ShiftBase - 32'(exp4_q));
    end
  end

  // The level distance of bit j is at most 2^(3-j) in magnitude (0 to 8 for
  // the sign bit), so each bit's factor is one bit narrower than the last.
  for (genvar dim = 0; dim < Dims; dim++) begin : g_dim
    for (genvar j = 0; j < MaxBits; j++) begin : g_bit
      localparam int unsigned FactorWidth = HalfLevelWidth - j;
      localparam int unsigned BitProductWidth = ErrorWidth + FactorWidth;
      logic signed [FactorWidth-1:0] narrow;
      logic signed [BitProductWidth-1:0] product_q;

      assign narrow = factor[dim][j][FactorWidth-1:0];

      always_ff @(posedge clk_i) begin
        if (step_i[4] && bit_on[j] && !(bpsk && (dim != 0))) begin
          product_q <= BitProductWidth'(narrow) * BitProductWidth'($signed(error[dim][j]));
        end
      end

      assign product[dim][j] = ProductWidth'(product_q);

`ifndef SYNTHESIS
      factor_fits :
      assert property (@(posedge clk_i)
        step_i[4] && bit_on[j] && !(bpsk && (dim != 0)) |->
          (HalfLevelWidth'(narrow) == factor[dim][j]))
      else $error("ckd_llr_demap: level distance of bit %0d beyond its factor width", j);
`endif
    end
  end

  // stage 6: round at 32 - eg and clamp to the byte. The product is a quarter
  // of mg * mt, so the floor shift by 29 - eg is rounded by adding one and
  // halving.
  function automatic logic [7:0] clamp_llr(input logic signed [ProductWidth-1:0] value,
                                           input logic [ShiftWidth-1:0] shift);
    logic signed [ProductWidth-1:0] floored;
    logic signed [QuotientWidth-1:0] quotient;
    logic signed [QuotientWidth-1:0] rounded;
    logic [7:0] result;
    floored = value >>> shift;
    if (floored > ProductWidth'(QuotientMax)) quotient = QuotientMax;
    else if (floored < ProductWidth'(QuotientMin)) quotient = QuotientMin;
    else quotient = floored[QuotientWidth-1:0];
    rounded = (quotient + QuotientWidth'(1)) >>> 1;
    if (rounded > LlrMax) result = LlrMax[7:0];
    else if (rounded < LlrMin) result = LlrMin[7:0];
    else result = rounded[7:0];
    return result;
  endfunction

  logic [MaxQm-1:0][7:0] llr_q;

  always_ff @(posedge clk_i) begin
    if (step_i[5]) begin
      llr_q <= '0;
      for (int unsigned j = 0; j < MaxBits; j++) begin
        for (int unsigned dim = 0; dim < Dims; dim++) begin
          if (bit_on[j] && !(bpsk && (dim != 0))) begin
            llr_q[2*j+dim] <= clamp_llr($signed(product[dim][j]), shift_q);
          end
        end
      end
    end
  end

  assign llr_o = llr_q;

`ifndef SYNTHESIS
  mantissa_range :
  assert property (@(posedge clk_i) step_i[3] |-> (mant_q == '0) || mant_q[MantWidth-1])
  else $error("ckd_llr_demap: gain mantissa below 2048");

  exponent_range :
  assert property (@(posedge clk_i) step_i[4] |-> ($signed(
      exp4_q
  ) >= -11) && ($signed(
      exp4_q
  ) <= 27))
  else $error("ckd_llr_demap: gain exponent out of range");
`endif

endmodule
