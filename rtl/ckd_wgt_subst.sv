module ckd_wgt_subst
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // only the fields of this stage are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic in_valid_i,
    output logic in_ready_o,
    input factor_t in_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output result_t out_o,
    output logic h_read_o,
    output logic [1:0] h_row_o,
    input cplx16_t [MaxLayers-1:0] h_i,
    output logic busy_o
);

  localparam int unsigned Steps = 27;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps));
  localparam int unsigned Ops = 12;
  localparam int unsigned OpWidth = 4;
  localparam int unsigned MulLatency = 2;
  localparam int unsigned CmulLatency = MulLatency + 1;
  localparam int unsigned OpStages = CmulLatency + 1;
  localparam int unsigned HLatency = 2;
  localparam int unsigned FirstRowStep = Size - 1;
  localparam int unsigned DiagDone = MulLatency;
  localparam int unsigned LastRowStep = DiagDone + 1;
  localparam int unsigned SquareStep = Size;
  localparam int unsigned PowerStep = SquareStep + MulLatency;
  localparam int unsigned QuotientStep = PowerStep + 1;
  localparam int unsigned TermIssue = QuotientStep + 1;
  localparam int unsigned TermDone = TermIssue + MulLatency;
  localparam int unsigned BetaStep = TermDone + Size;
  localparam int unsigned ForwardWidth = 48;
  localparam int unsigned BackWidth = 64;
  localparam int unsigned OperandWidth = XWidth;
  localparam int unsigned ProductWidth = OperandWidth + LWidth + 1;
  localparam int unsigned PairWidth = ZWidth + RecipWidth + 1;
  localparam int unsigned PowerWidth = 2 * ZWidth + 1;
  localparam int unsigned QuotientWidth = 26;
  localparam int unsigned BetaAccWidth = 30;
  localparam int unsigned ShiftWidth = 7;

  // one schedule for both substitutions; the forward one of the newer solve
  // and the back one of the older solve share each lane's complex multiplier
  //   forward: zq_i -= rnd(Lq_ik zq_k, f_k)
  //   back:    xq_i -= rnd(conj(Lq_ki) xq_k, f_i)
  localparam logic [Ops-1:0][4:0] OpStep = {
    5'd19, 5'd14, 5'd13, 5'd9, 5'd8, 5'd7, 5'd16, 5'd11, 5'd10, 5'd6, 5'd5, 5'd4
  };
  localparam logic [Ops-1:0] OpBack = 12'b1111_1100_0000;
  localparam logic [Ops-1:0][1:0] OpRow = {
    2'd0, 2'd0, 2'd1, 2'd0, 2'd1, 2'd2, 2'd3, 2'd3, 2'd2, 2'd3, 2'd2, 2'd1
  };
  localparam logic [Ops-1:0][1:0] OpCol = {
    2'd1, 2'd2, 2'd2, 2'd3, 2'd3, 2'd3, 2'd2, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0
  };
  localparam logic [Ops-1:0] OpLast = 12'b1010_0110_1001;

  typedef struct packed {
    logic valid;
    logic back;
    logic [1:0] row;
    logic [1:0] col;
    logic last;
  } op_t;

  logic [StepWidth-1:0] step_q;
  logic forward_full_q;
  logic back_full_q;
  logic running;
  logic frame_end;
  logic wait_input;
  logic frame_go;
  logic advance;
  logic run_forward;
  logic run_back;
  factor_t forward_q;
  pass_t back_pass_q;
  c24_t [OffEntries-1:0] back_lq_q;
  logic [Size-1:0][RecipWidth-1:0] back_y_q;
  c26_t [MaxAntennas-1:0][MaxLayers-1:0] back_zq_q;
  c26_t [MaxAntennas-1:0] zq_q[MaxLayers];
  c40_t [MaxAntennas-1:0] xq_q[MaxLayers];
  logic [BetaWidth-1:0] beta_q[MaxLayers];
  op_t issue;
  logic [OpWidth-1:0] issue_count;
  op_t [OpStages-1:0] op_q;
  // the round stage needs no last flag and the accumulate stage no column
  /* verilator lint_off UNUSEDSIGNAL */
  op_t round;
  op_t accumulate;
  /* verilator lint_on UNUSEDSIGNAL */

  // frame control: both solves move on together once the older one is taken.
  // A frame also waits at its end for the next solve unless the newer one is
  // the last of the job, so a frame never starts without a forward solve
  // while the stages in front run a little slower than the frame.
  assign running = forward_full_q || back_full_q;
  assign frame_end = running && (step_q == StepWidth'(Steps - 1));
  assign wait_input = forward_full_q && !in_valid_i &&
      !(forward_q.pass.tag.last_prb && forward_q.pass.tag.last_segment);
  assign frame_go = frame_end && !wait_input;
  assign advance = !running || (frame_go && (!back_full_q || out_ready_i));
  assign in_ready_o = advance;
  assign out_valid_o = back_full_q && frame_go;
  assign run_forward = forward_full_q && !frame_end;
  assign run_back = back_full_q && !frame_end;
  assign busy_o = running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      forward_full_q <= 1'b0;
      back_full_q <= 1'b0;
    end else if (flush_i) begin
      step_q <= '0;
      forward_full_q <= 1'b0;
      back_full_q <= 1'b0;
    end else if (advance) begin
      step_q <= '0;
      forward_full_q <= in_valid_i;
      back_full_q <= forward_full_q;
    end else if (running && !frame_end) begin
      step_q <= step_q + 1'b1;
    end
  end

  // op decode, then the op moves down with its products
  always_comb begin
    issue = '0;
    issue_count = '0;
    for (int unsigned n = 0; n < Ops; n++) begin
      if (step_q == StepWidth'(OpStep[n]) && (OpBack[n] ? run_back : run_forward)) begin
        issue_count = issue_count + 1'b1;
        issue.valid = 1'b1;
        issue.back  = OpBack[n];
        issue.row   = OpRow[n];
        issue.col   = OpCol[n];
        issue.last  = OpLast[n];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else if (flush_i) begin
      op_q <= '0;
    end else begin
      op_q <= {op_q[OpStages-2:0], issue};
    end
  end

  assign round = op_q[CmulLatency-1];
  assign accumulate = op_q[CmulLatency];

  // h of the forward solve, one antenna row per step from the channel buffer
  logic signed [ShiftWidth-1:0] up_shift;
  logic h_read_q;
  logic h_load;
  logic [1:0] h_load_row;
  cplx16_t [MaxLayers-1:0] h_q;

  assign h_read_o = run_forward && (step_q < StepWidth'(Size));
  assign h_row_o = step_q[1:0];
  assign h_load = run_forward && (step_q >= StepWidth'(HLatency)) &&
      (step_q < StepWidth'(HLatency + Size));
  assign h_load_row = 2'(step_q - StepWidth'(HLatency));
  assign up_shift = ShiftWidth'(8) - ShiftWidth'(forward_q.pass.t);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_read_q <= 1'b0;
    end else begin
      h_read_q <= h_read_o && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h_read_q) begin
      h_q <= h_i;
    end
  end

  // shift amounts of each pivot
  logic [Size-1:0][PivotExpWidth-1:0] forward_shift_q;
  logic [Size-1:0][PivotExpWidth-1:0] back_shift_q;
  logic [Size-1:0][ShiftWidth-1:0] diag_shift_q;
  logic [Size-1:0][ShiftWidth-1:0] power_shift_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      forward_q <= in_i;
      back_pass_q <= forward_q.pass;
      back_lq_q <= forward_q.lq;
      back_y_q <= forward_q.y;
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        for (int unsigned l = 0; l < MaxLayers; l++) begin
          back_zq_q[a][l] <= zq_q[l][a];
        end
      end
      for (int unsigned k = 0; k < Size; k++) begin
        forward_shift_q[k] <= row_shift(in_i.b[k]);
        back_shift_q[k] <= forward_shift_q[k];
        diag_shift_q[k] <= ShiftWidth'(forward_q.b[k]) - ShiftWidth'(1);
        power_shift_q[k] <= ShiftWidth'(forward_q.b[k]) - ShiftWidth'(7);
      end
    end
  end

  // back substitution: diagonal terms rows 3 down to 0, then the powers of the bias
  logic diag_issue;
  logic square_issue;
  logic term_issue;
  logic [1:0] diag_row;
  logic [1:0] diag_row_out;
  logic [1:0] square_row;
  logic [1:0] quotient_row;
  logic [1:0] term_row;

  assign diag_issue = run_back && (step_q < StepWidth'(Size));
  assign square_issue = run_back && (step_q >= StepWidth'(SquareStep)) &&
      (step_q < StepWidth'(SquareStep + Size));
  assign term_issue = run_back && (step_q >= StepWidth'(TermIssue)) &&
      (step_q < StepWidth'(TermIssue + Size));
  assign diag_row = 2'd3 - step_q[1:0];
  assign diag_row_out = 2'd3 - 2'(step_q - StepWidth'(DiagDone));
  assign square_row = 2'(step_q - StepWidth'(SquareStep));
  assign quotient_row = 2'(step_q - StepWidth'(QuotientStep));
  assign term_row = 2'(step_q - StepWidth'(TermIssue));

  for (genvar l = 0; l < MaxLayers; l++) begin : g_lane
    logic enable;
    logic signed [ForwardWidth-1:0] forward_acc_re_q[Size];
    logic signed [ForwardWidth-1:0] forward_acc_im_q[Size];
    logic signed [BackWidth-1:0] back_acc_re_q[Size];
    logic signed [BackWidth-1:0] back_acc_im_q[Size];
    logic signed [OperandWidth-1:0] operand_re;
    logic signed [OperandWidth-1:0] operand_im;
    c24_t lq;
    logic signed [ProductWidth-1:0] product_re;
    logic signed [ProductWidth-1:0] product_im;
    logic [PivotExpWidth-1:0] f_shift;
    logic signed [BackWidth-1:0] rounded_re;
    logic signed [BackWidth-1:0] rounded_im;
    logic signed [BackWidth-1:0] rounded_re_q;
    logic signed [BackWidth-1:0] rounded_im_q;
    logic signed [ForwardWidth-1:0] forward_next_re;
    logic signed [ForwardWidth-1:0] forward_next_im;
    logic signed [BackWidth-1:0] back_next_re;
    logic signed [BackWidth-1:0] back_next_im;
    logic signed [ZWidth-1:0] zq_re;
    logic signed [ZWidth-1:0] zq_im;
    logic signed [XWidth-1:0] xq_re;
    logic signed [XWidth-1:0] xq_im;
    logic zq_first;
    logic xq_first;

    assign enable = job_i.layer_enable[l];

    // operands of the shared complex multiplier
    always_comb begin
      if (issue.back) begin
        operand_re = xq_q[l][issue.col].re;
        operand_im = xq_q[l][issue.col].im;
        lq = back_lq_q[off_index(issue.col, issue.row)];
      end else begin
        operand_re = OperandWidth'(zq_q[l][issue.col].re);
        operand_im = OperandWidth'(zq_q[l][issue.col].im);
        lq = forward_q.lq[off_index(issue.row, issue.col)];
      end
    end

    ckd_wgt_cmul_wide #(
        .AWidth   (OperandWidth),
        .BWidth   (LWidth),
        .MulStages(MulLatency)
    ) u_cmul (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .flush_i (flush_i),
        .valid_i (issue.valid && enable),
        .enable_i(enable),
        .conj_i  (issue.back),
        .a_re_i  (operand_re),
        .a_im_i  (operand_im),
        .b_re_i  (lq.re),
        .b_im_i  (lq.im),
        .re_o    (product_re),
        .im_o    (product_im)
    );

    assign f_shift = round.back ? back_shift_q[round.row] : forward_shift_q[round.col];

    ckd_wgt_shift #(
        .InWidth   (ProductWidth),
        .OutWidth  (BackWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_round_re (
        .value_i(product_re),
        .shift_i({1'b0, f_shift}),
        .value_o(rounded_re)
    );

    ckd_wgt_shift #(
        .InWidth   (ProductWidth),
        .OutWidth  (BackWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_round_im (
        .value_i(product_im),
        .shift_i({1'b0, f_shift}),
        .value_o(rounded_im)
    );

    always_ff @(posedge clk_i) begin
      if (round.valid && enable) begin
        rounded_re_q <= rounded_re;
        rounded_im_q <= rounded_im;
      end
    end

    // forward accumulation in 48 bits; a rounded forward term fits in 44
    assign forward_next_re = forward_acc_re_q[accumulate.row] - ForwardWidth'(rounded_re_q);
    assign forward_next_im = forward_acc_im_q[accumulate.row] - ForwardWidth'(rounded_im_q);
    assign back_next_re = back_acc_re_q[accumulate.row] - rounded_re_q;
    assign back_next_im = back_acc_im_q[accumulate.row] - rounded_im_q;
    assign zq_first = run_forward && (step_q == StepWidth'(FirstRowStep));
    assign xq_first = run_back && (step_q == StepWidth'(LastRowStep));

    ckd_wgt_shift #(
        .InWidth   (ForwardWidth),
        .OutWidth  (ZWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_zq_re (
        .value_i(zq_first ? forward_acc_re_q[0] : forward_next_re),
        .shift_i('0),
        .value_o(zq_re)
    );

    ckd_wgt_shift #(
        .InWidth   (ForwardWidth),
        .OutWidth  (ZWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_zq_im (
        .value_i(zq_first ? forward_acc_im_q[0] : forward_next_im),
        .shift_i('0),
        .value_o(zq_im)
    );

    ckd_wgt_shift #(
        .InWidth   (BackWidth),
        .OutWidth  (XWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_xq_re (
        .value_i(xq_first ? back_acc_re_q[3] : back_next_re),
        .shift_i('0),
        .value_o(xq_re)
    );

    ckd_wgt_shift #(
        .InWidth   (BackWidth),
        .OutWidth  (XWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_xq_im (
        .value_i(xq_first ? back_acc_im_q[3] : back_next_im),
        .shift_i('0),
        .value_o(xq_im)
    );

    // diagonal terms, powers and bias terms share one pair of multipliers
    logic pair_issue;
    logic signed [ZWidth-1:0] pair_a_re;
    logic signed [ZWidth-1:0] pair_a_im;
    logic signed [RecipWidth:0] pair_b_re;
    logic signed [RecipWidth:0] pair_b_im;
    logic signed [PairWidth-1:0] pair_re;
    logic signed [PairWidth-1:0] pair_im;
    logic signed [BackWidth-1:0] scaled_re;
    logic signed [BackWidth-1:0] scaled_im;
    logic signed [PowerWidth-1:0] power_q;
    logic signed [QuotientWidth-1:0] quotient;
    logic signed [QuotientWidth-1:0] quotient_q;
    logic signed [PairWidth-1:0] term_rounded;
    logic [BetaAccWidth-1:0] beta_acc_q;
    c26_t zq_diag;
    c26_t zq_square;

    assign zq_diag = back_zq_q[diag_row][l];
    assign zq_square = back_zq_q[square_row][l];
    assign pair_issue = (diag_issue || square_issue || term_issue) && enable;

    always_comb begin
      if (diag_issue) begin
        pair_a_re = zq_diag.re;
        pair_a_im = zq_diag.im;
        pair_b_re = {1'b0, back_y_q[diag_row]};
        pair_b_im = {1'b0, back_y_q[diag_row]};
      end else if (square_issue) begin
        pair_a_re = zq_square.re;
        pair_a_im = zq_square.im;
        pair_b_re = (RecipWidth + 1)'(zq_square.re);
        pair_b_im = (RecipWidth + 1)'(zq_square.im);
      end else begin
        pair_a_re = quotient_q;
        pair_a_im = '0;
        pair_b_re = {1'b0, back_y_q[term_row]};
        pair_b_im = '0;
      end
    end

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(RecipWidth + 1),
        .Stages(MulLatency)
    ) u_pair_re (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(pair_issue),
        .a_i    (pair_a_re),
        .b_i    (pair_b_re),
        .p_o    (pair_re)
    );

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(RecipWidth + 1),
        .Stages(MulLatency)
    ) u_pair_im (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(pair_issue && !term_issue),
        .a_i    (pair_a_im),
        .b_i    (pair_b_im),
        .p_o    (pair_im)
    );

    // zq_i Y_i scaled by 2^-(b_i - 1)
    ckd_wgt_shift #(
        .InWidth   (PairWidth),
        .OutWidth  (BackWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (1)
    ) u_diag_shift_re (
        .value_i(pair_re),
        .shift_i(diag_shift_q[diag_row_out]),
        .value_o(scaled_re)
    );

    ckd_wgt_shift #(
        .InWidth   (PairWidth),
        .OutWidth  (BackWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (1)
    ) u_diag_shift_im (
        .value_i(pair_im),
        .shift_i(diag_shift_q[diag_row_out]),
        .value_o(scaled_im)
    );

    // a quotient past 2^25 already clamps beta, so saturating it changes nothing
    ckd_wgt_shift #(
        .InWidth   (PowerWidth),
        .OutWidth  (QuotientWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (7)
    ) u_quotient (
        .value_i(power_q),
        .shift_i(power_shift_q[quotient_row]),
        .value_o(quotient)
    );

    assign term_rounded = (pair_re + PairWidth'(1 << 29)) >>> 30;

    always_ff @(posedge clk_i) begin
      if (enable && h_load) begin
        forward_acc_re_q[h_load_row] <= ForwardWidth'(h_q[l].i) <<< up_shift;
        forward_acc_im_q[h_load_row] <= ForwardWidth'(h_q[l].q) <<< up_shift;
      end else if (enable && accumulate.valid && !accumulate.back) begin
        forward_acc_re_q[accumulate.row] <= forward_next_re;
        forward_acc_im_q[accumulate.row] <= forward_next_im;
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable && run_back) begin
        if (step_q >= StepWidth'(DiagDone) && step_q < StepWidth'(DiagDone + Size)) begin
          back_acc_re_q[diag_row_out] <= scaled_re;
          back_acc_im_q[diag_row_out] <= scaled_im;
        end
        if (step_q >= StepWidth'(PowerStep) && step_q < StepWidth'(PowerStep + Size)) begin
          power_q <= PowerWidth'(pair_re) + PowerWidth'(pair_im);
        end
        if (step_q >= StepWidth'(QuotientStep) && step_q < StepWidth'(QuotientStep + Size)) begin
          quotient_q <= quotient;
        end
      end
      if (enable && accumulate.valid && accumulate.back) begin
        back_acc_re_q[accumulate.row] <= back_next_re;
        back_acc_im_q[accumulate.row] <= back_next_im;
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        zq_q[l] <= '0;
      end else if (enable && (zq_first || (accumulate.valid && !accumulate.back && accumulate.last))) begin
        zq_q[l][zq_first?2'd0 : accumulate.row].re <= zq_re;
        zq_q[l][zq_first?2'd0 : accumulate.row].im <= zq_im;
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        xq_q[l] <= '0;
      end else if (enable && (xq_first || (accumulate.valid && accumulate.back && accumulate.last))) begin
        xq_q[l][xq_first?2'd3 : accumulate.row].re <= xq_re;
        xq_q[l][xq_first?2'd3 : accumulate.row].im <= xq_im;
      end
    end

    always_ff @(posedge clk_i) begin
      if (advance) begin
        beta_acc_q <= '0;
        beta_q[l]  <= '0;
      end else if (enable && run_back) begin
        if (step_q >= StepWidth'(TermDone) && step_q < StepWidth'(TermDone + Size)) begin
          beta_acc_q <= beta_acc_q + BetaAccWidth'(term_rounded);
        end
        if (step_q == StepWidth'(BetaStep)) begin
          beta_q[l] <= (beta_acc_q > BetaAccWidth'(24'hff_ffff)) ? 24'hff_ffff :
              beta_acc_q[BetaWidth-1:0];
        end
      end
    end

`ifndef SYNTHESIS
    term_not_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_back && enable && step_q >= StepWidth'(TermDone) &&
      step_q < StepWidth'(TermDone + Size) |-> !term_rounded[PairWidth-1])
    else $error("ckd_wgt_subst: negative bias term");
`endif
  end

  always_comb begin
    out_o.pass = back_pass_q;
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
  up_shift_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_load |-> up_shift >= 4 && up_shift <= 23)
  else $error("ckd_wgt_subst: exponent t out of range");

  schedule_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    BetaStep < Steps - 1 && int'(OpStep[Ops-1]) + CmulLatency + 1 < Steps - 1)
  else $error("ckd_wgt_subst: schedule longer than the frame");

  one_op_per_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_count <= 1)
  else $error("ckd_wgt_subst: two ops on one step of the table");

  result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("ckd_wgt_subst: result changed before it was taken");

  no_op_at_frame_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_end |-> !issue.valid && op_q == '0)
  else $error("ckd_wgt_subst: op in flight across the frame boundary");
`endif

endmodule
