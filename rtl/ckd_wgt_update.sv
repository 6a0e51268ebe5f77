module ckd_wgt_update
  import ckd_wgt_pkg::*;
#(
    parameter int unsigned K = 0
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   flush_i,
    input  logic   in_valid_i,
    output logic   in_ready_o,
    input  solve_t in_i,
    output logic   out_valid_o,
    input  logic   out_ready_i,
    output solve_t out_o,
    output logic   busy_o
);

  localparam int unsigned Column = Size - 1 - K;
  localparam int unsigned Pairs = Column * (Column + 1) / 2;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned CmulLatency = MulLatency + 1;
  localparam int unsigned ColumnDone = MulLatency;
  localparam int unsigned SchurStep = Column + MulLatency;
  localparam int unsigned RoundStep = SchurStep + CmulLatency;
  localparam int unsigned UpdateStep = RoundStep + 1;
  localparam int unsigned Steps = UpdateStep + Pairs;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned ProductWidth = DiagWidth + RecipWidth + 1;
  localparam int unsigned SchurWidth = LWidth + DiagWidth + 1;
  localparam int unsigned RoundedWidth = SchurWidth - 6;
  localparam int unsigned PairWidth = 3;

  // schur pairs (i, j), i >= j > K, row by row
  typedef logic [Pairs-1:0][1:0] pair_table_t;

  function automatic pair_table_t pair_rows(logic want_row);
    pair_table_t table_value;
    int unsigned p;
    p = 0;
    for (int unsigned i = K + 1; i < Size; i++) begin
      for (int unsigned j = K + 1; j <= i; j++) begin
        table_value[p] = want_row ? 2'(i) : 2'(j);
        p++;
      end
    end
    return table_value;
  endfunction

  localparam pair_table_t PairRow = pair_rows(1'b1);
  localparam pair_table_t PairCol = pair_rows(1'b0);

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  solve_t ctx_q;
  logic zero_q;
  logic [PivotExpWidth-1:0] s_shift_q;
  logic [PivotExpWidth-1:0] f_shift_q;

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

  // a zero pivot leaves its column of L at zero and the schur complement as it is
  always_ff @(posedge clk_i) begin
    if (load) begin
      zero_q <= (in_i.y[K] == '0);
      s_shift_q <= column_shift(in_i.b[K]);
      f_shift_q <= row_shift(in_i.b[K]);
    end
  end

  // column of L
  logic column_issue;
  logic [1:0] column_row;
  logic [1:0] column_row_out;
  logic signed [ProductWidth-1:0] column_re;
  logic signed [ProductWidth-1:0] column_im;
  logic signed [LWidth-1:0] lq_re;
  logic signed [LWidth-1:0] lq_im;

  assign column_issue = run && (step < StepWidth'(Column)) && !zero_q;
  assign column_row = 2'(K + 1) + step[1:0];
  assign column_row_out = 2'(K + 1) + 2'(step - StepWidth'(ColumnDone));

  ckd_wgt_mul #(
      .AWidth(DiagWidth),
      .BWidth(RecipWidth + 1)
  ) u_column_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(column_issue),
      .a_i    (ctx_q.off[off_index(column_row, 2'(K))].re),
      .b_i    ({1'b0, ctx_q.y[K]}),
      .p_o    (column_re)
  );

  ckd_wgt_mul #(
      .AWidth(DiagWidth),
      .BWidth(RecipWidth + 1)
  ) u_column_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(column_issue),
      .a_i    (ctx_q.off[off_index(column_row, 2'(K))].im),
      .b_i    ({1'b0, ctx_q.y[K]}),
      .p_o    (column_im)
  );

  ckd_wgt_shift #(
      .InWidth   (ProductWidth),
      .OutWidth  (LWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_column_round_re (
      .value_i(column_re),
      .shift_i({1'b0, s_shift_q}),
      .value_o(lq_re)
  );

  ckd_wgt_shift #(
      .InWidth   (ProductWidth),
      .OutWidth  (LWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_column_round_im (
      .value_i(column_im),
      .shift_i({1'b0, s_shift_q}),
      .value_o(lq_im)
  );

  // schur update, S_ij -= rnd(Lq_iK conj(S_jK), f_K)
  logic schur_issue;
  logic [PairWidth-1:0] pair_issue;
  logic [PairWidth-1:0] pair_update;
  logic signed [SchurWidth-1:0] schur_re;
  logic signed [SchurWidth-1:0] schur_im;
  logic signed [RoundedWidth-1:0] rounded_re;
  logic signed [RoundedWidth-1:0] rounded_im;
  logic signed [RoundedWidth-1:0] rounded_re_q;
  logic signed [RoundedWidth-1:0] rounded_im_q;
  c24_t lq_issue;
  c32_t s_issue;

  assign schur_issue = run && (step >= StepWidth'(SchurStep)) &&
      (step < StepWidth'(SchurStep + Pairs)) && !zero_q;
  assign pair_issue = schur_issue ? PairWidth'(step - StepWidth'(SchurStep)) : '0;
  assign pair_update = PairWidth'(step - StepWidth'(UpdateStep));
  assign lq_issue = ctx_q.lq[off_index(PairRow[pair_issue], 2'(K))];
  assign s_issue = ctx_q.off[off_index(PairCol[pair_issue], 2'(K))];

  ckd_wgt_cmul_wide #(
      .AWidth(LWidth),
      .BWidth(DiagWidth)
  ) u_schur (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i (schur_issue),
      .enable_i(1'b1),
      .conj_i  (1'b1),
      .a_re_i (lq_issue.re),
      .a_im_i (lq_issue.im),
      .b_re_i (s_issue.re),
      .b_im_i (s_issue.im),
      .re_o   (schur_re),
      .im_o   (schur_im)
  );

  ckd_wgt_shift #(
      .InWidth   (SchurWidth),
      .OutWidth  (RoundedWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_schur_round_re (
      .value_i(schur_re),
      .shift_i({1'b0, f_shift_q}),
      .value_o(rounded_re)
  );

  ckd_wgt_shift #(
      .InWidth   (SchurWidth),
      .OutWidth  (RoundedWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_schur_round_im (
      .value_i(schur_im),
      .shift_i({1'b0, f_shift_q}),
      .value_o(rounded_im)
  );

  always_ff @(posedge clk_i) begin
    if (run && step >= StepWidth'(RoundStep) && step < StepWidth'(RoundStep + Pairs)) begin
      rounded_re_q <= rounded_re;
      rounded_im_q <= rounded_im;
    end
  end

  function automatic logic signed [DiagWidth-1:0] subtract_sat(
      logic signed [DiagWidth-1:0] value, logic signed [RoundedWidth-1:0] amount);
    logic signed [RoundedWidth:0] difference;
    difference = (RoundedWidth + 1)'(value) - (RoundedWidth + 1)'(amount);
    if (!difference[RoundedWidth] && (difference[RoundedWidth-1:DiagWidth-1] != '0)) begin
      return DiagWidth'(32'h7fff_ffff);
    end else if (difference[RoundedWidth] && (difference[RoundedWidth-1:DiagWidth-1] != '1)) begin
      return DiagWidth'(32'h8000_0000);
    end
    return difference[DiagWidth-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_q <= in_i;
    end else if (run) begin
      if (step >= StepWidth'(ColumnDone) && step < StepWidth'(ColumnDone + Column)) begin
        if (zero_q) begin
          ctx_q.lq[off_index(column_row_out, 2'(K))] <= '0;
        end else begin
          ctx_q.lq[off_index(column_row_out, 2'(K))].re <= lq_re;
          ctx_q.lq[off_index(column_row_out, 2'(K))].im <= lq_im;
        end
      end
      if (step >= StepWidth'(UpdateStep) && !zero_q) begin
        if (PairRow[pair_update] == PairCol[pair_update]) begin
          ctx_q.diag[PairRow[pair_update]] <=
              subtract_sat(ctx_q.diag[PairRow[pair_update]], rounded_re_q);
        end else begin
          ctx_q.off[off_index(
              PairRow[pair_update], PairCol[pair_update]
          )].re <= subtract_sat(
              ctx_q.off[off_index(PairRow[pair_update], PairCol[pair_update])].re, rounded_re_q
          );
          ctx_q.off[off_index(
              PairRow[pair_update], PairCol[pair_update]
          )].im <= subtract_sat(
              ctx_q.off[off_index(PairRow[pair_update], PairCol[pair_update])].im, rounded_im_q
          );
        end
      end
    end
  end

  assign out_o = ctx_q;

`ifndef SYNTHESIS
  column_before_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) SchurStep >= ColumnDone + Column)
  else $error("ckd_wgt_update: schur issued before its column");
`endif

endmodule
