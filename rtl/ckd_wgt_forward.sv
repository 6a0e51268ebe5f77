module ckd_wgt_forward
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
  localparam int unsigned CmulLatency = 4;
  localparam int unsigned Steps = 19;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned AccWidth = 48;
  localparam int unsigned ProductWidth = LWidth + ZWidth + 1;
  localparam int unsigned ShiftWidth = 7;

  // zq_i -= rnd(Lq_ik zq_k, f_k), issued as soon as zq_k is known
  localparam logic [Ops-1:0][1:0] OpRow = {2'd3, 2'd3, 2'd2, 2'd3, 2'd2, 2'd1};
  localparam logic [Ops-1:0][1:0] OpCol = {2'd2, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0};
  localparam logic [Ops-1:0][4:0] OpStep = {5'd13, 5'd8, 5'd7, 5'd3, 5'd2, 5'd1};
  localparam logic [Ops-1:0] OpLast = 6'b101001;

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  solve_t ctx_q;
  c26_t [MaxAntennas-1:0] zq_q[MaxLayers];
  logic issue;
  logic round;
  logic accumulate;
  logic [2:0] op_issue;
  logic [2:0] op_round;
  logic [2:0] op_accumulate;
  logic signed [ShiftWidth-1:0] up_shift;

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

  assign up_shift = ShiftWidth'(8) - ShiftWidth'(ctx_q.t);

  logic [Size-1:0][PivotExpWidth-1:0] row_shift_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_q <= in_i;
      for (int unsigned k = 0; k < Size; k++) begin
        row_shift_q[k] <= row_shift(in_i.b[k]);
      end
    end
  end

  for (genvar l = 0; l < MaxLayers; l++) begin : g_lane
    logic enable;
    logic signed [AccWidth-1:0] acc_re_q[Size];
    logic signed [AccWidth-1:0] acc_im_q[Size];
    logic signed [ProductWidth-1:0] product_re;
    logic signed [ProductWidth-1:0] product_im;
    logic signed [AccWidth-1:0] rounded_re;
    logic signed [AccWidth-1:0] rounded_im;
    logic signed [AccWidth-1:0] rounded_re_q;
    logic signed [AccWidth-1:0] rounded_im_q;
    logic signed [AccWidth-1:0] next_re;
    logic signed [AccWidth-1:0] next_im;
    logic signed [ZWidth-1:0] sat_re;
    logic signed [ZWidth-1:0] sat_im;
    c24_t lq;
    c26_t zq;
    logic [PivotExpWidth-1:0] f_shift;

    assign enable = job_i.layer_enable[l];
    assign lq = ctx_q.lq[off_index(OpRow[op_issue], OpCol[op_issue])];
    assign zq = zq_q[l][OpCol[op_issue]];
    assign f_shift = row_shift_q[OpCol[op_round]];

    ckd_wgt_cmul_wide #(
        .AWidth(LWidth),
        .BWidth(ZWidth)
    ) u_cmul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(issue && enable),
        .a_re_i (lq.re),
        .a_im_i (lq.im),
        .b_re_i (zq.re),
        .b_im_i (zq.im),
        .re_o   (product_re),
        .im_o   (product_im)
    );

    ckd_wgt_shift #(
        .InWidth   (ProductWidth),
        .OutWidth  (AccWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_round_re (
        .value_i(product_re),
        .shift_i({1'b0, f_shift}),
        .value_o(rounded_re)
    );

    ckd_wgt_shift #(
        .InWidth   (ProductWidth),
        .OutWidth  (AccWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_round_im (
        .value_i(product_im),
        .shift_i({1'b0, f_shift}),
        .value_o(rounded_im)
    );

    assign next_re = acc_re_q[OpRow[op_accumulate]] - rounded_re_q;
    assign next_im = acc_im_q[OpRow[op_accumulate]] - rounded_im_q;

    ckd_wgt_shift #(
        .InWidth   (AccWidth),
        .OutWidth  (ZWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_sat_re (
        .value_i(step == '0 ? acc_re_q[0] : next_re),
        .shift_i('0),
        .value_o(sat_re)
    );

    ckd_wgt_shift #(
        .InWidth   (AccWidth),
        .OutWidth  (ZWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (0)
    ) u_sat_im (
        .value_i(step == '0 ? acc_im_q[0] : next_im),
        .shift_i('0),
        .value_o(sat_im)
    );

    always_ff @(posedge clk_i) begin
      if (load) begin
        for (int unsigned i = 0; i < Size; i++) begin
          acc_re_q[i] <= AccWidth'(in_i.h[i][l].i) <<< (ShiftWidth'(8) - ShiftWidth'(in_i.t));
          acc_im_q[i] <= AccWidth'(in_i.h[i][l].q) <<< (ShiftWidth'(8) - ShiftWidth'(in_i.t));
        end
      end else if (run && enable) begin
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
        zq_q[l] <= '0;
      end else if (run && enable) begin
        if (step == '0 || (accumulate && OpLast[op_accumulate])) begin
          zq_q[l][step=='0?2'd0 : OpRow[op_accumulate]].re <= sat_re;
          zq_q[l][step=='0?2'd0 : OpRow[op_accumulate]].im <= sat_im;
        end
      end
    end
  end

  always_comb begin
    out_o = ctx_q;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        out_o.zq[a][l] = zq_q[l][a];
      end
    end
  end

`ifndef SYNTHESIS
  up_shift_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run |-> up_shift >= 4 && up_shift <= 23)
  else $error("ckd_wgt_forward: exponent t out of range");
`endif

endmodule
