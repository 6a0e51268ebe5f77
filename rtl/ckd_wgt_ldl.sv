module ckd_wgt_ldl
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
  import ckd_wgt_ldl_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input matrix_t in_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output factor_t out_o,
    output logic busy_o
);

  // only the fields of this stage are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job = built_lanes(job_i, Cfg.NumAntennas, Cfg.NumLayers);

  localparam int unsigned StepWidth = unsigned'($clog2(LdlSteps));
  localparam int unsigned SlotWidth = unsigned'($clog2(LdlSlots));
  localparam int unsigned PivotStages = 13;
  localparam int unsigned AlignStage = 1;
  localparam int unsigned SeedStage = 2;
  localparam int unsigned RecipLatency = 5;
  localparam int unsigned MulLatency = 2;
  localparam int unsigned ErrorStage = SeedStage + RecipLatency;
  localparam int unsigned ErrorDone = ErrorStage + MulLatency;
  localparam int unsigned RefineStage = ErrorDone + 1;
  localparam int unsigned RefineDone = RefineStage + MulLatency;
  localparam int unsigned ResultStage = RefineDone + 1;
  localparam int unsigned ColumnStages = MulLatency + 1;
  localparam int unsigned SchurStages = MulLatency + 2;
  localparam int unsigned ErrorWidth = 48;
  localparam int unsigned LzcWidth = unsigned'($clog2(DiagWidth + 1));
  localparam int unsigned ColumnWidth = DiagWidth + RecipWidth + 1;
  localparam int unsigned SchurWidth = LWidth + DiagWidth + 1;
  localparam int unsigned RoundedWidth = SchurWidth - 6;
  localparam int unsigned ArrayWidth = DiagWidth + RecipWidth + 2;

  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    logic [1:0] row;
    logic [1:0] col;
    logic [1:0] k;
  } issued_t;

  if (LdlChain > LdlSlots * LdlSteps - 1) begin : g_chain_check
    $error("ckd_wgt_ldl: the op table runs past the frames of a solve");
  end

  logic [StepWidth-1:0] step_q;
  logic [SlotWidth-1:0] head_q;
  logic [LdlSlots-1:0] full_q;
  logic last_in_q;
  logic [SlotWidth-1:0] oldest;
  logic [SlotWidth-1:0] entering;
  logic running;
  logic frame_end;
  logic wait_input;
  logic frame_go;
  logic advance;
  pass_t pass_q[LdlSlots];
  logic [Size-1:0][DiagWidth-1:0] diag_q[LdlSlots];
  c32_t [OffEntries-1:0] off_q[LdlSlots];
  c24_t [OffEntries-1:0] lq_q[LdlSlots];
  logic [Size-1:0][RecipWidth-1:0] y_q[LdlSlots];
  logic [Size-1:0][PivotExpWidth-1:0] b_q[LdlSlots];

  // the newest solve sits in slot head_q and a solve of age a in slot head_q - a
  function automatic logic [SlotWidth-1:0] slot_of(logic [SlotWidth-1:0] head, logic [1:0] age);
    logic [SlotWidth:0] slot;
    slot = (SlotWidth + 1)'(head) + (SlotWidth + 1)'(LdlSlots) - (SlotWidth + 1)'(age);
    if (slot >= (SlotWidth + 1)'(LdlSlots)) begin
      slot = slot - (SlotWidth + 1)'(LdlSlots);
    end
    return slot[SlotWidth-1:0];
  endfunction

  // frame control as in ckd_wgt_subst
  assign oldest = slot_of(head_q, 2'(LdlSlots - 1));
  assign entering = oldest;
  assign running = full_q != '0;
  assign frame_end = running && (step_q == StepWidth'(LdlSteps - 1));
  assign wait_input = full_q[head_q] && !in_valid_i && !last_in_q;
  assign frame_go = frame_end && !wait_input;
  assign advance = !running || (frame_go && (!full_q[oldest] || out_ready_i));
  assign in_ready_o = advance;
  assign out_valid_o = full_q[oldest] && frame_go;
  assign busy_o = running;

  always_comb begin
    out_o.pass = pass_q[oldest];
    out_o.lq = lq_q[oldest];
    out_o.y = y_q[oldest];
    out_o.b = b_q[oldest];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      head_q <= '0;
      full_q <= '0;
      last_in_q <= 1'b0;
    end else if (flush_i) begin
      step_q <= '0;
      head_q <= '0;
      full_q <= '0;
      last_in_q <= 1'b0;
    end else if (advance) begin
      step_q <= '0;
      head_q <= entering;
      full_q[entering] <= in_valid_i;
      if (in_valid_i) begin
        last_in_q <= in_i.pass.tag.last_prb && in_i.pass.tag.last_segment;
      end
    end else if (running && !frame_end) begin
      step_q <= step_q + 1'b1;
    end
  end

  // table lookup per unit; ops that touch an unused antenna are not issued
  function automatic issued_t lookup(ldl_op_t op, logic [SlotWidth-1:0] head,
                                     logic [LdlSlots-1:0] full, logic [MaxAntennas-1:0] antennas);
    issued_t issued;
    issued.slot = slot_of(head, op.age);
    issued.row = op.row;
    issued.col = op.col;
    issued.k = op.k;
    issued.valid = op.valid && full[issued.slot] && antennas[op.row] && antennas[op.col] &&
        antennas[op.k];
    return issued;
  endfunction

  issued_t pivot_issue;
  issued_t column_issue;
  issued_t schur_issue;

  assign pivot_issue  = lookup(PivotOps[step_q], head_q, full_q, job.antenna_enable);
  assign column_issue = lookup(ColumnOps[step_q], head_q, full_q, job.antenna_enable);
  assign schur_issue  = lookup(SchurOps[step_q], head_q, full_q, job.antenna_enable);

  // pivot: b = bitlen(D), Dn = D << (31 - b), y = usat(recip(Dn >> 15), 16),
  // e = 2^46 - Dn y, Y = usat(y 2^16 + rnd(y e, 30), 32)
  issued_t [PivotStages-1:0] pivot_q;
  logic [PivotStages-1:0][PivotExpWidth-1:0] pivot_b_q;
  logic [PivotStages-1:0] pivot_zero_q;
  logic [DiagWidth-1:0] pivot_diag_q;
  logic [ErrorStage:SeedStage][DiagWidth-1:0] pivot_dn_q;
  logic [ResultStage:ErrorStage+1][15:0] pivot_y_q;
  logic signed [ErrorWidth-1:0] pivot_e_q;
  logic signed [ErrorWidth+17:0] pivot_correction_q;
  logic [DiagWidth-1:0] pivot_diag;
  logic [LzcWidth-1:0] pivot_leading;
  logic pivot_diag_zero;
  logic recip_valid;
  logic [16:0] recip_out;
  logic [15:0] recip_y;
  logic signed [DiagWidth+17:0] product_error;
  logic signed [ErrorWidth+16:0] product_refine;
  logic signed [ErrorWidth+17:0] refined;

  assign pivot_diag = diag_q[pivot_issue.slot][pivot_issue.k];

  ckd_lzc #(
      .Width(DiagWidth)
  ) u_pivot_lzc (
      .value_i(pivot_diag),
      .count_o(pivot_leading),
      .zero_o (pivot_diag_zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pivot_q <= '0;
    end else if (flush_i) begin
      pivot_q <= '0;
    end else begin
      pivot_q <= {pivot_q[PivotStages-2:0], pivot_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pivot_b_q <= {
      pivot_b_q[PivotStages-2:0], PivotExpWidth'(DiagWidth) - PivotExpWidth'(pivot_leading)
    };
    pivot_zero_q <= {pivot_zero_q[PivotStages-2:0], pivot_diag[DiagWidth-1] || pivot_diag_zero};
    pivot_diag_q <= pivot_diag;
    pivot_dn_q <= {
      pivot_dn_q[ErrorStage-1:SeedStage],
      pivot_diag_q << (PivotExpWidth'(31) - pivot_b_q[AlignStage-1])
    };
    pivot_y_q <= {pivot_y_q[ResultStage-1:ErrorStage+1], recip_y};
    pivot_e_q <= ErrorWidth'(((DiagWidth + 18)'(1) <<< 46) - product_error);
    pivot_correction_q <= ((ErrorWidth + 18)'(product_refine) + (ErrorWidth + 18)'(1 << 29)) >>> 30;
  end

  ckd_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .flush_i(flush_i),
      .valid_i(pivot_q[SeedStage-1].valid && !pivot_zero_q[SeedStage-1]),
      .x_i    (pivot_dn_q[SeedStage][30:15]),
      .valid_o(recip_valid),
      .y_o    (recip_out)
  );

  assign recip_y = inverse_clamp(recip_out);

  ckd_wgt_mul #(
      .AWidth(DiagWidth + 1),
      .BWidth(17),
      .Stages(MulLatency)
  ) u_error (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(pivot_q[ErrorStage-1].valid && !pivot_zero_q[ErrorStage-1]),
      .a_i    ({1'b0, pivot_dn_q[ErrorStage]}),
      .b_i    ({1'b0, recip_y}),
      .p_o    (product_error)
  );

  ckd_wgt_mul #(
      .AWidth(ErrorWidth),
      .BWidth(17),
      .Stages(MulLatency)
  ) u_refine (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(pivot_q[RefineStage-1].valid && !pivot_zero_q[RefineStage-1]),
      .a_i    (pivot_e_q),
      .b_i    ({1'b0, pivot_y_q[RefineStage]}),
      .p_o    (product_refine)
  );

  assign refined = $signed(
      {{(ErrorWidth - 14) {1'b0}}, pivot_y_q[ResultStage], 16'h0}
  ) + pivot_correction_q;

  // column and schur ops share one complex multiplier, on steps of the op
  // table that never meet; a column op is S_ik (Y_k + 0j), a schur op is
  // Lq_ik conj(S_jk)
  // the units read only the fields they need at each stage
  /* verilator lint_off UNUSEDSIGNAL */
  issued_t [ColumnStages-1:0] column_q;
  issued_t [SchurStages-1:0] schur_q;
  c32_t column_s;
  logic [RecipWidth-1:0] column_y;
  c24_t schur_l;
  c32_t schur_s;
  logic array_conj;
  logic signed [DiagWidth-1:0] array_a_re;
  logic signed [DiagWidth-1:0] array_a_im;
  logic signed [RecipWidth:0] array_b_re;
  logic signed [RecipWidth:0] array_b_im;
  logic signed [ArrayWidth-1:0] array_re;
  logic signed [ArrayWidth-1:0] array_im;
  issued_t column_done;
  issued_t schur_round;
  issued_t schur_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign column_s = off_q[column_issue.slot][off_index(column_issue.row, column_issue.k)];
  assign column_y = y_q[column_issue.slot][column_issue.k];
  assign schur_l = lq_q[schur_issue.slot][off_index(schur_issue.row, schur_issue.k)];
  assign schur_s = off_q[schur_issue.slot][off_index(schur_issue.col, schur_issue.k)];
  assign column_done = column_q[ColumnStages-1];
  assign schur_round = schur_q[MulLatency];
  assign schur_done = schur_q[MulLatency+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_q <= '0;
      schur_q  <= '0;
    end else if (flush_i) begin
      column_q <= '0;
      schur_q  <= '0;
    end else begin
      column_q <= {column_q[ColumnStages-2:0], column_issue};
      schur_q  <= {schur_q[SchurStages-2:0], schur_issue};
    end
  end

  always_comb begin
    if (column_issue.valid) begin
      array_conj = 1'b0;
      array_a_re = column_s.re;
      array_a_im = column_s.im;
      array_b_re = {1'b0, column_y};
      array_b_im = '0;
    end else begin
      array_conj = 1'b1;
      array_a_re = DiagWidth'(schur_l.re);
      array_a_im = DiagWidth'(schur_l.im);
      array_b_re = (RecipWidth + 1)'(schur_s.re);
      array_b_im = (RecipWidth + 1)'(schur_s.im);
    end
  end

  ckd_wgt_cmul_wide #(
      .AWidth   (DiagWidth),
      .BWidth   (RecipWidth + 1),
      .MulStages(MulLatency)
  ) u_array (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(column_issue.valid || schur_issue.valid),
      .conj_i (array_conj),
      .a_re_i (array_a_re),
      .a_im_i (array_a_im),
      .b_re_i (array_b_re),
      .b_im_i (array_b_im),
      .re_o   (array_re),
      .im_o   (array_im)
  );

  // column of L: Lq_ik = sat(rnd(S_ik Y_k, s_k), 24)
  logic signed [LWidth-1:0] lq_re;
  logic signed [LWidth-1:0] lq_im;
  logic [PivotExpWidth-1:0] column_shift_amount;

  assign column_shift_amount = column_shift(b_q[column_done.slot][column_done.k]);

  ckd_wgt_shift #(
      .InWidth   (ColumnWidth),
      .OutWidth  (LWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_column_round_re (
      .value_i(ColumnWidth'(array_re)),
      .shift_i({1'b0, column_shift_amount}),
      .value_o(lq_re)
  );

  ckd_wgt_shift #(
      .InWidth   (ColumnWidth),
      .OutWidth  (LWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_column_round_im (
      .value_i(ColumnWidth'(array_im)),
      .shift_i({1'b0, column_shift_amount}),
      .value_o(lq_im)
  );

  // schur update: S_ij = sat(S_ij - rnd(Lq_ik conj(S_jk), f_k), 32)
  logic signed [SchurWidth-1:0] schur_re;
  logic signed [SchurWidth-1:0] schur_im;
  logic signed [RoundedWidth-1:0] rounded_re;
  logic signed [RoundedWidth-1:0] rounded_im;
  logic signed [RoundedWidth-1:0] rounded_re_q;
  logic signed [RoundedWidth-1:0] rounded_im_q;
  logic [PivotExpWidth-1:0] schur_shift_amount;

  assign schur_re = SchurWidth'(array_re);
  assign schur_im = SchurWidth'(array_im);
  assign schur_shift_amount = row_shift(b_q[schur_round.slot][schur_round.k]);

  ckd_wgt_shift #(
      .InWidth   (SchurWidth),
      .OutWidth  (RoundedWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_schur_round_re (
      .value_i(schur_re),
      .shift_i({1'b0, schur_shift_amount}),
      .value_o(rounded_re)
  );

  ckd_wgt_shift #(
      .InWidth   (SchurWidth),
      .OutWidth  (RoundedWidth),
      .ShiftWidth(PivotExpWidth + 1),
      .MaxLeft   (0)
  ) u_schur_round_im (
      .value_i(schur_im),
      .shift_i({1'b0, schur_shift_amount}),
      .value_o(rounded_im)
  );

  always_ff @(posedge clk_i) begin
    if (schur_round.valid) begin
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

  // slot storage: the entering solve, then the results of each unit
  /* verilator lint_off UNUSEDSIGNAL */
  issued_t pivot_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pivot_done = pivot_q[ResultStage-1];

  always_ff @(posedge clk_i) begin
    if (advance && in_valid_i) begin
      pass_q[entering] <= in_i.pass;
      diag_q[entering] <= in_i.diag;
      off_q[entering] <= in_i.off;
      lq_q[entering] <= '0;
      y_q[entering] <= '0;
      b_q[entering] <= '0;
    end
    if (pivot_done.valid) begin
      if (pivot_zero_q[ResultStage-1]) begin
        y_q[pivot_done.slot][pivot_done.k] <= '0;
        b_q[pivot_done.slot][pivot_done.k] <= '0;
      end else begin
        if (refined[ErrorWidth+17]) begin
          y_q[pivot_done.slot][pivot_done.k] <= '0;
        end else if (refined[ErrorWidth+16:RecipWidth] != '0) begin
          y_q[pivot_done.slot][pivot_done.k] <= '1;
        end else begin
          y_q[pivot_done.slot][pivot_done.k] <= refined[RecipWidth-1:0];
        end
        b_q[pivot_done.slot][pivot_done.k] <= pivot_b_q[ResultStage-1];
      end
    end
    if (column_done.valid) begin
      lq_q[column_done.slot][off_index(column_done.row, column_done.k)].re <= lq_re;
      lq_q[column_done.slot][off_index(column_done.row, column_done.k)].im <= lq_im;
    end
    if (schur_done.valid) begin
      if (schur_done.row == schur_done.col) begin
        diag_q[schur_done.slot][schur_done.row] <=
            subtract_sat(diag_q[schur_done.slot][schur_done.row], rounded_re_q);
      end else begin
        off_q[schur_done.slot][off_index(
            schur_done.row, schur_done.col
        )].re <= subtract_sat(
            off_q[schur_done.slot][off_index(schur_done.row, schur_done.col)].re, rounded_re_q
        );
        off_q[schur_done.slot][off_index(
            schur_done.row, schur_done.col
        )].im <= subtract_sat(
            off_q[schur_done.slot][off_index(schur_done.row, schur_done.col)].im, rounded_im_q
        );
      end
    end
  end

`ifndef SYNTHESIS
  logic oldest_pending;

  always_comb begin
    oldest_pending = 1'b0;
    for (int unsigned n = 0; n < PivotStages; n++) begin
      oldest_pending |= pivot_q[n].valid && pivot_q[n].slot == oldest;
    end
    for (int unsigned n = 0; n < ColumnStages; n++) begin
      oldest_pending |= column_q[n].valid && column_q[n].slot == oldest;
    end
    for (int unsigned n = 0; n < SchurStages; n++) begin
      oldest_pending |= schur_q[n].valid && schur_q[n].slot == oldest;
    end
  end

  seed_ready_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pivot_q[ErrorStage-1].valid && !pivot_zero_q[ErrorStage-1] |-> recip_valid)
  else $error("ckd_wgt_ldl: reciprocal late");

  mantissa_normalised :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pivot_q[SeedStage-1].valid && !pivot_zero_q[SeedStage-1] |->
      pivot_dn_q[SeedStage][30] && !pivot_dn_q[SeedStage][31])
  else $error("ckd_wgt_ldl: pivot mantissa not normalised");

  error_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pivot_q[RefineStage-1].valid && !pivot_zero_q[RefineStage-1] |->
      (pivot_e_q < (ErrorWidth'(1) <<< 40)) && (pivot_e_q > -(ErrorWidth'(1) <<< 40)))
  else $error("ckd_wgt_ldl: newton error out of range");

  unused_antenna_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pivot_issue.valid || column_issue.valid || schur_issue.valid) |->
      (!pivot_issue.valid || job.antenna_enable[pivot_issue.k]) &&
      (!column_issue.valid || job.antenna_enable[column_issue.row]) &&
      (!schur_issue.valid || (job.antenna_enable[schur_issue.row] &&
                              job.antenna_enable[schur_issue.col])))
  else $error("ckd_wgt_ldl: op issued on an unused antenna");

  array_ops_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(column_issue.valid && schur_issue.valid))
  else $error("ckd_wgt_ldl: column and schur ops on one step");

  no_issue_at_frame_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_end |-> !pivot_issue.valid && !column_issue.valid && !schur_issue.valid)
  else $error("ckd_wgt_ldl: op issued on the waiting step");

  oldest_done_when_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o |-> !oldest_pending)
  else $error("ckd_wgt_ldl: solve handed on before its last op");

  result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("ckd_wgt_ldl: result changed before it was taken");

  // reciprocal operands owed a result since the last flush
  logic [2:0] recip_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_owed_q <= '0;
    end else if (flush_i) begin
      recip_owed_q <= '0;
    end else begin
      recip_owed_q <= recip_owed_q + 3'(u_recip.valid_i) - 3'(recip_valid);
    end
  end

  recip_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_valid |-> recip_owed_q != '0)
  else $error("ckd_wgt_ldl: reciprocal result of an operand from before the last flush");
`endif

endmodule
