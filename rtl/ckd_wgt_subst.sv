module ckd_wgt_subst
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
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

  // only the fields of this stage are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = built_lanes(job_i, Cfg.NumAntennas, Cfg.NumLayers);

  localparam int unsigned Steps = 32;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps));
  localparam int unsigned Lanes = MaxLayers / 2;
  localparam int unsigned Ops = 24;
  localparam int unsigned OpFirst = 3;
  localparam int unsigned MulLatency = 2;
  localparam int unsigned CmulLatency = MulLatency + 1;
  localparam int unsigned OpStages = CmulLatency + 1;
  localparam int unsigned HLatency = 2;
  localparam int unsigned DiagStep = 0;
  localparam int unsigned BiasStep = DiagStep + 2 * Size;
  localparam int unsigned BetaStep = BiasStep + 4 * Size + MulLatency;
  localparam int unsigned PairStages = MulLatency + 1;
  localparam int unsigned ForwardWidth = 48;
  localparam int unsigned BackWidth = 64;
  localparam int unsigned OperandWidth = XWidth;
  localparam int unsigned ProductWidth = OperandWidth + LWidth + 1;
  localparam int unsigned PairWidth = ZWidth + RecipWidth + 1;
  localparam int unsigned PowerWidth = 2 * ZWidth + 1;
  localparam int unsigned QuotientWidth = 26;
  localparam int unsigned BetaAccWidth = 30;
  localparam int unsigned ShiftWidth = 7;

  // Each lane runs two layers (select 0 and 1) through one complex multiplier
  // and one pair of real multipliers. The op table holds one op per step from
  // step 3 on; the forward substitution of the newer solve and the back
  // substitution of the older one are interleaved so that an op reads a row
  // five steps after the last op that wrote it.
  //   forward: zq_i -= rnd(Lq_ik zq_k, f_k)
  //   back:    xq_i -= rnd(conj(Lq_ki) xq_k, f_i)
  localparam logic [Ops-1:0] OpBack = 24'b1111_1110_0101_0010_1001_0000;
  localparam logic [Ops-1:0] OpSel = 24'b1110_0011_0011_1000_1100_1010;
  localparam logic [Ops-1:0][1:0] OpRow = {
    2'd0,
    2'd0,
    2'd0,
    2'd0,
    2'd0,
    2'd0,
    2'd1,
    2'd3,
    2'd3,
    2'd1,
    2'd3,
    2'd1,
    2'd3,
    2'd3,
    2'd1,
    2'd3,
    2'd2,
    2'd2,
    2'd2,
    2'd2,
    2'd2,
    2'd2,
    2'd1,
    2'd1
  };
  localparam logic [Ops-1:0][1:0] OpCol = {
    2'd1,
    2'd3,
    2'd2,
    2'd1,
    2'd3,
    2'd2,
    2'd3,
    2'd2,
    2'd2,
    2'd3,
    2'd1,
    2'd2,
    2'd0,
    2'd1,
    2'd2,
    2'd0,
    2'd3,
    2'd1,
    2'd1,
    2'd3,
    2'd0,
    2'd0,
    2'd0,
    2'd0
  };

  // ops on an antenna that is not built only ever subtract zero, so they are skipped
  function automatic logic [Ops-1:0] built_ops();
    for (int unsigned n = 0; n < Ops; n++) begin
      built_ops[n] = (32'(OpRow[n]) < Cfg.NumAntennas) && (32'(OpCol[n]) < Cfg.NumAntennas);
    end
  endfunction

  localparam logic [Ops-1:0] OpBuilt = built_ops();

  typedef struct packed {
    logic valid;
    logic back;
    logic sel;
    logic [1:0] row;
    logic [1:0] col;
  } op_t;

  // pair ops: diagonal terms of both layers, rows 3 down to 0, then the
  // squares and bias terms of layer 0 and of layer 1, four rows each
  typedef enum logic [1:0] {
    PairNone,
    PairDiag,
    PairSquare,
    PairTerm
  } pair_kind_e;

  typedef struct packed {
    pair_kind_e kind;
    logic sel;
    logic [1:0] row;
  } pair_op_t;

  function automatic logic signed [ZWidth-1:0] saturate_z(logic signed [ForwardWidth-1:0] value);
    if (!value[ForwardWidth-1] && (value[ForwardWidth-2:ZWidth-1] != '0)) begin
      return {1'b0, {(ZWidth - 1) {1'b1}}};
    end else if (value[ForwardWidth-1] && (value[ForwardWidth-2:ZWidth-1] != '1)) begin
      return {1'b1, {(ZWidth - 1) {1'b0}}};
    end
    return value[ZWidth-1:0];
  endfunction

  function automatic logic signed [XWidth-1:0] saturate_x(logic signed [BackWidth-1:0] value);
    if (!value[BackWidth-1] && (value[BackWidth-2:XWidth-1] != '0)) begin
      return {1'b0, {(XWidth - 1) {1'b1}}};
    end else if (value[BackWidth-1] && (value[BackWidth-2:XWidth-1] != '1)) begin
      return {1'b1, {(XWidth - 1) {1'b0}}};
    end
    return value[XWidth-1:0];
  endfunction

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
  c40_t [MaxAntennas-1:0] xq[MaxLayers];
  logic [BetaWidth-1:0] beta_q[MaxLayers];
  op_t issue;
  op_t [OpStages-1:0] op_q;
  // the round stage needs no select and the accumulate stage no column
  /* verilator lint_off UNUSEDSIGNAL */
  op_t round;
  op_t accumulate;
  /* verilator lint_on UNUSEDSIGNAL */
  c24_t lq;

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
    logic [StepWidth-1:0] index;
    index = step_q - StepWidth'(OpFirst);
    issue = '0;
    if (step_q >= StepWidth'(OpFirst) && step_q < StepWidth'(OpFirst + Ops)) begin
      issue.valid = (OpBack[index] ? run_back : run_forward) && OpBuilt[index];
      issue.back  = OpBack[index];
      issue.sel   = OpSel[index];
      issue.row   = OpRow[index];
      issue.col   = OpCol[index];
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
  assign lq = issue.back ? back_lq_q[off_index(
      issue.col, issue.row
  )] : forward_q.lq[off_index(
      issue.row, issue.col
  )];

  // pair op decode
  pair_op_t pair_issue;
  pair_op_t [PairStages-1:0] pair_q;
  pair_op_t pair_done;
  /* verilator lint_off UNUSEDSIGNAL */
  pair_op_t pair_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [3:0] offset;
    pair_issue = '{kind: PairNone, sel: 1'b0, row: 2'd0};
    offset = 4'(step_q - StepWidth'(BiasStep));
    if (run_back && step_q < StepWidth'(BiasStep)) begin
      pair_issue.kind = PairDiag;
      pair_issue.sel  = step_q[0];
      pair_issue.row  = 2'd3 - 2'(step_q[StepWidth-1:1]);
    end else if (run_back && step_q < StepWidth'(BiasStep + 4 * Size)) begin
      pair_issue.kind = offset[2] ? PairTerm : PairSquare;
      pair_issue.sel  = offset[3];
      pair_issue.row  = offset[1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else if (flush_i) begin
      pair_q <= '0;
    end else begin
      pair_q <= {pair_q[PairStages-2:0], pair_issue};
    end
  end

  assign pair_done = pair_q[MulLatency-1];
  assign pair_quotient = pair_q[MulLatency];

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
      for (int unsigned k = 0; k < Size; k++) begin
        forward_shift_q[k] <= row_shift(in_i.b[k]);
        back_shift_q[k] <= forward_shift_q[k];
        diag_shift_q[k] <= ShiftWidth'(forward_q.b[k]) - ShiftWidth'(1);
        power_shift_q[k] <= ShiftWidth'(forward_q.b[k]) - ShiftWidth'(7);
      end
    end
  end

  logic [PivotExpWidth-1:0] f_shift;

  assign f_shift = round.back ? back_shift_q[round.row] : forward_shift_q[round.col];

  for (genvar p = 0; p < Lanes; p++) begin : g_lane
    logic [1:0] enable;
    logic signed [ForwardWidth-1:0] forward_acc_re_q[2][Size];
    logic signed [ForwardWidth-1:0] forward_acc_im_q[2][Size];
    logic signed [BackWidth-1:0] back_acc_re_q[2][Size];
    logic signed [BackWidth-1:0] back_acc_im_q[2][Size];
    c26_t back_zq_q[2][Size];
    logic signed [OperandWidth-1:0] operand_re;
    logic signed [OperandWidth-1:0] operand_im;
    logic signed [ProductWidth-1:0] product_re;
    logic signed [ProductWidth-1:0] product_im;
    logic signed [BackWidth-1:0] rounded_re;
    logic signed [BackWidth-1:0] rounded_im;
    logic signed [BackWidth-1:0] rounded_re_q;
    logic signed [BackWidth-1:0] rounded_im_q;
    logic signed [ForwardWidth-1:0] forward_next_re;
    logic signed [ForwardWidth-1:0] forward_next_im;
    logic signed [BackWidth-1:0] back_next_re;
    logic signed [BackWidth-1:0] back_next_im;

    assign enable = job.layer_enable[2*p+:2];

    // operands of the shared complex multiplier; a row of z or x is read
    // from its accumulator once its last op has been added
    always_comb begin
      if (issue.back) begin
        operand_re = saturate_x(back_acc_re_q[issue.sel][issue.col]);
        operand_im = saturate_x(back_acc_im_q[issue.sel][issue.col]);
      end else begin
        operand_re = OperandWidth'(saturate_z(forward_acc_re_q[issue.sel][issue.col]));
        operand_im = OperandWidth'(saturate_z(forward_acc_im_q[issue.sel][issue.col]));
      end
    end

    ckd_wgt_cmul_wide #(
        .AWidth   (OperandWidth),
        .BWidth   (LWidth),
        .MulStages(MulLatency)
    ) u_cmul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(issue.valid && enable[issue.sel]),
        .conj_i (issue.back),
        .a_re_i (operand_re),
        .a_im_i (operand_im),
        .b_re_i (lq.re),
        .b_im_i (lq.im),
        .re_o   (product_re),
        .im_o   (product_im)
    );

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
      if (round.valid && enable[round.sel]) begin
        rounded_re_q <= rounded_re;
        rounded_im_q <= rounded_im;
      end
    end

    // forward accumulation in 48 bits; a rounded forward term fits in 44
    assign forward_next_re = forward_acc_re_q[accumulate.sel][accumulate.row] -
        ForwardWidth'(rounded_re_q);
    assign forward_next_im = forward_acc_im_q[accumulate.sel][accumulate.row] -
        ForwardWidth'(rounded_im_q);
    assign back_next_re = back_acc_re_q[accumulate.sel][accumulate.row] - rounded_re_q;
    assign back_next_im = back_acc_im_q[accumulate.sel][accumulate.row] - rounded_im_q;

    // diagonal terms, powers and bias terms share one pair of multipliers
    logic [1:0] pair_valid;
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
    logic [BetaAccWidth-1:0] beta_acc_q[2];
    c26_t zq_pair;

    assign zq_pair = back_zq_q[pair_issue.sel][pair_issue.row];
    assign pair_valid[0] = (pair_issue.kind != PairNone) && enable[pair_issue.sel];
    assign pair_valid[1] = pair_valid[0] && (pair_issue.kind != PairTerm);

    always_comb begin
      case (pair_issue.kind)
        PairSquare: begin
          pair_a_re = zq_pair.re;
          pair_a_im = zq_pair.im;
          pair_b_re = (RecipWidth + 1)'(zq_pair.re);
          pair_b_im = (RecipWidth + 1)'(zq_pair.im);
        end
        PairTerm: begin
          pair_a_re = quotient_q;
          pair_a_im = '0;
          pair_b_re = {1'b0, back_y_q[pair_issue.row]};
          pair_b_im = '0;
        end
        default: begin
          pair_a_re = zq_pair.re;
          pair_a_im = zq_pair.im;
          pair_b_re = {1'b0, back_y_q[pair_issue.row]};
          pair_b_im = {1'b0, back_y_q[pair_issue.row]};
        end
      endcase
    end

    ckd_wgt_mul #(
        .AWidth(ZWidth),
        .BWidth(RecipWidth + 1),
        .Stages(MulLatency)
    ) u_pair_re (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(pair_valid[0]),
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
        .valid_i(pair_valid[1]),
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
        .shift_i(diag_shift_q[pair_done.row]),
        .value_o(scaled_re)
    );

    ckd_wgt_shift #(
        .InWidth   (PairWidth),
        .OutWidth  (BackWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (1)
    ) u_diag_shift_im (
        .value_i(pair_im),
        .shift_i(diag_shift_q[pair_done.row]),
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
        .shift_i(power_shift_q[pair_quotient.row]),
        .value_o(quotient)
    );

    assign term_rounded = (pair_re + PairWidth'(1 << 29)) >>> 30;

    always_ff @(posedge clk_i) begin
      if (h_load) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (enable[s]) begin
            forward_acc_re_q[s][h_load_row] <= ForwardWidth'(h_q[2*p+s].i) <<< up_shift;
            forward_acc_im_q[s][h_load_row] <= ForwardWidth'(h_q[2*p+s].q) <<< up_shift;
          end
        end
      end else if (accumulate.valid && !accumulate.back && enable[accumulate.sel]) begin
        forward_acc_re_q[accumulate.sel][accumulate.row] <= forward_next_re;
        forward_acc_im_q[accumulate.sel][accumulate.row] <= forward_next_im;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pair_done.kind == PairDiag && enable[pair_done.sel]) begin
        back_acc_re_q[pair_done.sel][pair_done.row] <= scaled_re;
        back_acc_im_q[pair_done.sel][pair_done.row] <= scaled_im;
      end else if (accumulate.valid && accumulate.back && enable[accumulate.sel]) begin
        back_acc_re_q[accumulate.sel][accumulate.row] <= back_next_re;
        back_acc_im_q[accumulate.sel][accumulate.row] <= back_next_im;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pair_done.kind == PairSquare && enable[pair_done.sel]) begin
        power_q <= PowerWidth'(pair_re) + PowerWidth'(pair_im);
      end
      if (pair_quotient.kind == PairSquare && enable[pair_quotient.sel]) begin
        quotient_q <= quotient;
      end
    end

    // z of the newer solve becomes the z of the older one at the frame boundary
    always_ff @(posedge clk_i) begin
      if (advance) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (enable[s]) begin
            for (int unsigned a = 0; a < Size; a++) begin
              back_zq_q[s][a].re <= saturate_z(forward_acc_re_q[s][a]);
              back_zq_q[s][a].im <= saturate_z(forward_acc_im_q[s][a]);
            end
          end
        end
      end
    end

    for (genvar s = 0; s < 2; s++) begin : g_layer
      always_ff @(posedge clk_i) begin
        if (advance) begin
          beta_acc_q[s] <= '0;
          beta_q[2*p+s] <= '0;
        end else if (enable[s] && run_back) begin
          if (pair_done.kind == PairTerm && pair_done.sel == 1'(s)) begin
            beta_acc_q[s] <= beta_acc_q[s] + BetaAccWidth'(term_rounded);
          end
          if (step_q == StepWidth'(BetaStep)) begin
            beta_q[2*p+s] <= (beta_acc_q[s] > BetaAccWidth'(24'hff_ffff)) ? 24'hff_ffff :
                beta_acc_q[s][BetaWidth-1:0];
          end
        end
      end

      for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
        assign xq[2*p+s][a].re = saturate_x(back_acc_re_q[s][a]);
        assign xq[2*p+s][a].im = saturate_x(back_acc_im_q[s][a]);
      end
    end

`ifndef SYNTHESIS
    term_not_negative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_back && pair_done.kind == PairTerm && enable[pair_done.sel] |->
        !term_rounded[PairWidth-1])
    else $error("ckd_wgt_subst: negative bias term");
`endif
  end

  always_comb begin
    out_o.pass = back_pass_q;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        out_o.xq[a][l] = xq[l][a];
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
    BetaStep < Steps - 1 && OpFirst + Ops - 1 + CmulLatency + 1 < Steps - 1)
  else $error("ckd_wgt_subst: schedule longer than the frame");

  result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("ckd_wgt_subst: result changed before it was taken");

  no_op_at_frame_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_end |-> !issue.valid && op_q == '0 && pair_q == '0)
  else $error("ckd_wgt_subst: op in flight across the frame boundary");

  // The multipliers of a lane serve its two layers in turn, so each load must
  // be for an enabled layer, and the pair operands of a disabled layer hold.
  for (genvar p = 0; p < Lanes; p++) begin : g_held
    c26_t [1:0][Size-1:0] zq_past_q;
    logic [1:0] held_q;

    enabled_layer_multiplied :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_lane[p].u_cmul.valid_i |-> job.layer_enable[2*p+int'(issue.sel)])
    else $error("ckd_wgt_subst: lane %0d multiplied a disabled layer", p);

    enabled_layer_paired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_lane[p].pair_valid[0] |-> job.layer_enable[2*p+int'(pair_issue.sel)])
    else $error("ckd_wgt_subst: lane %0d paired a disabled layer", p);

    for (genvar s = 0; s < 2; s++) begin : g_layer
      always_ff @(posedge clk_i) begin
        for (int unsigned a = 0; a < Size; a++) begin
          zq_past_q[s][a] <= g_lane[p].back_zq_q[s][a];
        end
        held_q[s] <= rst_ni && !job.layer_enable[2*p+s];
      end

      for (genvar a = 0; a < Size; a++) begin : g_antenna
        pair_operand_held :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          held_q[s] |-> g_lane[p].back_zq_q[s][a] == zq_past_q[s][a])
        else $error("ckd_wgt_subst: pair operand of disabled layer %0d moved", 2 * p + s);
      end
    end
  end
`endif

endmodule
