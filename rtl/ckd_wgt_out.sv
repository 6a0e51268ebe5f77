module ckd_wgt_out
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type weights_t = ckd_pkg::weights_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  job_t                           job_i,
    input  logic                           in_valid_i,
    output logic                           in_ready_o,
    input  result_t                        in_i,
    input  slope_t                         slope_i,
    input  logic     [MaxLayers-1:0][47:0] rsrp_i,
    input  logic     [MaxLayers-1:0][31:0] cfo_sum_i,
    output logic                           weights_valid_o,
    input  logic                           weights_ready_i,
    output weights_t                       weights_o,
    input  logic     [          1:0]       bank_busy_i,
    output logic                           busy_o
);

  // only the fields of this stage are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = built_lanes(job_i, Cfg.NumAntennas, Cfg.NumLayers);

  localparam int unsigned NormStep = 0;
  localparam int unsigned WeightStep = 1;
  localparam int unsigned RecipLatency = 5;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned OmIssue = 1;
  localparam int unsigned BetaIssue = OmIssue + MaxLayers;
  localparam int unsigned SinrIssue = OmIssue + RecipLatency;
  localparam int unsigned SinrDone = SinrIssue + MulLatency;
  localparam int unsigned InverseDone = BetaIssue + RecipLatency;
  localparam int unsigned Steps = InverseDone + MaxLayers;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned MagLzcWidth = unsigned'($clog2(XWidth + 1));
  localparam int unsigned ProductWidth = BetaWidth + 2 + 17;
  localparam int unsigned ShiftWidth = SinrShiftWidth;

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  logic result_valid;
  logic result_busy;
  logic release_result;
  pass_t pass_q;
  c40_t [MaxAntennas-1:0][MaxLayers-1:0] xq_q;
  logic [MaxLayers-1:0][BetaWidth-1:0] beta_q;
  logic header_q;
  logic bank_ok_q;
  logic prb_accept;
  logic header_accept;

  ckd_wgt_ctrl #(
      .Steps(Steps)
  ) u_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(result_valid),
      .out_ready_i(release_result),
      .load_o     (load),
      .run_o      (run),
      .step_o     (step),
      .busy_o     (result_busy)
  );

  always_ff @(posedge clk_i) begin
    if (load) begin
      pass_q <= in_i.pass;
      xq_q   <= in_i.xq;
      beta_q <= in_i.beta;
    end
  end

  // per layer exponents and normalised bias
  logic [MaxLayers-1:0][PivotExpWidth-1:0] sh_q;
  logic [MaxLayers-1:0][ShiftWidth-1:0] sinr_shift_q;
  logic [MaxLayers-1:0][BetaLzcWidth-1:0] bb_q;
  logic [MaxLayers-1:0][15:0] mo_q;
  logic [MaxLayers-1:0][15:0] mb_q;
  cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] w_q;
  logic [MaxLayers-1:0][5:0] e_q;
  logic [MaxLayers-1:0][15:0] ib_q;
  logic [MaxLayers-1:0] beta_zero_q;
  logic [MaxLayers-1:0][SinrWidth-1:0] sinr_q;

  // one layer per step: exponents at steps 0 to 3, rounding at 1 to 4, saturation at 2 to 5
  logic norm_issue;
  logic [1:0] norm_layer;
  logic round_issue;
  logic [1:0] round_layer;
  logic saturate_issue;
  logic [1:0] saturate_layer;
  logic [XWidth-1:0] magnitude;
  logic mag_zero;
  logic beta_zero;
  logic [MagLzcWidth-1:0] mag_leading;
  logic [BetaLzcWidth-1:0] om_leading;
  logic [BetaLzcWidth-1:0] beta_leading;
  logic [BetaWidth:0] om;
  logic [BetaWidth:0] beta_wide;
  logic [PivotExpWidth-1:0] mag_bits;
  logic [BetaLzcWidth-1:0] om_bits;
  logic [BetaLzcWidth-1:0] beta_bits;
  logic [15:0] om_norm;
  logic [15:0] beta_norm;
  logic [BetaWidth-1:0] norm_beta;
  logic mean_run;
  logic [BetaWidth-1:0] mean_norm_beta;

  assign norm_layer = 2'(step - StepWidth'(NormStep));
  assign norm_issue = run && (step < StepWidth'(NormStep + MaxLayers)) &&
      job.layer_enable[norm_layer];
  assign round_layer = 2'(step - StepWidth'(WeightStep));
  assign round_issue = run && (step >= StepWidth'(WeightStep)) &&
      (step < StepWidth'(WeightStep + MaxLayers));
  assign saturate_layer = 2'(step - StepWidth'(WeightStep + 1));
  assign saturate_issue = run && (step >= StepWidth'(WeightStep + 1)) &&
      (step < StepWidth'(WeightStep + 1 + MaxLayers)) && job.layer_enable[saturate_layer];

  always_comb begin
    magnitude = '0;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      magnitude |= (xq_q[a][norm_layer].re < 0) ? XWidth'(-xq_q[a][norm_layer].re) :
          xq_q[a][norm_layer].re;
      magnitude |= (xq_q[a][norm_layer].im < 0) ? XWidth'(-xq_q[a][norm_layer].im) :
          xq_q[a][norm_layer].im;
    end
  end

  // the segment mean normalises its beta here too
  assign norm_beta = mean_run ? mean_norm_beta : beta_q[norm_layer];
  assign om = (BetaWidth + 1)'(1 << BetaWidth) - (BetaWidth + 1)'(norm_beta);
  assign beta_wide = (BetaWidth + 1)'(norm_beta);

  ckd_lzc #(
      .Width(XWidth)
  ) u_mag_lzc (
      .value_i(magnitude),
      .count_o(mag_leading),
      .zero_o (mag_zero)
  );

  // 1 - beta is at least one lsb, so its zero flag is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  ckd_lzc #(
      .Width(BetaWidth + 1)
  ) u_om_lzc (
      .value_i(om),
      .count_o(om_leading),
      .zero_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ckd_lzc #(
      .Width(BetaWidth + 1)
  ) u_beta_lzc (
      .value_i(beta_wide),
      .count_o(beta_leading),
      .zero_o (beta_zero)
  );

  assign mag_bits  = PivotExpWidth'(XWidth) - PivotExpWidth'(mag_leading);
  assign om_bits   = BetaLzcWidth'(BetaWidth + 1) - om_leading;
  assign beta_bits = BetaLzcWidth'(BetaWidth + 1) - beta_leading;
  assign om_norm   = 16'((om << om_leading) >> (BetaWidth + 1 - 16));
  assign beta_norm = 16'((beta_wide << beta_leading) >> (BetaWidth + 1 - 16));

  always_ff @(posedge clk_i) begin
    if (norm_issue) begin
      sh_q[norm_layer] <= (mag_zero || mag_bits <= PivotExpWidth'(15)) ? '0 :
          mag_bits - PivotExpWidth'(15);
      beta_zero_q[norm_layer] <= beta_zero;
      sinr_shift_q[norm_layer] <= ShiftWidth'(7) + ShiftWidth'(om_bits);
      bb_q[norm_layer] <= beta_bits;
      mo_q[norm_layer] <= om_norm;
      mb_q[norm_layer] <= beta_norm;
    end
  end

  // weights as 16-bit mantissas, W = X^H
  logic signed [16:0] rounded_re  [MaxAntennas];
  logic signed [16:0] rounded_im  [MaxAntennas];
  logic signed [16:0] rounded_re_q[MaxAntennas];
  logic signed [16:0] rounded_im_q[MaxAntennas];

  for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
    ckd_wgt_shift #(
        .InWidth   (XWidth),
        .OutWidth  (17),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_re (
        .value_i(xq_q[a][round_layer].re),
        .shift_i({1'b0, sh_q[round_layer]}),
        .value_o(rounded_re[a])
    );

    ckd_wgt_shift #(
        .InWidth   (XWidth),
        .OutWidth  (17),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_im (
        .value_i(xq_q[a][round_layer].im),
        .shift_i({1'b0, sh_q[round_layer]}),
        .value_o(rounded_im[a])
    );
  end

  // the conjugate is saturated one step after the rounding
  always_ff @(posedge clk_i) begin
    if (round_issue && job.layer_enable[round_layer]) begin
      rounded_re_q <= rounded_re;
      rounded_im_q <= rounded_im;
    end
    if (saturate_issue) begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        w_q[saturate_layer][a].i <= (rounded_re_q[a] > 17'sd32767) ? 16'sd32767 :
            (rounded_re_q[a] < -17'sd32768) ? -16'sd32768 : rounded_re_q[a][15:0];
        w_q[saturate_layer][a].q <= (rounded_im_q[a] < -17'sd32767) ? 16'sd32767 :
            (rounded_im_q[a] > 17'sd32768) ? -16'sd32768 : 16'(-rounded_im_q[a]);
      end
    end
  end

  // an unused layer gets zero, so its exponent never keeps a value from before the first job
  always_ff @(posedge clk_i) begin
    if (round_issue) begin
      e_q[round_layer] <= job.layer_enable[round_layer] ?
          6'(7'sd40 + 7'(pass_q.t) - 7'(sh_q[round_layer])) : '0;
    end
  end

  // reciprocals of 1 - beta, then of beta, one lane per cycle
  logic recip_issue;
  logic [1:0] recip_lane;
  logic recip_of_beta;
  logic recip_valid;
  logic [16:0] recip_y;
  logic [15:0] recip_x;

  always_comb begin
    recip_issue = 1'b0;
    recip_of_beta = 1'b0;
    recip_lane = '0;
    if (step >= StepWidth'(OmIssue) && step < StepWidth'(OmIssue + MaxLayers)) begin
      recip_lane  = 2'(step - StepWidth'(OmIssue));
      recip_issue = run && job.layer_enable[recip_lane];
    end else if (step >= StepWidth'(BetaIssue) && step < StepWidth'(BetaIssue + MaxLayers)) begin
      recip_lane = 2'(step - StepWidth'(BetaIssue));
      recip_of_beta = 1'b1;
      recip_issue = run && job.layer_enable[recip_lane] && (beta_q[recip_lane] != '0);
    end
    recip_x = recip_of_beta ? mb_q[recip_lane] : mo_q[recip_lane];
  end

  // the segment mean borrows the reciprocal and the multiplier while the
  // stage waits for the segment header
  logic mean_recip_issue;
  logic [15:0] mean_recip_x;
  logic mean_multiply_issue;
  logic [BetaSumWidth:0] mean_multiply_a;
  logic [17:0] mean_multiply_b;

  ckd_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (run || mean_run),
      .flush_i(flush_i),
      .valid_i(mean_run ? mean_recip_issue : recip_issue),
      .x_i    (mean_run ? mean_recip_x : recip_x),
      .valid_o(recip_valid),
      .y_o    (recip_y)
  );

  // sinr = beta ro 2^-(7 + bo)
  logic [1:0] sinr_lane;
  logic [1:0] sinr_lane_out;
  logic [1:0] inverse_lane;
  logic sinr_issue;
  logic [BetaSumWidth:0] multiply_a;
  logic [17:0] multiply_b;
  logic signed [MeanWidth-1:0] product;
  logic signed [ProductWidth-1:0] sinr_product;
  logic signed [SinrWidth:0] sinr_value;
  logic [ShiftWidth-1:0] sinr_shift;
  logic [ShiftWidth-1:0] mean_sinr_shift;
  logic [SinrWidth-1:0] sinr_clamped;

  assign sinr_lane = 2'(step - StepWidth'(SinrIssue));
  assign sinr_lane_out = 2'(step - StepWidth'(SinrDone));
  assign inverse_lane = 2'(step - StepWidth'(InverseDone));

  assign sinr_issue = run && step >= StepWidth'(SinrIssue) &&
      step < StepWidth'(SinrIssue + MaxLayers) && job.layer_enable[sinr_lane];
  assign multiply_a = mean_run ? mean_multiply_a : (BetaSumWidth + 1)'(beta_q[sinr_lane]);
  assign multiply_b = mean_run ? mean_multiply_b : {1'b0, recip_y};

  ckd_wgt_mul #(
      .AWidth(BetaSumWidth + 1),
      .BWidth(18)
  ) u_multiply (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(sinr_issue || (mean_run && mean_multiply_issue)),
      .a_i    (multiply_a),
      .b_i    (multiply_b),
      .p_o    (product)
  );

  assign sinr_product = ProductWidth'(product);
  assign sinr_shift   = mean_run ? mean_sinr_shift : sinr_shift_q[sinr_lane_out];

  ckd_wgt_shift #(
      .InWidth   (ProductWidth),
      .OutWidth  (SinrWidth + 1),
      .ShiftWidth(ShiftWidth),
      .MaxLeft   (0)
  ) u_sinr_shift (
      .value_i(sinr_product),
      .shift_i(sinr_shift),
      .value_o(sinr_value)
  );

  assign sinr_clamped = (sinr_value < 0) ? '0 : sinr_value[SinrWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (run && step >= StepWidth'(SinrDone) && step < StepWidth'(SinrDone + MaxLayers)) begin
      sinr_q[sinr_lane_out] <= sinr_clamped;
    end
    if (run && step >= StepWidth'(InverseDone) && step < StepWidth'(InverseDone + MaxLayers)) begin
      ib_q[inverse_lane] <= beta_zero_q[inverse_lane] ? '0 : inverse_clamp(recip_y);
    end
  end

  // transfers: the prb, then the segment header after its last prb
  logic [MaxLayers-1:0][SinrSumWidth-1:0] sinr_sum_q;
  logic [BetaSumWidth-1:0] beta_sum_q;
  logic mean_done;
  logic mean_busy;
  logic [SinrWidth-1:0] mean_sinr;
  logic [15:0] mean_inverse;
  logic [5:0] mean_inverse_exp;
  logic [SinrSumWidth-1:0] mean_total;

  // dft-s-ofdm: the segment mean of beta replaces every prb's beta
  ckd_wgt_mean u_mean (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .start_i         (prb_accept && pass_q.tag.last_prb && job.dfts),
      .beta_sum_i      (beta_sum_q + BetaSumWidth'(beta_q[0])),
      .prb_count_i     (job.prb_count),
      .done_o          (mean_done),
      .release_i       (header_accept),
      .sinr_o          (mean_sinr),
      .inverse_o       (mean_inverse),
      .inverse_exp_o   (mean_inverse_exp),
      .sinr_total_o    (mean_total),
      .busy_o          (mean_busy),
      .run_o           (mean_run),
      .recip_valid_o   (mean_recip_issue),
      .recip_x_o       (mean_recip_x),
      .recip_valid_i   (recip_valid),
      .recip_y_i       (recip_y),
      .multiply_valid_o(mean_multiply_issue),
      .multiply_a_o    (mean_multiply_a),
      .multiply_b_o    (mean_multiply_b),
      .multiply_p_i    (product),
      .norm_beta_o     (mean_norm_beta),
      .norm_om_bits_i  (om_bits),
      .norm_om_i       (om_norm),
      .norm_beta_bits_i(beta_bits),
      .norm_beta_i     (beta_norm),
      .norm_beta_zero_i(beta_zero),
      .sinr_shift_o    (mean_sinr_shift),
      .sinr_i          (sinr_clamped)
  );

  assign busy_o = result_busy || mean_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_sum_q <= '0;
    end else if (flush_i || header_accept) begin
      beta_sum_q <= '0;
    end else if (prb_accept && job.dfts) begin
      beta_sum_q <= beta_sum_q + BetaSumWidth'(beta_q[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q  <= 1'b0;
      bank_ok_q <= 1'b0;
    end else if (flush_i) begin
      header_q  <= 1'b0;
      bank_ok_q <= 1'b0;
    end else begin
      bank_ok_q <= !bank_busy_i[pass_q.tag.bank];
      if (prb_accept && pass_q.tag.last_prb) begin
        header_q <= 1'b1;
      end else if (header_accept) begin
        header_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sinr_sum_q <= '0;
    end else if (flush_i) begin
      sinr_sum_q <= '0;
    end else if (prb_accept && !job.dfts) begin
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        if (job.layer_enable[l]) begin
          sinr_sum_q[l] <= sinr_sum_q[l] + SinrSumWidth'(sinr_q[l]);
        end
      end
    end else if (header_accept && job.dfts) begin
      sinr_sum_q[0] <= sinr_sum_q[0] + mean_total;
    end
  end

  assign weights_valid_o = result_valid &&
      (header_q ? (!job.dfts || mean_done) : (!pass_q.tag.first || bank_ok_q));
  assign prb_accept = weights_valid_o && weights_ready_i && !header_q;
  assign header_accept = weights_valid_o && weights_ready_i && header_q;
  assign release_result = (prb_accept && !pass_q.tag.last_prb) || header_accept;

  always_comb begin
    weights_o = '0;
    weights_o.bank = pass_q.tag.bank;
    if (header_q) begin
      weights_o.header = 1'b1;
      weights_o.slope = slope_i;
      weights_o.position_time2 = job.position_time2[pass_q.tag.position];
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        if (job.layer_enable[l]) begin
          weights_o.sums.rsrp[l] = rsrp_i[l];
          weights_o.sums.cfo[l]  = cfo_sum_i[l];
          weights_o.sums.sinr[l] = sinr_sum_q[l];
        end
      end
      if (job.dfts) begin
        weights_o.inv_beta[0] = mean_inverse;
        weights_o.inv_beta_exp[0] = mean_inverse_exp;
        weights_o.sinr[0] = mean_sinr;
        weights_o.sums.sinr[0] = sinr_sum_q[0] + mean_total;
      end
      weights_o.last = pass_q.tag.last_segment;
    end else begin
      weights_o.prb = pass_q.tag.prb;
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        if (job.layer_enable[l]) begin
          weights_o.w[l] = w_q[l];
          weights_o.w_exp[l] = e_q[l];
          weights_o.inv_beta[l] = ib_q[l];
          weights_o.inv_beta_exp[l] = beta_zero_q[l] ? 6'd1 : 6'(bb_q[l]);
          weights_o.sinr[l] = sinr_q[l];
          weights_o.cfo[l] = pass_q.cfo[l];
        end
      end
    end
  end

`ifndef SYNTHESIS
  weights_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    weights_valid_o && !weights_ready_i |=> weights_valid_o && $stable(
      weights_o
  ))
  else $error("ckd_wgt_out: weights transfer changed before it was taken");

  reciprocal_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step >= StepWidth'(InverseDone) && step < StepWidth'(InverseDone + MaxLayers) &&
    job.layer_enable[inverse_lane] && beta_q[inverse_lane] != '0 |-> recip_valid)
  else $error("ckd_wgt_out: reciprocal of beta late");

  shared_units_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(run && mean_run))
  else $error("ckd_wgt_out: the segment mean and a solve met on the shared units");

  // the reciprocal and the multiplier serve the layers in turn
  enabled_layer_reciprocal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && recip_issue |-> job.layer_enable[recip_lane])
  else $error("ckd_wgt_out: reciprocal of disabled layer %0d", recip_lane);

  enabled_layer_multiplied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && u_multiply.valid_i |-> job.layer_enable[sinr_lane])
  else $error("ckd_wgt_out: sinr multiply of disabled layer %0d", sinr_lane);

  // reciprocal operands owed a result since the last flush, of the solves and the mean
  logic [2:0] recip_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_owed_q <= '0;
    end else if (flush_i) begin
      recip_owed_q <= '0;
    end else if (u_recip.en_i) begin
      recip_owed_q <= recip_owed_q + 3'(u_recip.valid_i) - 3'(recip_valid);
    end
  end

  recip_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_valid |-> recip_owed_q != '0)
  else $error("ckd_wgt_out: reciprocal result of an operand from before the last flush");

  exponent_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(WeightStep + MaxLayers) |->
      (e_q[0] <= 6'd44) && (e_q[1] <= 6'd44) && (e_q[2] <= 6'd44) && (e_q[3] <= 6'd44))
  else $error("ckd_wgt_out: weight exponent out of range");
`endif

endmodule
