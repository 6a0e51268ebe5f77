module ckd_cov_resid
  import ckd_pkg::*;
#(
    parameter int unsigned NumLayers = MaxLayers,
    parameter int unsigned NumAntennas = MaxAntennas,
    parameter type resid_est_t = ckd_pkg::resid_est_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // valid bits of the input and of stages 0 to 3
    input  logic       [            4:0]                  valid_i,
    input  logic                                          dfts_i,
    input  logic       [  NumLayers-1:0][NumAntennas-1:0] lane_en_i,
    input  logic       [MaxAntennas-1:0]                  antenna_en_i,
    // sc and the stream tags are taken by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  resid_est_t                                    entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cplx16_t    [MaxAntennas-1:0]                  residual_o,
    output logic       [MaxAntennas-1:0][           16:0] sum_o,
    output logic       [MaxAntennas-1:0][           16:0] diff_o
);

  localparam int unsigned TermWidth = 18;
  localparam int unsigned TotalWidth = TermWidth + 2;
  localparam int unsigned ResidualWidth = 21;
  localparam int unsigned SumWidth = 17;
  localparam int unsigned PilotShift = 14;
  localparam logic signed [15:0] QpskUnit = 16'sd16384;
  localparam logic signed [ResidualWidth-1:0] ResidualMax = ResidualWidth'(32767);
  localparam logic signed [ResidualWidth-1:0] ResidualMin = -ResidualWidth'(32768);

  typedef struct packed {
    logic signed [TermWidth-1:0] im;
    logic signed [TermWidth-1:0] re;
  } term_t;

  typedef struct packed {
    logic signed [TotalWidth-1:0] im;
    logic signed [TotalWidth-1:0] re;
  } total_t;

  function automatic logic signed [15:0] saturate16(logic signed [ResidualWidth-1:0] value);
    if (value > ResidualMax) begin
      return 16'sh7fff;
    end else if (value < ResidualMin) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  // stage 0: pilot terms h p for p = +-1 +-j of layers 1 to 3, unused lanes hold
  logic [NumLayers-1:0] present0_q;
  logic present1_q;
  cplx16_t [NumAntennas-1:0] y0_q;
  cplx16_t [NumAntennas-1:0] estimate0_q;
  logic [NumAntennas-1:0][SumWidth-1:0] estimate_sum0_q;
  logic signed [15:0] pilot_re_q;
  logic [SumWidth-1:0] pilot_sum_q;
  logic [SumWidth-1:0] pilot_diff_q;

  // layer 0 takes its term from the three products below in both waveforms
  term_t [NumLayers-1:0][NumAntennas-1:0] term_masked;

  for (genvar l = 0; l < NumLayers; l++) begin : g_term
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      if (l == 0) begin : g_product
        assign term_masked[l][a] = '0;
      end else begin : g_sign
        logic signed [TermWidth-1:0] hr;
        logic signed [TermWidth-1:0] hi;
        logic neg_i;
        logic neg_q;
        term_t term_q;

        assign hr = TermWidth'(entry_i.h[l][a].i);
        assign hi = TermWidth'(entry_i.h[l][a].q);
        assign neg_i = entry_i.re.pilot[l].neg_i;
        assign neg_q = entry_i.re.pilot[l].neg_q;

        always_ff @(posedge clk_i) begin
          if (valid_i[0] && lane_en_i[l][a] && entry_i.re.pilot[l].present && !dfts_i) begin
            term_q.re <= (neg_i ? -hr : hr) - (neg_q ? -hi : hi);
            term_q.im <= (neg_i ? -hi : hi) + (neg_q ? -hr : hr);
          end
        end

        // stage 1 mask, disabled lanes forced to zero
        assign term_masked[l][a] = (lane_en_i[l][a] && present0_q[l] && !dfts_i) ? term_q : '0;
      end
    end
  end

  // pilot of layer 0, the sequence value or the QPSK pilot as +-2^14 +-j 2^14
  logic signed [15:0] pilot0_re;
  logic signed [15:0] pilot0_im;
  logic take_pilot0;

  always_comb begin
    if (dfts_i) begin
      pilot0_re = entry_i.re.seq_value.i;
      pilot0_im = entry_i.re.seq_value.q;
    end else begin
      pilot0_re = entry_i.re.pilot[0].neg_i ? -QpskUnit : QpskUnit;
      pilot0_im = entry_i.re.pilot[0].neg_q ? -QpskUnit : QpskUnit;
    end
  end

  assign take_pilot0 = dfts_i || entry_i.re.pilot[0].present;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          y0_q[a] <= entry_i.re.y[a];
        end
        if (take_pilot0 && lane_en_i[0][a]) begin
          estimate0_q[a] <= entry_i.h[0][a];
          estimate_sum0_q[a] <= SumWidth'(entry_i.h[0][a].i) + SumWidth'(entry_i.h[0][a].q);
        end
      end
      for (int unsigned l = 0; l < NumLayers; l++) begin
        present0_q[l] <= entry_i.re.pilot[l].present;
      end
      if (take_pilot0 && (|lane_en_i[0])) begin
        pilot_re_q   <= pilot0_re;
        pilot_sum_q  <= SumWidth'(pilot0_re) + SumWidth'(pilot0_im);
        pilot_diff_q <= SumWidth'(pilot0_im) - SumWidth'(pilot0_re);
      end
    end
  end

  // layer 0 term h s from three products:
  // re = s_re (h_re + h_im) - h_im (s_re + s_im), im = s_re (h_re + h_im) + h_re (s_im - s_re)
  localparam int unsigned SeqProductWidth = 33;
  localparam int unsigned SeqSumWidth = 34;
  localparam logic signed [SeqSumWidth-1:0] SeqHalf = SeqSumWidth'(1 << (PilotShift - 1));
  localparam logic signed [SeqSumWidth-1:0] TermMax = SeqSumWidth'((1 << (TermWidth - 1)) - 1);
  localparam logic signed [SeqSumWidth-1:0] TermMin = -SeqSumWidth'(1 << (TermWidth - 1));

  function automatic logic [TermWidth-1:0] saturate_term(logic signed [SeqSumWidth-1:0] value);
    if (value > TermMax) begin
      return TermMax[TermWidth-1:0];
    end else if (value < TermMin) begin
      return TermMin[TermWidth-1:0];
    end
    return value[TermWidth-1:0];
  endfunction

  logic [NumAntennas-1:0][2*TermWidth-1:0] layer0_term;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_layer0
    logic product_en;
    logic signed [SeqProductWidth-1:0] common_q;
    logic signed [SeqProductWidth-1:0] re_part_q;
    logic signed [SeqProductWidth-1:0] im_part_q;
    logic signed [SeqSumWidth-1:0] sum_re;
    logic signed [SeqSumWidth-1:0] sum_im;
    logic signed [SeqSumWidth-1:0] scaled_re;
    logic signed [SeqSumWidth-1:0] scaled_im;
    logic [TermWidth-1:0] out_re_q;
    logic [TermWidth-1:0] out_im_q;

    assign product_en = lane_en_i[0][a] && ((valid_i[1] && (dfts_i || present0_q[0])) ||
        (valid_i[2] && (dfts_i || present1_q)));

    always_ff @(posedge clk_i) begin
      if (product_en) begin
        common_q  <= SeqProductWidth'(pilot_re_q) * SeqProductWidth'($signed(estimate_sum0_q[a]));
        re_part_q <= SeqProductWidth'(estimate0_q[a].q) * SeqProductWidth'($signed(pilot_sum_q));
        im_part_q <= SeqProductWidth'(estimate0_q[a].i) * SeqProductWidth'($signed(pilot_diff_q));
      end
    end

    assign sum_re = SeqSumWidth'(common_q) - SeqSumWidth'(re_part_q);
    assign sum_im = SeqSumWidth'(common_q) + SeqSumWidth'(im_part_q);
    assign scaled_re = (sum_re + SeqHalf) >>> PilotShift;
    assign scaled_im = (sum_im + SeqHalf) >>> PilotShift;

    always_ff @(posedge clk_i) begin
      if (product_en) begin
        out_re_q <= saturate_term(scaled_re);
        out_im_q <= saturate_term(scaled_im);
      end
    end

    assign layer0_term[a] = {out_im_q, out_re_q};
  end

  // stage 1: sum over the other layers
  total_t  [NumAntennas-1:0] total;
  total_t  [NumAntennas-1:0] total1_q;
  cplx16_t [NumAntennas-1:0] y1_q;

  always_comb begin
    total = '0;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        total[a].re = total[a].re + TotalWidth'(term_masked[l][a].re);
        total[a].im = total[a].im + TotalWidth'(term_masked[l][a].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      present1_q <= present0_q[0];
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          total1_q[a] <= total[a];
          y1_q[a] <= y0_q[a];
        end
      end
    end
  end

  // stage 2: the layer 0 term is formed
  total_t [NumAntennas-1:0] total2_q;
  cplx16_t [NumAntennas-1:0] y2_q;
  logic present2_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[2]) begin
      present2_q <= present1_q;
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          total2_q[a] <= total1_q[a];
          y2_q[a] <= y1_q[a];
        end
      end
    end
  end

  // stage 3: residual
  cplx16_t [NumAntennas-1:0] residual3_q;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_residual
    logic signed [TermWidth-1:0] term0_re;
    logic signed [TermWidth-1:0] term0_im;
    logic take_term;
    logic signed [ResidualWidth-1:0] term_re;
    logic signed [ResidualWidth-1:0] term_im;
    logic signed [ResidualWidth-1:0] residual_re;
    logic signed [ResidualWidth-1:0] residual_im;

    assign term0_re = $signed(layer0_term[a][TermWidth-1:0]);
    assign term0_im = $signed(layer0_term[a][2*TermWidth-1:TermWidth]);
    assign take_term = lane_en_i[0][a] && present2_q;
    assign term_re = take_term ? ResidualWidth'(term0_re) : ResidualWidth'(0);
    assign term_im = take_term ? ResidualWidth'(term0_im) : ResidualWidth'(0);
    assign residual_re = ResidualWidth'(y2_q[a].i) - ResidualWidth'(total2_q[a].re) - term_re;
    assign residual_im = ResidualWidth'(y2_q[a].q) - ResidualWidth'(total2_q[a].im) - term_im;

    always_ff @(posedge clk_i) begin
      if (valid_i[3] && antenna_en_i[a]) begin
        residual3_q[a].i <= saturate16(residual_re);
        residual3_q[a].q <= saturate16(residual_im);
      end
    end
  end

  // stage 4: residual with the sum and difference of its parts
  cplx16_t [MaxAntennas-1:0] residual4_q;
  logic [MaxAntennas-1:0][SumWidth-1:0] sum4_q;
  logic [MaxAntennas-1:0][SumWidth-1:0] diff4_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[4]) begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        if (a >= NumAntennas) begin
          residual4_q[a] <= '0;
          sum4_q[a] <= '0;
          diff4_q[a] <= '0;
        end else if (antenna_en_i[a]) begin
          residual4_q[a] <= residual3_q[a];
          sum4_q[a] <= SumWidth'(residual3_q[a].i) + SumWidth'(residual3_q[a].q);
          diff4_q[a] <= SumWidth'(residual3_q[a].i) - SumWidth'(residual3_q[a].q);
        end
      end
    end
  end

  assign residual_o = residual4_q;
  assign sum_o = sum4_q;
  assign diff_o = diff4_q;

