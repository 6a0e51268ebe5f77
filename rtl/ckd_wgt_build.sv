module ckd_wgt_build
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type chan_rsp_t = ckd_pkg::chan_rsp_t,
    parameter type cov_rsp_t = ckd_pkg::cov_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  job_t                      job_i,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    // slope, sums and first are taken in the unit top
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_rsp_t                 chan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cov_rsp_t                  cov_i,
    input  tag_t                      tag_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output matrix_t                   out_o,
    output logic                      h_valid_o,
    output logic      [          1:0] h_row_o,
    output cplx16_t   [MaxLayers-1:0] h_o,
    output logic                      busy_o
);

  // only the fields of this stage are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = built_lanes(job_i, Cfg.NumAntennas, Cfg.NumLayers);

  localparam int unsigned Entries = Size + OffEntries;
  localparam int unsigned ScaleStep = 0;
  localparam int unsigned ProductLatency = 2;
  localparam int unsigned ProductStep = ScaleStep + Size;
  localparam int unsigned OffIssueStep = ProductStep + Size + 1;
  localparam int unsigned SumStep = ProductStep + ProductLatency + 1;
  localparam int unsigned OffSumStep = OffIssueStep + ProductLatency + 1;
  localparam int unsigned MaxStep = SumStep + Size;
  localparam int unsigned ExpStep = MaxStep + 1;
  localparam int unsigned NormStep = ExpStep + 1;
  localparam int unsigned DiagNormStep = NormStep + OffEntries;
  localparam int unsigned Steps = DiagNormStep + Size;
  localparam int unsigned StoreStep = ScaleStep + ProductLatency + Size;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned AWidth = 40;
  localparam int unsigned GainWidth = ScaleWidth + 1;
  localparam int unsigned CmulWidth = 16 + GainWidth + 1;
  localparam int unsigned ProductWidth = 33;
  localparam int unsigned HalfWidth = ProductWidth + 1;
  localparam int unsigned ShiftWidth = 7;
  localparam int unsigned MaxLeft = 30;
  localparam int unsigned LzcWidth = unsigned'($clog2(AWidth + 1));

  typedef struct packed {
    logic signed [AWidth-1:0] im;
    logic signed [AWidth-1:0] re;
  } c40_acc_t;

  typedef struct packed {
    logic signed [HalfWidth-1:0] im;
    logic signed [HalfWidth-1:0] re;
  } half_t;

  typedef struct packed {
    logic signed [GainWidth-1:0] im;
    logic signed [GainWidth-1:0] re;
  } gain_t;

  // lower triangle, diagonal first so that the exponent is known before the
  // first off-diagonal sum: (0,0) (1,1) (2,2) (3,3) (1,0) (2,0) (2,1) (3,0) (3,1) (3,2)
  localparam logic [Entries-1:0][1:0] RowOf = {
    2'd3, 2'd3, 2'd3, 2'd2, 2'd2, 2'd1, 2'd3, 2'd2, 2'd1, 2'd0
  };
  localparam logic [Entries-1:0][1:0] ColOf = {
    2'd2, 2'd1, 2'd0, 2'd1, 2'd0, 2'd0, 2'd3, 2'd2, 2'd1, 2'd0
  };

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  matrix_t ctx_q;
  cplx16_t [MaxAntennas-1:0] h_q[MaxLayers];
  logic [Size-1:0][DiagWidth-1:0] r_diag_q;
  c32_t [OffEntries-1:0] r_off_q;
  logic [ScaleWidth-1:0] scale_q;
  logic [Size-1:0][AWidth-1:0] diag_sum_q;
  c40_acc_t sum_q;
  half_t [1:0] half_q;
  logic [AWidth-1:0] largest_q;
  logic signed [NormWidth-1:0] t_q;
  logic [LzcWidth-1:0] leading;
  logic largest_zero;

  ckd_wgt_ctrl #(
      .Steps(Steps)
  ) u_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .load_o     (load),
      .run_o      (run),
      .step_o     (step),
      .busy_o     (busy_o)
  );

  // data scale g in UQ2.15, registered so that it does not feed the h multiply directly
  always_ff @(posedge clk_i) begin
    if (load) begin
      logic [33:0] scaled;
      scaled = (34'(job.dmrs_scale) * 34'd46341 + 34'd16384) >> 15;
      scale_q <= (scaled > 34'h1ffff) ? ScaleWidth'(17'h1ffff) : scaled[ScaleWidth-1:0];
    end
  end

  // capture the responses
  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int unsigned a = 0; a < Size; a++) begin
        r_diag_q[a] <= cov_i.diag[a];
      end
      for (int unsigned n = 0; n < OffEntries; n++) begin
        r_off_q[n].re <= cov_i.offdiag[n][31:0];
        r_off_q[n].im <= cov_i.offdiag[n][63:32];
      end
    end
  end

  // per layer lane, one complex multiplier first scales h by g in place,
  // antenna by antenna, then forms the entries of h times h^H
  logic [3:0] entry_issue;
  logic [3:0] entry_out;
  logic sum_valid;
  logic scale_issue;
  logic [1:0] antenna;
  logic scale_valid;
  logic [1:0] antenna_out;
  logic [MaxLayers-1:0][2*ProductWidth-1:0] product;

  assign scale_issue = run && (step < StepWidth'(ScaleStep + Size));
  assign antenna = 2'(step - StepWidth'(ScaleStep));
  assign scale_valid = run && (step >= StepWidth'(ScaleStep + ProductLatency)) &&
      (step < StepWidth'(ScaleStep + ProductLatency + Size));
  assign antenna_out = 2'(step - StepWidth'(ScaleStep + ProductLatency));

  // diagonal entries on steps 4 to 7 and off-diagonal ones on 9 to 14, so
  // that each off-diagonal sum is scaled on the step after it is formed
  always_comb begin
    entry_issue = 4'(Entries - 1);
    if (step >= StepWidth'(ProductStep) && step < StepWidth'(ProductStep + Size)) begin
      entry_issue = 4'(step - StepWidth'(ProductStep));
    end else if (step >= StepWidth'(OffIssueStep) &&
                 step < StepWidth'(OffIssueStep + OffEntries)) begin
      entry_issue = 4'(step - StepWidth'(OffIssueStep - Size));
    end
  end

  always_comb begin
    entry_out = 4'(Entries - 1);
    sum_valid = 1'b0;
    if (step >= StepWidth'(SumStep) && step < StepWidth'(SumStep + Size)) begin
      entry_out = 4'(step - StepWidth'(SumStep));
      sum_valid = run;
    end else if (step >= StepWidth'(OffSumStep) && step < StepWidth'(OffSumStep + OffEntries)) begin
      entry_out = 4'(step - StepWidth'(OffSumStep - Size));
      sum_valid = run;
    end
  end

  for (genvar l = 0; l < MaxLayers; l++) begin : g_lane
    cplx16_t operand_a;
    gain_t operand_b;
    logic signed [CmulWidth-1:0] cmul_re;
    logic signed [CmulWidth-1:0] cmul_im;
    logic signed [15:0] scaled_re;
    logic signed [15:0] scaled_im;

    always_comb begin
      if (scale_issue) begin
        operand_a = h_q[l][antenna];
        operand_b.re = GainWidth'({1'b0, scale_q});
        operand_b.im = '0;
      end else begin
        operand_a = h_q[l][RowOf[entry_issue]];
        operand_b.re = GainWidth'(h_q[l][ColOf[entry_issue]].i);
        operand_b.im = GainWidth'(h_q[l][ColOf[entry_issue]].q);
      end
    end

    // a conj(b) from three products, each a short pre-add and one multiply:
    // k1 = b_re (a_re + a_im), k2 = a_re (-b_im - b_re), k3 = a_im (b_re - b_im),
    // re = k1 - k3, im = k1 + k2, exact in CmulWidth bits
    logic enable;
    logic signed [16:0] a_sum;
    logic signed [GainWidth:0] b_negated_sum;
    logic signed [GainWidth:0] b_difference;
    logic signed [CmulWidth-1:0] k1_q;
    logic signed [CmulWidth-1:0] k2_q;
    logic signed [CmulWidth-1:0] k3_q;

    assign enable = run && job.layer_enable[l];
    assign a_sum = 17'(operand_a.i) + 17'(operand_a.q);
    assign b_negated_sum = -(GainWidth + 1)'(operand_b.im) - (GainWidth + 1)'(operand_b.re);
    assign b_difference = (GainWidth + 1)'(operand_b.re) - (GainWidth + 1)'(operand_b.im);

    always_ff @(posedge clk_i) begin
      if (enable) begin
        k1_q <= CmulWidth'(operand_b.re) * CmulWidth'(a_sum);
        k2_q <= CmulWidth'(operand_a.i) * CmulWidth'(b_negated_sum);
        k3_q <= CmulWidth'(operand_a.q) * CmulWidth'(b_difference);
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable) begin
        cmul_re <= CmulWidth'(k1_q - k3_q);
        cmul_im <= CmulWidth'(k1_q + k2_q);
      end
    end

    assign product[l] = {ProductWidth'(cmul_im), ProductWidth'(cmul_re)};

    ckd_wgt_shift #(
        .InWidth   (CmulWidth),
        .OutWidth  (16),
        .ShiftWidth(6),
        .MaxLeft   (0)
    ) u_round_re (
        .value_i(cmul_re),
        .shift_i(6'sd15),
        .value_o(scaled_re)
    );

    ckd_wgt_shift #(
        .InWidth   (CmulWidth),
        .OutWidth  (16),
        .ShiftWidth(6),
        .MaxLeft   (0)
    ) u_round_im (
        .value_i(cmul_im),
        .shift_i(6'sd15),
        .value_o(scaled_im)
    );

    always_ff @(posedge clk_i) begin
      if (load) begin
        for (int unsigned a = 0; a < MaxAntennas; a++) begin
          h_q[l][a] <= (job.layer_enable[l] && job.antenna_enable[a]) ? chan_i.h[l][a] : '0;
        end
      end else if (scale_valid && job.layer_enable[l] && job.antenna_enable[antenna_out]) begin
        h_q[l][antenna_out].i <= scaled_re;
        h_q[l][antenna_out].q <= scaled_im;
      end
    end
  end

  // disabled layer lanes are cut at the adder inputs
  logic [MaxLayers-1:0][2*ProductWidth-1:0] product_masked;

  always_comb begin
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      product_masked[l] = job.layer_enable[l] ? product[l] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run) begin
      half_q[0].re <= HalfWidth'($signed(
          product_masked[0][ProductWidth-1:0]
      )) + HalfWidth'($signed(
          product_masked[1][ProductWidth-1:0]
      ));
      half_q[0].im <= HalfWidth'($signed(
          product_masked[0][2*ProductWidth-1:ProductWidth]
      )) + HalfWidth'($signed(
          product_masked[1][2*ProductWidth-1:ProductWidth]
      ));
      half_q[1].re <= HalfWidth'($signed(
          product_masked[2][ProductWidth-1:0]
      )) + HalfWidth'($signed(
          product_masked[3][ProductWidth-1:0]
      ));
      half_q[1].im <= HalfWidth'($signed(
          product_masked[2][2*ProductWidth-1:ProductWidth]
      )) + HalfWidth'($signed(
          product_masked[3][2*ProductWidth-1:ProductWidth]
      ));
    end
  end

  // plus 64 R of the used antennas
  logic signed [DiagWidth-1:0] r_re;
  logic signed [DiagWidth-1:0] r_im;
  logic [1:0] row_out;
  logic [1:0] col_out;

  assign row_out = RowOf[entry_out];
  assign col_out = ColOf[entry_out];

  always_comb begin
    r_re = '0;
    r_im = '0;
    if (job.antenna_enable[row_out] && job.antenna_enable[col_out]) begin
      if (row_out == col_out) begin
        r_re = r_diag_q[row_out];
      end else begin
        r_re = r_off_q[off_index(row_out, col_out)].re;
        r_im = -r_off_q[off_index(row_out, col_out)].im;
      end
    end
  end

  // a diagonal sum waits for the exponent, an off-diagonal one is scaled next
  always_ff @(posedge clk_i) begin
    if (sum_valid) begin
      if (row_out == col_out) begin
        diag_sum_q[row_out] <= AWidth'(half_q[0].re) + AWidth'(half_q[1].re) +
            (AWidth'(r_re) <<< 6);
      end else begin
        sum_q.re <= AWidth'(half_q[0].re) + AWidth'(half_q[1].re) + (AWidth'(r_re) <<< 6);
        sum_q.im <= AWidth'(half_q[0].im) + AWidth'(half_q[1].im) + (AWidth'(r_im) <<< 6);
      end
    end
  end

  // normalisation exponent from the largest diagonal
  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(MaxStep)) begin
      logic [AWidth-1:0] upper;
      logic [AWidth-1:0] lower;
      upper = (diag_sum_q[0] > diag_sum_q[1]) ? diag_sum_q[0] : diag_sum_q[1];
      lower = (diag_sum_q[2] > diag_sum_q[3]) ? diag_sum_q[2] : diag_sum_q[3];
      largest_q <= (upper > lower) ? upper : lower;
    end
  end

  ckd_lzc #(
      .Width(AWidth)
  ) u_lzc (
      .value_i(largest_q),
      .count_o(leading),
      .zero_o (largest_zero)
  );

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(ExpStep)) begin
      t_q <= largest_zero ? -NormWidth'(15) :
          $signed(NormWidth'(AWidth) - NormWidth'(leading) - NormWidth'(29)) >>> 1;
    end
  end

  // lower triangle of A scaled by 2^-2t, one entry per step, the
  // off-diagonal entries first
  logic [3:0] norm_entry;
  logic norm_valid;
  c40_acc_t norm_in;
  logic [DiagWidth-1:0] norm_re;
  logic [DiagWidth-1:0] norm_im;

  always_comb begin
    norm_entry = 4'(step - StepWidth'(NormStep - Size));
    norm_in = sum_q;
    if (step >= StepWidth'(DiagNormStep)) begin
      norm_entry = 4'(step - StepWidth'(DiagNormStep));
      norm_in.re = diag_sum_q[norm_entry[1:0]];
      norm_in.im = '0;
    end
  end

  assign norm_valid = run && (step >= StepWidth'(NormStep));

  ckd_wgt_shift #(
      .InWidth   (AWidth),
      .OutWidth  (DiagWidth),
      .ShiftWidth(ShiftWidth),
      .MaxLeft   (MaxLeft)
  ) u_norm_re (
      .value_i(norm_in.re),
      .shift_i(ShiftWidth'(t_q) <<< 1),
      .value_o(norm_re)
  );

  ckd_wgt_shift #(
      .InWidth   (AWidth),
      .OutWidth  (DiagWidth),
      .ShiftWidth(ShiftWidth),
      .MaxLeft   (MaxLeft)
  ) u_norm_im (
      .value_i(norm_in.im),
      .shift_i(ShiftWidth'(t_q) <<< 1),
      .value_o(norm_im)
  );

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_q.pass.tag <= tag_i;
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        ctx_q.pass.cfo[l] <= job.layer_enable[l] ? chan_i.cfo[l] : '0;
      end
    end else if (norm_valid) begin
      ctx_q.pass.t <= t_q;
      if (RowOf[norm_entry] == ColOf[norm_entry]) begin
        ctx_q.diag[RowOf[norm_entry]] <= norm_re;
      end else begin
        ctx_q.off[off_index(RowOf[norm_entry], ColOf[norm_entry])].re <= norm_re;
        ctx_q.off[off_index(RowOf[norm_entry], ColOf[norm_entry])].im <= norm_im;
      end
    end
  end

  assign out_o = ctx_q;

  // h goes to the channel buffer one antenna row per step, since only the
  // forward substitution reads it
  assign h_valid_o = run && (step >= StepWidth'(StoreStep)) && (step < StepWidth'(StoreStep + Size));
  assign h_row_o = 2'(step - StepWidth'(StoreStep));

  always_comb begin
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      h_o[l] = h_q[l][h_row_o];
    end
  end

