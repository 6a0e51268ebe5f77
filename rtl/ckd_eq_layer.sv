module ckd_eq_layer
  import ckd_pkg::*;
#(
    parameter int unsigned Antennas = MaxAntennas,
    parameter int unsigned TermWidth = 33,
    parameter int unsigned Depth = 11
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // stages without registers here leave their enables unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [Depth:0] step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic phase_step_i,
    input logic table_step_i,
    input logic rotate_step_i,
    input logic first_i,
    input logic ptrs_i,
    input logic [23:0] ptrs_phase_i,
    input logic [Antennas-1:0] antenna_enable_i,
    input cplx16_t [Antennas-1:0] w_i,
    input cplx16_t [Antennas-1:0] y_i,
    input logic [Antennas-1:0][16:0] y_sum_i,
    input logic [Antennas-1:0][16:0] y_diff_i,
    input logic [5:0] w_exp_i,
    input logic [15:0] inv_beta_i,
    input logic [5:0] inv_beta_exp_i,
    input phase16_t drift_i,
    input phase16_t cpe_i,
    input phase24_t slope_i,
    output cplx16_t x_o
);

  localparam int unsigned ExpWidth = 6;
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned SumWidth = SampleWidth + 1;
  localparam int unsigned RotateWidth = 2 * SampleWidth;
  localparam int unsigned RotateSumWidth = 2 * SumWidth;
  localparam int unsigned InvWidth = 16;
  localparam int unsigned PairWidth = TermWidth + 1;
  localparam int unsigned AccWidth = TermWidth + 2;
  localparam int unsigned ScaleUp = 21;
  localparam int unsigned WideWidth = AccWidth + ScaleUp;
  localparam int unsigned ShiftedWidth = 26;
  localparam int unsigned UWidth = 24;
  localparam int unsigned ProductWidth = UWidth + InvWidth;
  localparam int unsigned BiasedWidth = 18;
  localparam int unsigned OutWidth = 16;
  localparam int unsigned PhaseWidth = 24;
  localparam logic [PhaseWidth-1:0] PhaseHalf = PhaseWidth'(128);
  localparam logic signed [WideWidth-1:0] ShiftedMax =
      WideWidth'((64'sd1 <<< (ShiftedWidth - 1)) - 1);
  localparam logic signed [WideWidth-1:0] ShiftedMin = -WideWidth'(64'sd1 <<< (ShiftedWidth - 1));
  localparam logic signed [ShiftedWidth:0] UMax =
      (ShiftedWidth + 1)'((64'sd1 <<< (UWidth - 1)) - 1);
  localparam logic signed [ShiftedWidth:0] UMin = -(ShiftedWidth + 1)'(64'sd1 <<< (UWidth - 1));
  localparam logic signed [ProductWidth:0] BiasedMax =
      (ProductWidth + 1)'((64'sd1 <<< (BiasedWidth - 1)) - 1);
  localparam logic signed [ProductWidth:0] BiasedMin =
      -(ProductWidth + 1)'(64'sd1 <<< (BiasedWidth - 1));
  localparam logic signed [BiasedWidth:0] OutMax =
      (BiasedWidth + 1)'((64'sd1 <<< (OutWidth - 1)) - 1);
  localparam logic signed [BiasedWidth:0] OutMin = -(BiasedWidth + 1)'(64'sd1 <<< (OutWidth - 1));

  // weight apply with three products per antenna:
  // re = yr*(wr + wi) - wi*(yr + yi), im = yr*(wr + wi) + wr*(yi - yr).
  // The weight sum is formed ahead of its multiply in the same stage, because
  // the weights change per PRB and a registered sum would need a second copy.
  logic signed [Antennas-1:0][TermWidth-1:0] shared_q;
  logic signed [Antennas-1:0][TermWidth-1:0] sum_product_q;
  logic signed [Antennas-1:0][TermWidth-1:0] diff_product_q;

  for (genvar antenna = 0; antenna < Antennas; antenna++) begin : g_antenna
    logic signed [SumWidth-1:0] weight_sum;

    assign weight_sum = SumWidth'($signed(w_i[antenna].i)) + SumWidth'($signed(w_i[antenna].q));

    always_ff @(posedge clk_i) begin
      if (step_i[1] && antenna_enable_i[antenna]) begin
        shared_q[antenna] <= TermWidth'($signed(y_i[antenna].i)) * TermWidth'(weight_sum);
        sum_product_q[antenna] <= TermWidth'($signed(
            w_i[antenna].q
        )) * TermWidth'($signed(
            y_sum_i[antenna]
        ));
        diff_product_q[antenna] <= TermWidth'($signed(
            w_i[antenna].i
        )) * TermWidth'($signed(
            y_diff_i[antenna]
        ));
      end
    end
  end

  // antenna sum; unused and unbuilt antennas contribute zero
  logic signed [MaxAntennas-1:0][TermWidth-1:0] shared;
  logic signed [MaxAntennas-1:0][TermWidth-1:0] sum_product;
  logic signed [MaxAntennas-1:0][TermWidth-1:0] diff_product;
  logic signed [PairWidth-1:0] pair_re_q[2];
  logic signed [PairWidth-1:0] pair_im_q[2];
  logic signed [AccWidth-1:0] acc_re_q;
  logic signed [AccWidth-1:0] acc_im_q;

  always_comb begin
    shared = '0;
    sum_product = '0;
    diff_product = '0;
    for (int unsigned antenna = 0; antenna < Antennas; antenna++) begin
      shared[antenna] = antenna_enable_i[antenna] ? shared_q[antenna] : '0;
      sum_product[antenna] = antenna_enable_i[antenna] ? sum_product_q[antenna] : '0;
      diff_product[antenna] = antenna_enable_i[antenna] ? diff_product_q[antenna] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i[2]) begin
      for (int unsigned pair = 0; pair < 2; pair++) begin
        pair_re_q[pair] <= PairWidth'($signed(
            shared[2*pair]
        )) - PairWidth'($signed(
            sum_product[2*pair]
        )) + PairWidth'($signed(
            shared[2*pair+1]
        )) - PairWidth'($signed(
            sum_product[2*pair+1]
        ));
        pair_im_q[pair] <= PairWidth'($signed(
            shared[2*pair]
        )) + PairWidth'($signed(
            diff_product[2*pair]
        )) + PairWidth'($signed(
            shared[2*pair+1]
        )) + PairWidth'($signed(
            diff_product[2*pair+1]
        ));
      end
    end
    if (step_i[3]) begin
      acc_re_q <= AccWidth'(pair_re_q[0]) + AccWidth'(pair_re_q[1]);
      acc_im_q <= AccWidth'(pair_im_q[0]) + AccWidth'(pair_im_q[1]);
    end
  end

  // rnd(acc * 2^20, e) is a floor shift of twice the value, then add one and
  // halve in the next stage; for e = 0 the added one is lost in the halving
  function automatic logic signed [ShiftedWidth-1:0] scale_down(
      input logic signed [AccWidth-1:0] value, input logic [ExpWidth-1:0] shift);
    logic signed [WideWidth-1:0] wide;
    wide = (WideWidth'(value) <<< ScaleUp) >>> shift;
    if (wide > ShiftedMax) return ShiftedMax[ShiftedWidth-1:0];
    if (wide < ShiftedMin) return ShiftedMin[ShiftedWidth-1:0];
    return wide[ShiftedWidth-1:0];
  endfunction

  function automatic logic signed [UWidth-1:0] round_u(input logic signed [ShiftedWidth-1:0] value);
    logic signed [ShiftedWidth:0] sum;
    sum = ((ShiftedWidth + 1)'(value) + (ShiftedWidth + 1)'(1)) >>> 1;
    if (sum > UMax) return UMax[UWidth-1:0];
    if (sum < UMin) return UMin[UWidth-1:0];
    return sum[UWidth-1:0];
  endfunction

  logic signed [ShiftedWidth-1:0] shifted_re_q;
  logic signed [ShiftedWidth-1:0] shifted_im_q;
  logic signed [UWidth-1:0] u_re_q;
  logic signed [UWidth-1:0] u_im_q;

  always_ff @(posedge clk_i) begin
    if (step_i[4]) begin
      shifted_re_q <= scale_down(acc_re_q, w_exp_i);
      shifted_im_q <= scale_down(acc_im_q, w_exp_i);
    end
    if (step_i[5]) begin
      u_re_q <= round_u(shifted_re_q);
      u_im_q <= round_u(shifted_im_q);
    end
  end

  // bias removal
  logic signed [ProductWidth-1:0] biased_re_q;
  logic signed [ProductWidth-1:0] biased_im_q;
  logic signed [InvWidth:0] inverse;

  assign inverse = $signed({1'b0, inv_beta_i});

  always_ff @(posedge clk_i) begin
    if (step_i[6]) begin
      biased_re_q <= ProductWidth'(u_re_q) * ProductWidth'(inverse);
      biased_im_q <= ProductWidth'(u_im_q) * ProductWidth'(inverse);
    end
  end

  // rnd(x, bb - 1) split the same way as the exponent shift
  function automatic logic signed [BiasedWidth-1:0] scale_bias(
      input logic signed [ProductWidth-1:0] value, input logic [ExpWidth-1:0] shift);
    logic signed [ProductWidth:0] wide;
    wide = ((ProductWidth + 1)'(value) <<< 1) >>> shift;
    if (wide > BiasedMax) return BiasedMax[BiasedWidth-1:0];
    if (wide < BiasedMin) return BiasedMin[BiasedWidth-1:0];
    return wide[BiasedWidth-1:0];
  endfunction

  function automatic logic signed [OutWidth-1:0] round_o(
      input logic signed [BiasedWidth-1:0] value);
    logic signed [BiasedWidth:0] sum;
    sum = ((BiasedWidth + 1)'(value) + (BiasedWidth + 1)'(1)) >>> 1;
    if (sum > OutMax) return OutMax[OutWidth-1:0];
    if (sum < OutMin) return OutMin[OutWidth-1:0];
    return sum[OutWidth-1:0];
  endfunction

  logic signed [BiasedWidth-1:0] scaled_re_q;
  logic signed [BiasedWidth-1:0] scaled_im_q;
  cplx16_t o_q;

  always_ff @(posedge clk_i) begin
    if (step_i[7]) begin
      scaled_re_q <= scale_bias(biased_re_q, inv_beta_exp_i - 1'b1);
      scaled_im_q <= scale_bias(biased_im_q, inv_beta_exp_i - 1'b1);
    end
    if (step_i[8]) begin
      o_q.i <= round_o(scaled_re_q);
      o_q.q <= round_o(scaled_im_q);
    end
  end

  // rotation phase: ramp restore, the prb's cfo drift and the symbol's cpe. A
  // PT-RS RE brings the ramp phase of its own subcarrier.
  logic [PhaseWidth-1:0] phi_acc_q;
  logic [PhaseWidth-1:0] phi_q;
  logic [15:0] ramp_q;
  logic [15:0] psi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phi_acc_q <= '0;
    end else if (flush_i) begin
      phi_acc_q <= '0;
    end else if (phase_step_i && !ptrs_i) begin
      phi_acc_q <= (first_i ? '0 : phi_acc_q) + slope_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_step_i) begin
      phi_q <= ptrs_i ? ptrs_phase_i : (first_i ? '0 : phi_acc_q);
    end
    if (step_i[5]) begin
      ramp_q <= 16'((PhaseHalf - phi_q) >> 8);
    end
    if (step_i[6]) begin
      psi_q <= ramp_q - drift_i - cpe_i;
    end
  end

  // derotation
  logic [15:0] cos_value;
  logic [15:0] sin_value;

  ckd_sincos u_sincos (
      .clk_i  (clk_i),
      .en_i   (table_step_i),
      .phase_i(psi_q),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  // three products, p3 = (oi + oq) * (cos + sin) with both sums ahead of the
  // multiply; im = p3 - p1 - p2 is exact before the rounding, as in ckd_cmul
  logic signed [SumWidth-1:0] data_sum;
  logic signed [SumWidth-1:0] table_sum;
  logic signed [RotateWidth-1:0] rotate_cos_q;
  logic signed [RotateWidth-1:0] rotate_sin_q;
  logic signed [RotateSumWidth-1:0] rotate_both_q;
  logic signed [RotateSumWidth-1:0] rotated_re;
  logic signed [RotateSumWidth-1:0] rotated_im;
  cplx16_t x_q;

  assign data_sum  = SumWidth'($signed(o_q.i)) + SumWidth'($signed(o_q.q));
  assign table_sum = SumWidth'($signed(cos_value)) + SumWidth'($signed(sin_value));

  always_ff @(posedge clk_i) begin
    if (rotate_step_i) begin
      rotate_cos_q  <= RotateWidth'($signed(o_q.i)) * RotateWidth'($signed(cos_value));
      rotate_sin_q  <= RotateWidth'($signed(o_q.q)) * RotateWidth'($signed(sin_value));
      rotate_both_q <= RotateSumWidth'(data_sum) * RotateSumWidth'(table_sum);
    end
  end

  function automatic logic [OutWidth-1:0] round_rotated(
      input logic signed [RotateSumWidth-1:0] value);
    logic signed [RotateSumWidth-1:0] rounded;
    rounded = (value + RotateSumWidth'(1 << 14)) >>> 15;
    if (rounded > RotateSumWidth'(OutMax)) return OutMax[OutWidth-1:0];
    if (rounded < RotateSumWidth'(OutMin)) return OutMin[OutWidth-1:0];
    return rounded[OutWidth-1:0];
  endfunction

  assign rotated_re = RotateSumWidth'(rotate_cos_q) - RotateSumWidth'(rotate_sin_q);
  assign rotated_im = rotate_both_q - RotateSumWidth'(rotate_cos_q) - RotateSumWidth'(rotate_sin_q);

  always_ff @(posedge clk_i) begin
    if (rotate_step_i) begin
      x_q.i <= round_rotated(rotated_re);
      x_q.q <= round_rotated(rotated_im);
    end
  end

  assign x_o = x_q;

`ifndef SYNTHESIS
  for (genvar antenna = 0; antenna < Antennas; antenna++) begin : g_antenna_checks
    disabled_antenna_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !antenna_enable_i[antenna] |->
        (shared[antenna] == '0) && (sum_product[antenna] == '0) && (diff_product[antenna] == '0))
    else $error("ckd_eq_layer: disabled antenna reaches the antenna sum");
  end

  inverse_exponent_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    step_i[7] |-> (inv_beta_exp_i != '0))
  else $error("ckd_eq_layer: inverse bias exponent of zero");

`endif

endmodule
