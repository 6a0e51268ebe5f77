module ckd_wgt_mean
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      start_i,
    input  logic [  BetaSumWidth-1:0] beta_sum_i,
    input  prb_t                      prb_count_i,
    output logic                      done_o,
    input  logic                      release_i,
    output logic [     SinrWidth-1:0] sinr_o,
    output logic [              15:0] inverse_o,
    output logic [               5:0] inverse_exp_o,
    output logic [  SinrSumWidth-1:0] sinr_total_o,
    output logic                      busy_o,
    output logic                      run_o,
    output logic                      recip_valid_o,
    output logic [              15:0] recip_x_o,
    input  logic                      recip_valid_i,
    input  logic [              16:0] recip_y_i,
    output logic                      multiply_valid_o,
    output logic [    BetaSumWidth:0] multiply_a_o,
    output logic [              17:0] multiply_b_o,
    input  logic [     MeanWidth-1:0] multiply_p_i,
    output logic [     BetaWidth-1:0] norm_beta_o,
    input  logic [  BetaLzcWidth-1:0] norm_om_bits_i,
    input  logic [              15:0] norm_om_i,
    input  logic [  BetaLzcWidth-1:0] norm_beta_bits_i,
    input  logic [              15:0] norm_beta_i,
    input  logic                      norm_beta_zero_i,
    output logic [SinrShiftWidth-1:0] sinr_shift_o,
    input  logic [     SinrWidth-1:0] sinr_i
);

  localparam int unsigned RecipLatency = 5;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned CountStep = 0;
  localparam int unsigned CountIssue = CountStep + 1;
  localparam int unsigned MeanIssue = CountIssue + RecipLatency;
  localparam int unsigned MeanStep = MeanIssue + MulLatency;
  localparam int unsigned NormStep = MeanStep + 1;
  localparam int unsigned OmIssue = NormStep + 1;
  localparam int unsigned BetaIssue = OmIssue + 1;
  localparam int unsigned SinrIssue = OmIssue + RecipLatency;
  localparam int unsigned InverseStep = BetaIssue + RecipLatency;
  localparam int unsigned SinrStep = SinrIssue + MulLatency;
  localparam int unsigned TotalIssue = SinrStep + 1;
  localparam int unsigned TotalStep = TotalIssue + MulLatency;
  localparam int unsigned Steps = TotalStep + 1;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned CountLzcWidth = unsigned'($clog2(PrbWidth + 1));
  localparam int unsigned TotalWidth = SinrWidth + 1 + PrbWidth + 1;
  localparam int unsigned ShiftWidth = SinrShiftWidth;

  logic start_ready;
  logic load;
  logic run;
  logic [BetaSumWidth-1:0] beta_sum_q;
  prb_t count_q;
  logic [StepWidth-1:0] step;
  logic [CountLzcWidth-1:0] count_leading;
  logic [ShiftWidth-1:0] mean_shift_q;
  logic [15:0] count_norm_q;
  logic [BetaWidth-1:0] beta_q;
  logic [ShiftWidth-1:0] sinr_shift_q;
  logic [BetaLzcWidth-1:0] beta_bits_q;
  logic [15:0] om_norm_q;
  logic [15:0] beta_norm_q;
  logic beta_zero_q;
  logic [SinrWidth-1:0] sinr_q;
  logic [15:0] inverse_q;
  logic [SinrSumWidth-1:0] total_q;
  logic recip_issue;
  logic [15:0] recip_x;
  logic recip_valid;
  logic [16:0] recip_y;
  logic multiply_issue;
  logic [BetaSumWidth:0] multiply_a;
  logic [17:0] multiply_b;
  logic signed [MeanWidth-1:0] mean_product;
  logic signed [BetaSumWidth+1:0] mean_value;
  logic signed [TotalWidth-1:0] total_product;

  ckd_wgt_ctrl #(
      .Steps(Steps)
  ) u_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (start_i),
      .in_ready_o (start_ready),
      .out_valid_o(done_o),
      .out_ready_i(release_i),
      .load_o     (load),
      .run_o      (run),
      .step_o     (step),
      .busy_o     (busy_o)
  );

  always_ff @(posedge clk_i) begin
    if (load) begin
      beta_sum_q <= beta_sum_i;
      count_q <= prb_count_i;
    end
  end

  // prb count as a 16-bit mantissa, never zero
  /* verilator lint_off PINCONNECTEMPTY */
  ckd_lzc #(
      .Width(PrbWidth)
  ) u_count_lzc (
      .value_i(count_q),
      .count_o(count_leading),
      .zero_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(CountStep)) begin
      mean_shift_q <= ShiftWidth'(15) + ShiftWidth'(CountLzcWidth'(PrbWidth) - count_leading);
      count_norm_q <= 16'(count_q) << (5'd16 - 5'(CountLzcWidth'(PrbWidth) - count_leading));
    end
  end

  // one reciprocal each for the count, 1 - beta and beta
  always_comb begin
    recip_issue = 1'b0;
    recip_x = count_norm_q;
    if (step == StepWidth'(CountIssue)) begin
      recip_issue = run;
    end else if (step == StepWidth'(OmIssue)) begin
      recip_issue = run;
      recip_x = om_norm_q;
    end else if (step == StepWidth'(BetaIssue)) begin
      recip_issue = run && !beta_zero_q;
      recip_x = beta_norm_q;
    end
  end

  // the reciprocal and the multiplier are those of the output stage, which
  // waits for the segment header while the mean runs
  assign run_o = run;
  assign recip_valid_o = recip_issue;
  assign recip_x_o = recip_x;
  assign recip_valid = recip_valid_i;
  assign recip_y = recip_y_i;

  // one multiply each for the mean, the sinr and the total; every operand is
  // unsigned, so the narrower products are the low bits
  always_comb begin
    multiply_issue = 1'b0;
    multiply_a = {1'b0, beta_sum_q};
    multiply_b = {1'b0, recip_y};
    if (step == StepWidth'(MeanIssue)) begin
      multiply_issue = run;
    end else if (step == StepWidth'(SinrIssue)) begin
      multiply_issue = run;
      multiply_a = (BetaSumWidth + 1)'(beta_q);
    end else if (step == StepWidth'(TotalIssue)) begin
      multiply_issue = run;
      multiply_a = (BetaSumWidth + 1)'(sinr_q);
      multiply_b = 18'(count_q);
    end
  end

  assign multiply_valid_o = multiply_issue;
  assign multiply_a_o = multiply_a;
  assign multiply_b_o = multiply_b;
  assign mean_product = multiply_p_i;

  assign total_product = TotalWidth'(mean_product);

  // beta_seg = min(rnd(sum yN, 15 + bN), 2^24 - 1)
  ckd_wgt_shift #(
      .InWidth   (MeanWidth),
      .OutWidth  (BetaSumWidth + 2),
      .ShiftWidth(ShiftWidth),
      .MaxLeft   (0)
  ) u_mean_round (
      .value_i(mean_product),
      .shift_i(mean_shift_q),
      .value_o(mean_value)
  );

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(MeanStep)) begin
      beta_q <= (mean_value > (BetaSumWidth + 2)'(24'hff_ffff)) ? 24'hff_ffff :
          mean_value[BetaWidth-1:0];
    end
  end

  // normalised 1 - beta and beta, and the sinr shift, from the output stage
  assign norm_beta_o = beta_q;

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(NormStep)) begin
      sinr_shift_q <= ShiftWidth'(7) + ShiftWidth'(norm_om_bits_i);
      beta_bits_q <= norm_beta_bits_i;
      om_norm_q <= norm_om_i;
      beta_norm_q <= norm_beta_i;
      beta_zero_q <= norm_beta_zero_i;
    end
  end

  // sinr and inverse bias of the segment
  assign sinr_shift_o = sinr_shift_q;

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(InverseStep)) begin
      inverse_q <= beta_zero_q ? '0 : inverse_clamp(recip_y);
    end
    if (run && step == StepWidth'(SinrStep)) begin
      sinr_q <= sinr_i;
    end
  end

  // every prb of the segment reports the segment sinr
  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(TotalStep)) begin
      total_q <= SinrSumWidth'(total_product);
    end
  end

  assign sinr_o = sinr_q;
  assign inverse_o = inverse_q;
  assign inverse_exp_o = beta_zero_q ? 6'd1 : 6'(beta_bits_q);
  assign sinr_total_o = total_q;

`ifndef SYNTHESIS
  reciprocal_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && (step == StepWidth'(MeanIssue) || step == StepWidth'(SinrIssue)) |-> recip_valid)
  else $error("ckd_wgt_mean: reciprocal late");

  start_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> start_ready)
  else $error("ckd_wgt_mean: start while busy");

  count_not_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run |-> count_q != '0)
  else $error("ckd_wgt_mean: empty segment");
`endif

endmodule