`ifndef SYNTHESIS
  disabled_layer_contributes_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run |-> (product_masked[0] == '0 || job.layer_enable[0]) &&
            (product_masked[1] == '0 || job.layer_enable[1]) &&
            (product_masked[2] == '0 || job.layer_enable[2]) &&
            (product_masked[3] == '0 || job.layer_enable[3]))
  else $error("ckd_wgt_build: a disabled layer reached the sum");

  // the flush cycle may already carry the next job's enables
  disabled_antenna_contributes_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    sum_valid &&
    !(job.antenna_enable[row_out] && job.antenna_enable[col_out]) |->
      half_q[0] == '0 && half_q[1] == '0 && r_re == '0 && r_im == '0)
  else $error("ckd_wgt_build: a disabled antenna reached the sum");

  diagonal_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(MaxStep) |->
      !diag_sum_q[0][AWidth-1] && !diag_sum_q[1][AWidth-1] && !diag_sum_q[2][AWidth-1] &&
      !diag_sum_q[3][AWidth-1])
  else $error("ckd_wgt_build: negative diagonal");

  exponent_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    norm_valid |-> t_q >= -NormWidth'(15) && t_q <= NormWidth'(4))
  else $error("ckd_wgt_build: normalisation exponent out of range");

  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> $stable(
      out_o
  ))
  else $error("ckd_wgt_build: result changed before it was taken");

  // A disabled layer's multiplier holds. A disabled lane's operand keeps its
  // value or is cleared, and never takes that lane's channel value.
  for (genvar l = 0; l < MaxLayers; l++) begin : g_held
    logic signed [CmulWidth-1:0] k1_past_q;
    logic signed [CmulWidth-1:0] k2_past_q;
    logic signed [CmulWidth-1:0] k3_past_q;
    cplx16_t [MaxAntennas-1:0] h_past_q;
    logic layer_held_q;
    logic [MaxAntennas-1:0] lane_held_q;

    always_ff @(posedge clk_i) begin
      k1_past_q <= g_lane[l].k1_q;
      k2_past_q <= g_lane[l].k2_q;
      k3_past_q <= g_lane[l].k3_q;
      h_past_q <= h_q[l];
      layer_held_q <= rst_ni && !job.layer_enable[l];
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        lane_held_q[a] <= rst_ni && !(job.layer_enable[l] && job.antenna_enable[a]);
      end
    end

    layer_multiplier_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_held_q |-> g_lane[l].k1_q == k1_past_q && g_lane[l].k2_q == k2_past_q &&
        g_lane[l].k3_q == k3_past_q)
    else $error("ckd_wgt_build: multiplier of disabled layer %0d moved", l);

    for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
      lane_operand_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_held_q[a] |-> h_q[l][a] == h_past_q[a] || h_q[l][a] == '0)
      else $error("ckd_wgt_build: disabled lane %0d/%0d loaded a channel value", l, a);
    end
  end
`endif

endmodule