`ifndef SYNTHESIS
  // operands of unused lanes, compared with their values one cycle earlier
  for (genvar a = 0; a < NumAntennas; a++) begin : g_held
    typedef struct packed {
      cplx16_t y0;
      total_t total1;
      cplx16_t y1;
      total_t total2;
      cplx16_t y2;
      cplx16_t residual3;
      cplx16_t residual4;
      logic [SumWidth-1:0] sum4;
      logic [SumWidth-1:0] diff4;
    } antenna_state_t;

    typedef struct packed {
      cplx16_t estimate0;
      logic [SumWidth-1:0] estimate_sum0;
      logic signed [SeqProductWidth-1:0] common;
      logic signed [SeqProductWidth-1:0] re_part;
      logic signed [SeqProductWidth-1:0] im_part;
      logic [2*TermWidth-1:0] term;
    } layer0_state_t;

    antenna_state_t antenna_state;
    antenna_state_t antenna_past_q;
    layer0_state_t layer0_state;
    layer0_state_t layer0_past_q;
    logic antenna_held_q;
    logic [NumLayers-1:0] lane_held_q;

    assign antenna_state = '{
            y0: y0_q[a],
            total1: total1_q[a],
            y1: y1_q[a],
            total2: total2_q[a],
            y2: y2_q[a],
            residual3: residual3_q[a],
            residual4: residual4_q[a],
            sum4: sum4_q[a],
            diff4: diff4_q[a]
        };
    assign layer0_state = '{
            estimate0: estimate0_q[a],
            estimate_sum0: estimate_sum0_q[a],
            common: g_layer0[a].common_q,
            re_part: g_layer0[a].re_part_q,
            im_part: g_layer0[a].im_part_q,
            term: layer0_term[a]
        };

    always_ff @(posedge clk_i) begin
      antenna_past_q <= antenna_state;
      layer0_past_q  <= layer0_state;
      antenna_held_q <= rst_ni && !antenna_en_i[a];
      for (int unsigned l = 0; l < NumLayers; l++) begin
        lane_held_q[l] <= rst_ni && !lane_en_i[l][a];
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        antenna_held_q |-> antenna_state == antenna_past_q)
    else $error("%m: residual operand of a disabled antenna moved");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_held_q[0] |-> layer0_state == layer0_past_q)
    else $error("%m: layer 0 product operand of a disabled lane moved");

    for (genvar l = 1; l < NumLayers; l++) begin : g_layer
      term_t term_past_q;

      always_ff @(posedge clk_i) begin
        term_past_q <= g_term[l].g_antenna[a].g_sign.term_q;
      end

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lane_held_q[l] |-> g_term[l].g_antenna[a].g_sign.term_q == term_past_q)
      else $error("%m: pilot term of a disabled lane moved");
    end
  end

  for (genvar l = 0; l < NumLayers; l++) begin : g_term_check
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      disabled_term_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[1] && !lane_en_i[l][a] |-> term_masked[l][a] == '0)
      else $error("ckd_cov_resid: disabled lane %0d/%0d contributes", l, a);
    end
  end

`endif

endmodule
