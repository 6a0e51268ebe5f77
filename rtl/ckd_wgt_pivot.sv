module ckd_wgt_pivot
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter int unsigned K = 0
) (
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

  localparam int unsigned ExpStep = 0;
  localparam int unsigned AlignStep = 1;
  localparam int unsigned SeedStep = 2;
  localparam int unsigned RecipLatency = 5;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned ErrorStep = SeedStep + RecipLatency;
  localparam int unsigned ErrorDone = ErrorStep + MulLatency;
  localparam int unsigned RefineStep = ErrorDone + 1;
  localparam int unsigned RefineDone = RefineStep + MulLatency;
  localparam int unsigned ResultStep = RefineDone + 1;
  localparam int unsigned Steps = ResultStep + 1;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned ErrorWidth = 48;
  localparam int unsigned LzcWidth = unsigned'($clog2(DiagWidth + 1));

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  solve_t ctx_q;
  logic zero_q;
  logic [PivotExpWidth-1:0] b_q;
  logic [DiagWidth-1:0] dn_q;
  logic signed [ErrorWidth-1:0] e_q;
  logic [LzcWidth-1:0] leading;
  logic recip_valid;
  logic [15:0] y;
  logic signed [DiagWidth+17:0] product_error;
  logic signed [ErrorWidth+16:0] product_refine;
  logic signed [DiagWidth-1:0] pivot;
  logic signed [ErrorWidth+17:0] correction_q;
  logic signed [ErrorWidth+17:0] refined;
  logic pivot_zero;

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

  assign pivot = $signed(ctx_q.diag[K]);

  // pivot exponent and mantissa
  ckd_lzc #(
      .Width(DiagWidth)
  ) u_lzc (
      .value_i(ctx_q.diag[K]),
      .count_o(leading),
      .zero_o (pivot_zero)
  );

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(ExpStep)) begin
      zero_q <= pivot[DiagWidth-1] || pivot_zero || !job_i.antenna_enable[K];
      b_q <= PivotExpWidth'(DiagWidth) - PivotExpWidth'(leading);
    end
    if (run && step == StepWidth'(AlignStep)) begin
      dn_q <= ctx_q.diag[K] << (PivotExpWidth'(31) - b_q);
    end
  end

  // seed reciprocal
  ckd_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (run),
      .valid_i(run && step == StepWidth'(SeedStep) && !zero_q),
      .x_i    (dn_q[30:15]),
      .valid_o(recip_valid),
      .y_o    (y)
  );

  // newton step: e = 2^46 - Dn y, Y = y 2^16 + rnd(y e, 30)
  ckd_wgt_mul #(
      .AWidth(DiagWidth + 1),
      .BWidth(17)
  ) u_error (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(run && step == StepWidth'(ErrorStep) && !zero_q),
      .a_i    ({1'b0, dn_q}),
      .b_i    ({1'b0, y}),
      .p_o    (product_error)
  );

  ckd_wgt_mul #(
      .AWidth(ErrorWidth),
      .BWidth(17)
  ) u_refine (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(run && step == StepWidth'(RefineStep) && !zero_q),
      .a_i    (e_q),
      .b_i    ({1'b0, y}),
      .p_o    (product_refine)
  );

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(ErrorDone)) begin
      e_q <= ErrorWidth'(((DiagWidth + 18)'(1) <<< 46) - product_error);
    end
    if (run && step == StepWidth'(RefineDone)) begin
      correction_q <= ((ErrorWidth + 18)'(product_refine) + (ErrorWidth + 18)'(1 << 29)) >>> 30;
    end
  end

  // Y = usat(y 2^16 + correction, 32)
  assign refined = $signed({{(ErrorWidth - 14) {1'b0}}, y, 16'h0}) + correction_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_q <= in_i;
    end else if (run && step == StepWidth'(ResultStep)) begin
      if (zero_q) begin
        ctx_q.y[K] <= '0;
        ctx_q.b[K] <= '0;
      end else begin
        if (refined[ErrorWidth+17]) begin
          ctx_q.y[K] <= '0;
        end else if (refined[ErrorWidth+16:RecipWidth] != '0) begin
          ctx_q.y[K] <= '1;
        end else begin
          ctx_q.y[K] <= refined[RecipWidth-1:0];
        end
        ctx_q.b[K] <= b_q;
      end
    end
  end

  assign out_o = ctx_q;

`ifndef SYNTHESIS
  seed_ready_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(ErrorStep) && !zero_q |-> recip_valid)
  else $error("ckd_wgt_pivot: reciprocal late");

  mantissa_normalised :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(SeedStep) && !zero_q |-> dn_q[30] && !dn_q[31])
  else $error("ckd_wgt_pivot: pivot mantissa not normalised");

  error_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(RefineStep) && !zero_q |->
      (e_q < (ErrorWidth'(1) <<< 40)) && (e_q > -(ErrorWidth'(1) <<< 40)))
  else $error("ckd_wgt_pivot: newton error out of range");
`endif

endmodule
