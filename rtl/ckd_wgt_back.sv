module ckd_wgt_back
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   flush_i,
    // only the fields of this stage are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t   job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   in_valid_i,
    output logic   in_ready_o,
    input  solve_t in_i,
    output logic   out_valid_o,
    input  logic   out_ready_i,
    output solve_t out_o,
    output logic   busy_o
);

  localparam int unsigned Ops = 6;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned CmulLatency = 4;
  localparam int unsigned DiagDone = MulLatency;
  localparam int unsigned FirstRowStep = DiagDone + 1;
  localparam int unsigned PowerStep = MulLatency;
  localparam int unsigned QuotientStep = PowerStep + 1;
  localparam int unsigned TermIssue = QuotientStep + 1;
  localparam int unsigned TermDone = TermIssue + MulLatency;
  localparam int unsigned BetaStep = TermDone + Size;
  localparam int unsigned Steps = 23;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned AccWidth = 64;
  localparam int unsigned DiagProductWidth = ZWidth + RecipWidth + 1;
  localparam int unsigned OffProductWidth = XWidth + LWidth + 1;
  localparam int unsigned PowerWidth = 2 * ZWidth + 1;
  localparam int unsigned QuotientWidth = 26;
  localparam int unsigned TermWidth = QuotientWidth + RecipWidth + 1;
  localparam int unsigned BetaAccWidth = 30;
  localparam int unsigned ShiftWidth = 7;

  // xq_i -= rnd(conj(Lq_ki) xq_k, f_i), from the last row up
  localparam logic [Ops-1:0][1:0] OpRow = {2'd0, 2'd0, 2'd1, 2'd0, 2'd1, 2'd2};
  localparam logic [Ops-1:0][1:0] OpCol = {2'd1, 2'd2, 2'd2, 2'd3, 2'd3, 2'd3};
  localparam logic [Ops-1:0][4:0] OpStep = {5'd17, 5'd12, 5'd11, 5'd7, 5'd6, 5'd5};
  localparam logic [Ops-1:0] OpLast = 6'b101001;

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  solve_t ctx_q;
  c40_t [MaxAntennas-1:0] xq_q[MaxLayers];
  logic [BetaWidth-1:0] beta_q[MaxLayers];
  logic issue;
  logic round;
  logic accumulate;
  logic [2:0] op_issue;
  logic [2:0] op_round;
  logic [2:0] op_accumulate;
  logic diag_issue;
  logic [1:0] diag_row;
  logic [1:0] diag_row_out;
  logic [1:0] quotient_row;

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

  // schedule decode
  always_comb begin
    issue = 1'b0;
    round = 1'b0;
    accumulate = 1'b0;
    op_issue = '0;
    op_round = '0;
    op_accumulate = '0;
    for (int unsigned n = 0; n < Ops; n++) begin
      if (step == StepWidth'(OpStep[n])) begin
        issue = run;
        op_issue = 3'(n);
      end
      if (step == StepWidth'(int'(OpStep[n]) + CmulLatency)) begin
        round = run;
        op_round = 3'(n);
      end
      if (step == StepWidth'(int'(OpStep[n]) + CmulLatency + 1)) begin
        accumulate = run;
        op_accumulate = 3'(n);
      end
    end
  end

  // diagonal terms issue rows 3 down to 0, powers rows 0 up to 3
  assign diag_issue = run && (step < StepWidth'(Size));
  assign diag_row = 2'd3 - step[1:0];
  assign diag_row_out = 2'd3 - 2'(step - StepWidth'(DiagDone));
  assign quotient_row = 2'(step - StepWidth'(QuotientStep));

  // shift amounts of each pivot, taken off the rounding paths
  logic [Size-1:0][PivotExpWidth-1:0] row_shift_q;
  logic [Size-1:0][ShiftWidth-1:0] diag_shift_q;
  logic [Size-1:0][ShiftWidth-1:0] power_shift_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_q <= in_i;
      for (int unsigned k = 0; k < Size; k++) begin
        row_shift_q[k]   <= row_shift(in_i.b[k]);
        diag_shift_q[k]  <= ShiftWidth'(in_i.b[k]) - ShiftWidth'(1);
        power_shift_q[k] <= ShiftWidth'(in_i.b[k]) - ShiftWidth'(7);
      end
    end
  end

  for (genvar l = 0; l < MaxLayers; l++) begin : g_lane
    logic enable;
    logic signed [AccWidth-1:0] acc_re_q[Size];
    logic signed [AccWidth-1:0] acc_im_q[Size];
    logic signed [DiagProductWidth-1:0] diag_re;
    logic signed [DiagProductWidth-1:0] diag_im;
    logic signed [AccWidth-1:0] scaled_re;
    logic signed [AccWidth-1:0] scaled_im;
    logic signed [OffProductWidth-1:0] product_re;
    logic signed [OffProductWidth-1:0] product_im;
    logic signed [AccWidth-1:0] rounded_re;
    logic signed [AccWidth-1:0] rounded_im;
    logic signed [AccWidth-1:0] rounded_re_q;
    logic signed [AccWidth-1:0] rounded_im_q;
    logic signed [AccWidth-1:0] next_re;
    logic signed [AccWidth-1:0] next_im;
    logic signed [XWidth-1:0] sat_re;
    logic signed [XWidth-1:0] sat_im;
    logic signed [2*ZWidth-1:0] square_re;
    logic signed [2*ZWidth-1:0] square_im;
    logic signed [PowerWidth-1:0] power_q;
    logic signed [QuotientWidth-1:0] quotient;
    logic signed [QuotientWidth-1:0] quotient_q;
    logic signed [TermWidth-1:0] term;
    logic signed [TermWidth-1:0] term_rounded;
    logic [BetaAccWidth-1:0] beta_acc_q;
    c40_t xq_issue;
    c24_t lq_issue;
    c26_t zq_diag;
    c26_t zq_power;
    logic [PivotExpWidth-1:0] f_shift;
    logic signed [ShiftWidth-1:0] diag_shift;
    logic signed [ShiftWidth-1:0] power_shift;
    logic accumulate_row0;

    assign enable  = job_i.layer_enable[l];

    // zq_i Y_i scaled by 2^-(b_i - 1)
    assign zq_diag = ctx_q.zq[diag_row][l];

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(RecipWidth + 1)
    ) u_diag_re (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(diag_issue && enable),
        .a_i    (zq_diag.re),
        .b_i    ({1'b0, ctx_q.y[diag_row]}),
        .p_o    (diag_re)
    );

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(RecipWidth + 1)
    ) u_diag_im (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(diag_issue && enable),
        .a_i    (zq_diag.im),
        .b_i    ({1'b0, ctx_q.y[diag_row]}),
        .p_o    (diag_im)
    );

    assign diag_shift = diag_shift_q[diag_row_out];

    ckd_wgt_shift #(
        .InWidth   (DiagProductWidth),
        .OutWidth  (AccWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (1)
    ) u_diag_shift_re (
        .value_i(diag_re),
        .shift_i(diag_shift),
        .value_o(scaled_re)
    );

    ckd_wgt_shift #(
        .InWidth   (DiagProductWidth),
        .OutWidth  (AccWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (1)
    ) u_diag_shift_im (
        .value_i(diag_im),
        .shift_i(diag_shift),
        .value_o(scaled_im)
    );

    // off-diagonal terms
    assign xq_issue = xq_q[l][OpCol[op_issue]];
    assign lq_issue = ctx_q.lq[off_index(OpCol[op_issue], OpRow[op_issue])];
    assign f_shift  = row_shift_q[OpRow[op_round]];

    ckd_wgt_cmul_wide #(
        .AWidth(XWidth),
        .BWidth(LWidth),
        .Conj  (1'b1)
    ) u_cmul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(issue && enable),
        .a_re_i (xq_issue.re),
        .a_im_i (xq_issue.im),
        .b_re_i (lq_issue.re),
        .b_im_i (lq_issue.im),
        .re_o   (product_re),
        .im_o   (product_im)
    );

    ckd_wgt_shift #(
        .InWidth   (OffProductWidth),
        .OutWidth  (AccWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_round_re (
        .value_i(product_re),
        .shift_i({1'b0, f_shift}),
        .value_o(rounded_re)
    );

    ckd_wgt_shift #(
        .InWidth   (OffProductWidth),
        .OutWidth  (AccWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_round_im (
        .value_i(product_im),
        .shift_i({1'b0, f_shift}),
        .value_o(rounded_im)
    );

    assign accumulate_row0 = run && (step == StepWidth'(FirstRowStep));
    assign next_re = accumulate_row0 ? acc_re_q[3] : acc_re_q[OpRow[op_accumulate]] - rounded_re_q;
    assign next_im = accumulate_row0 ? acc_im_q[3] : acc_im_q[OpRow[op_accumulate]] - rounded_im_q;

    ckd_wgt_shift #(
        .InWidth   (AccWidth),
        .OutWidth  (XWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_sat_re (
        .value_i(next_re),
        .shift_i('0),
        .value_o(sat_re)
    );

    ckd_wgt_shift #(
        .InWidth   (AccWidth),
        .OutWidth  (XWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_sat_im (
        .value_i(next_im),
        .shift_i('0),
        .value_o(sat_im)
    );

    always_ff @(posedge clk_i) begin
      if (run && enable) begin
        if (step >= StepWidth'(DiagDone) && step < StepWidth'(DiagDone + Size)) begin
          acc_re_q[diag_row_out] <= scaled_re;
          acc_im_q[diag_row_out] <= scaled_im;
        end
        if (round) begin
          rounded_re_q <= rounded_re;
          rounded_im_q <= rounded_im;
        end
        if (accumulate) begin
          acc_re_q[OpRow[op_accumulate]] <= next_re;
          acc_im_q[OpRow[op_accumulate]] <= next_im;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        xq_q[l] <= '0;
      end else if (run && enable) begin
        if (accumulate_row0) begin
          xq_q[l][3].re <= sat_re;
          xq_q[l][3].im <= sat_im;
        end else if (accumulate && OpLast[op_accumulate]) begin
          xq_q[l][OpRow[op_accumulate]].re <= sat_re;
          xq_q[l][OpRow[op_accumulate]].im <= sat_im;
        end
      end
    end

    // bias, sum of rnd(shr(|zq_i|^2, b_i - 7) Y_i, 30)
    assign zq_power = ctx_q.zq[step[1:0]][l];

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(ZWidth)
    ) u_square_re (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(diag_issue && enable),
        .a_i    (zq_power.re),
        .b_i    (zq_power.re),
        .p_o    (square_re)
    );

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(ZWidth)
    ) u_square_im (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(diag_issue && enable),
        .a_i    (zq_power.im),
        .b_i    (zq_power.im),
        .p_o    (square_im)
    );

    assign power_shift = power_shift_q[quotient_row];

    // a quotient past 2^25 already clamps beta, so saturating it changes nothing
    ckd_wgt_shift #(
        .InWidth   (PowerWidth),
        .OutWidth  (QuotientWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (7)
    ) u_quotient (
        .value_i(power_q),
        .shift_i(power_shift),
        .value_o(quotient)
    );

    ckd_wgt_mul #(
        .AWidth(QuotientWidth),
        .BWidth(RecipWidth + 1)
    ) u_term (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(flush_i),
        .valid_i(run && enable && step >= StepWidth'(TermIssue) &&
                 step < StepWidth'(TermIssue + Size)),
        .a_i(quotient_q),
        .b_i({1'b0, ctx_q.y[2'(step-StepWidth'(TermIssue))]}),
        .p_o(term)
    );

    assign term_rounded = (term + TermWidth'(1 << 29)) >>> 30;

    always_ff @(posedge clk_i) begin
      if (load) begin
        beta_acc_q <= '0;
      end else if (run && enable) begin
        if (step >= StepWidth'(PowerStep) && step < StepWidth'(PowerStep + Size)) begin
          power_q <= PowerWidth'(square_re) + PowerWidth'(square_im);
        end
        if (step >= StepWidth'(QuotientStep) && step < StepWidth'(QuotientStep + Size)) begin
          quotient_q <= quotient;
        end
        if (step >= StepWidth'(TermDone) && step < StepWidth'(TermDone + Size)) begin
          beta_acc_q <= beta_acc_q + BetaAccWidth'(term_rounded);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        beta_q[l] <= '0;
      end else if (run && enable && step == StepWidth'(BetaStep)) begin
        beta_q[l] <= (beta_acc_q > BetaAccWidth'(24'hff_ffff)) ? 24'hff_ffff :
            beta_acc_q[BetaWidth-1:0];
      end
    end

`ifndef SYNTHESIS
    term_not_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run && enable && step >= StepWidth'(TermDone) && step < StepWidth'(TermDone + Size) |->
        !term_rounded[TermWidth-1])
    else $error("ckd_wgt_back: negative bias term");
`endif
  end

  always_comb begin
    out_o = ctx_q;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        out_o.xq[a][l] = xq_q[l][a];
      end
    end
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      out_o.beta[l] = beta_q[l];
    end
  end

`ifndef SYNTHESIS
  schedule_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    BetaStep < Steps && int'(OpStep[Ops-1]) + CmulLatency + 1 < Steps)
  else $error("ckd_wgt_back: schedule longer than the stage");
`endif

endmodule
