// the job carries fields for other units
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
module ckd_llr_report
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  job_t         job_i,
    input  logic         active_i,
    input  logic         start_valid_i,
    output logic         start_ready_o,
    input  report_sums_t sums_i,
    input  slope_t       slope_i,
    output logic         report_valid_o,
    input  logic         report_ready_i,
    output report_t      report_o,
    output logic         idle_o
);
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned SumWidth = 48;
  localparam int unsigned BitlenWidth = 6;
  localparam int unsigned MantissaIndexWidth = 7;
  localparam int unsigned LogTableSize = 128;
  localparam int unsigned LogWidth = 18;
  localparam int unsigned DbAccWidth = 24;
  localparam int unsigned DbWidth = 17;
  localparam int unsigned ReportWidth = 16;
  localparam int unsigned DiffWidth = 20;
  localparam int unsigned HalfWidth = 17;
  localparam int unsigned HalfProductWidth = 2 * HalfWidth;
  localparam int unsigned CfoProductWidth = 49;
  localparam int unsigned HzProductWidth = 32;
  localparam int unsigned TimingWidth = 26;
  localparam int unsigned LogDepth = 4;
  localparam int unsigned CfoDepth = 6;
  localparam int unsigned OpWidth = 4;
  localparam int unsigned StepWidth = 3;
  localparam int unsigned ReadSteps = 2 * NumLayers;
  localparam int unsigned RecipStages = 5;
  localparam logic [StepWidth-1:0] PrepLastStep = StepWidth'(RecipStages + 1);
  localparam logic [StepWidth-1:0] RunLastStep = StepWidth'(ReadSteps - 1);
  localparam logic [OpWidth-1:0] SinrCountOp = OpWidth'(0);
  localparam logic [OpWidth-1:0] RsrpCountOp = OpWidth'(1);
  localparam logic [OpWidth-1:0] FirstSinrOp = OpWidth'(2);
  localparam logic [OpWidth-1:0] FirstRsrpOp = OpWidth'(2 + NumLayers);
  localparam logic [DbAccWidth-1:0] Log2Step = DbAccWidth'(197283);
  localparam logic signed [DbWidth-1:0] DbZero = -DbWidth'(32768);
  localparam logic signed [DiffWidth-1:0] SinrOffset = DiffWidth'(6165);
  localparam logic signed [DiffWidth-1:0] RsrpOffset = DiffWidth'(22348);
  localparam logic signed [DiffWidth-1:0] ReportMax = DiffWidth'(32767);
  localparam logic signed [DiffWidth-1:0] ReportMin = -DiffWidth'(32768);
  localparam logic [14:0] HzPerStep = 15'd28000;
  localparam real Ln10 = 2.302585092994046;

  typedef logic [LogTableSize-1:0][LogWidth-1:0] log_table_t;

  // round(2^16 * 10 log10(1 + (i + 0.5) / 128))
  // elaboration evaluates the function into a constant, so it never runs in simulation
  /* verilator coverage_off */
  function automatic log_table_t build_log_table();
    log_table_t entries;
    for (int unsigned i = 0; i < LogTableSize; i++) begin
      real value;
      value = 65536.0 * 10.0 * $ln(1.0 + (real'(i) + 0.5) / 128.0) / Ln10;
      entries[i] = LogWidth'(longint'($floor(value + 0.5)));
    end
    return entries;
  endfunction
  /* verilator coverage_on */

  localparam log_table_t LogTable = build_log_table();

  typedef enum logic [2:0] {
    ReportIdle,
    ReportPrep,
    ReportReady,
    ReportRun,
    ReportRelease,
    ReportDrain,
    ReportDone
  } report_state_e;

  // The job constants (the decibels of the two counts and the reciprocal of
  // the prb count) are formed once the job's first transfer arrives. The last
  // transfer then waits at the input for the two steps per layer in which its
  // sums and slope are read, so they are never copied.
  report_state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic prep_first;
  logic run_first;
  logic start_fire;
  logic pipes_empty;

  assign prep_first = (state_q == ReportIdle) && active_i;
  assign run_first = (state_q == ReportReady) && start_valid_i;
  assign start_ready_o = (state_q == ReportRelease);
  assign start_fire = start_valid_i && start_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ReportIdle;
      step_q  <= '0;
    end else if (flush_i) begin
      state_q <= ReportIdle;
      step_q  <= '0;
    end else begin
      case (state_q)
        ReportIdle: begin
          if (prep_first) begin
            state_q <= ReportPrep;
            step_q  <= '0;
          end
        end
        ReportPrep: begin
          step_q <= step_q + 1'b1;
          if (step_q == PrepLastStep) begin
            state_q <= ReportReady;
          end
        end
        ReportReady: begin
          if (run_first) begin
            state_q <= ReportRun;
            step_q  <= '0;
          end
        end
        ReportRun: begin
          step_q <= step_q + 1'b1;
          if (step_q == RunLastStep) begin
            state_q <= ReportRelease;
          end
        end
        ReportRelease: begin
          if (start_fire) begin
            state_q <= ReportDrain;
          end
        end
        ReportDrain: begin
          if (pipes_empty) begin
            state_q <= ReportDone;
          end
        end
        ReportDone: begin
          if (report_ready_i) begin
            state_q <= ReportIdle;
          end
        end
        default: state_q <= ReportIdle;
      endcase
    end
  end

  // job constants: prb count times segments, and times positions and antennas
  logic [MaxPositions-1:0] segment_mask;
  logic [2:0] segments;
  logic [2:0] antennas;
  logic [PrbWidth+2:0] sinr_count_q;
  logic [PrbWidth+4:0] rsrp_count_q;

  always_comb begin
    segment_mask = '0;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (job_i.symbol_map[symbol].data) begin
        segment_mask[job_i.symbol_map[symbol].position] = 1'b1;
      end
    end
    segments = '0;
    antennas = '0;
    for (int unsigned position = 0; position < MaxPositions; position++) begin
      segments += 3'(segment_mask[position]);
    end
    for (int unsigned antenna = 0; antenna < NumAntennas; antenna++) begin
      antennas += 3'(job_i.antenna_enable[antenna]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_first) begin
      sinr_count_q <= (PrbWidth + 3)'(job_i.prb_count) * (PrbWidth + 3)'(segments);
      rsrp_count_q <= (PrbWidth + 5)'(job_i.prb_count) * (PrbWidth + 5)'(job_i.num_positions) *
          (PrbWidth + 5)'(antennas);
    end
  end

  // decibel pipeline, one operand per step: the counts in the first two
  // steps of the preparation, the sums in the two steps per layer of the run
  logic log_issue;
  logic [OpWidth-1:0] log_op;
  logic [SumWidth-1:0] log_operand;
  logic [LogDepth-1:0] log_valid_q;
  logic [LogDepth-1:0][OpWidth-1:0] log_op_q;
  logic [SumWidth-1:0] log_operand_q;
  logic log_zero;
  logic [$clog2(SumWidth+1)-1:0] log_leading;
  logic log_zero1_q;
  logic log_zero2_q;
  logic [BitlenWidth-1:0] log_bitlen1_q;
  logic [MantissaIndexWidth-1:0] log_index1_q;
  logic [DbAccWidth-1:0] log_octave2_q;
  logic [LogWidth-1:0] log_fraction2_q;
  logic signed [DbWidth-1:0] log_result3_q;
  logic signed [DbWidth-1:0] sinr_count_db_q;
  logic signed [DbWidth-1:0] rsrp_count_db_q;

  assign log_issue = ((state_q == ReportPrep) && (step_q < StepWidth'(2))) ||
      (state_q == ReportRun);
  assign log_op = (state_q == ReportRun) ? FirstSinrOp + OpWidth'(step_q) : OpWidth'(step_q);

  always_comb begin
    log_operand = '0;
    if (log_op == SinrCountOp) begin
      log_operand = SumWidth'(sinr_count_q);
    end
    if (log_op == RsrpCountOp) begin
      log_operand = SumWidth'(rsrp_count_q);
    end
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (log_op == FirstSinrOp + OpWidth'(layer)) begin
        log_operand = SumWidth'(sums_i.sinr[layer]);
      end
      if (log_op == FirstRsrpOp + OpWidth'(layer)) begin
        log_operand = sums_i.rsrp[layer];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= '0;
    end else if (flush_i) begin
      log_valid_q <= '0;
    end else begin
      log_valid_q <= {log_valid_q[LogDepth-2:0], log_issue};
    end
  end

  // operand
  always_ff @(posedge clk_i) begin
    if (log_issue) begin
      log_op_q[0]   <= log_op;
      log_operand_q <= log_operand;
    end
  end

  ckd_lzc #(
      .Width(SumWidth)
  ) u_lzc (
      .value_i(log_operand_q),
      .count_o(log_leading),
      .zero_o (log_zero)
  );

  // leading one and 8-bit mantissa
  always_ff @(posedge clk_i) begin
    if (log_valid_q[0]) begin
      log_op_q[1] <= log_op_q[0];
      log_zero1_q <= log_zero;
      log_bitlen1_q <= BitlenWidth'(SumWidth - log_leading);
      log_index1_q <= MantissaIndexWidth'((log_operand_q << log_leading) >>
                                          (SumWidth - 1 - MantissaIndexWidth));
    end
  end

  // octave and table
  always_ff @(posedge clk_i) begin
    if (log_valid_q[1]) begin
      log_op_q[2] <= log_op_q[1];
      log_zero2_q <= log_zero1_q;
      log_octave2_q <= DbAccWidth'(log_bitlen1_q - 1'b1) * Log2Step;
      log_fraction2_q <= LogTable[log_index1_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid_q[2]) begin
      log_op_q[3] <= log_op_q[2];
      log_result3_q <= log_zero2_q ? DbZero : DbWidth'(
          (log_octave2_q + DbAccWidth'(log_fraction2_q) + DbAccWidth'(1 << 7)) >> 8);
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid_q[3] && (log_op_q[3] == SinrCountOp)) begin
      sinr_count_db_q <= log_result3_q;
    end
    if (log_valid_q[3] && (log_op_q[3] == RsrpCountOp)) begin
      rsrp_count_db_q <= log_result3_q;
    end
  end

  // every sum becomes its field as it leaves the pipeline
  function automatic logic signed [ReportWidth-1:0] decibel_report(
      input logic signed [DbWidth-1:0] value, input logic signed [DbWidth-1:0] count,
      input logic signed [DiffWidth-1:0] offset);
    logic signed [  DiffWidth-1:0] difference;
    logic signed [ReportWidth-1:0] result;
    difference = DiffWidth'(value) - DiffWidth'(count) - offset;
    if (difference > ReportMax) result = ReportMax[ReportWidth-1:0];
    else if (difference < ReportMin) result = ReportMin[ReportWidth-1:0];
    else result = difference[ReportWidth-1:0];
    return result;
  endfunction

  logic log_sum;
  logic log_rsrp;
  logic [1:0] log_layer;
  logic signed [ReportWidth-1:0] log_field;

  assign log_sum = log_valid_q[3] && (log_op_q[3] >= FirstSinrOp);
  assign log_rsrp = (log_op_q[3] >= FirstRsrpOp);
  assign log_layer = 2'(log_op_q[3] - (log_rsrp ? FirstRsrpOp : FirstSinrOp));
  assign log_field = log_rsrp ? decibel_report(
      log_result3_q, rsrp_count_db_q, RsrpOffset
  ) : decibel_report(
      log_result3_q, sinr_count_db_q, SinrOffset
  );

  // mean cfo phase: reciprocal of the prb count
  logic [3:0] prb_bitlen;
  logic [15:0] prb_mantissa;
  logic recip_valid;
  logic [16:0] recip_value;
  logic [16:0] recip_q;

  always_comb begin
    prb_bitlen = '0;
    for (int unsigned bit_index = 0; bit_index < PrbWidth; bit_index++) begin
      if (job_i.prb_count[bit_index]) begin
        prb_bitlen = 4'(bit_index + 1);
      end
    end
    prb_mantissa = 16'(job_i.prb_count) << (5'd16 - 5'(prb_bitlen));
  end

  ckd_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (state_q == ReportPrep),
      .flush_i(flush_i),
      .valid_i((state_q == ReportPrep) && (step_q == '0)),
      .x_i    (prb_mantissa),
      .valid_o(recip_valid),
      .y_o    (recip_value)
  );

  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      recip_q <= recip_value;
    end
  end

  // cfo per layer: sum * y from its two halves on one multiplier, round by
  // 15 + bN, then to Hz
  logic cfo_issue;
  logic [1:0] cfo_layer;
  logic cfo_high;
  logic signed [31:0] cfo_sum;
  logic [1:0] cfo_valid_q;
  logic [CfoDepth-3:0] cfo_post_q;
  logic [CfoDepth-1:0][1:0] cfo_layer_q;
  logic [1:0] cfo_high_q;
  logic signed [HalfWidth-1:0] cfo_half_q;
  logic signed [HalfProductWidth-1:0] cfo_part_q;
  logic signed [HalfProductWidth-1:0] cfo_low_q;
  logic signed [CfoProductWidth-1:0] cfo_product_q;
  logic signed [CfoProductWidth-1:0] cfo_floor_q;
  logic signed [ReportWidth-1:0] cfo_mean_q;
  logic signed [HzProductWidth-1:0] cfo_hz_q;

  assign cfo_issue = (state_q == ReportRun);
  assign cfo_layer = step_q[2:1];
  assign cfo_high  = step_q[0];

  always_comb begin
    cfo_sum = '0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (cfo_layer == 2'(layer)) begin
        cfo_sum = $signed(sums_i.cfo[layer]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfo_valid_q <= '0;
      cfo_post_q  <= '0;
    end else if (flush_i) begin
      cfo_valid_q <= '0;
      cfo_post_q  <= '0;
    end else begin
      cfo_valid_q <= {cfo_valid_q[0], cfo_issue};
      cfo_post_q  <= {cfo_post_q[CfoDepth-4:0], cfo_valid_q[1] && cfo_high_q[1]};
    end
  end

  function automatic logic signed [ReportWidth-1:0] saturate_report(
      input logic signed [CfoProductWidth-1:0] value);
    logic signed [ReportWidth-1:0] result;
    if (value > CfoProductWidth'(ReportMax)) result = ReportMax[ReportWidth-1:0];
    else if (value < CfoProductWidth'(ReportMin)) result = ReportMin[ReportWidth-1:0];
    else result = value[ReportWidth-1:0];
    return result;
  endfunction

  always_ff @(posedge clk_i) begin
    // low half unsigned, then the signed high half
    if (cfo_issue) begin
      cfo_half_q <= cfo_high ? HalfWidth'($signed(cfo_sum[31:16])) : $signed({1'b0, cfo_sum[15:0]});
      cfo_high_q[0] <= cfo_high;
      cfo_layer_q[0] <= cfo_layer;
    end
    if (cfo_valid_q[0]) begin
      cfo_part_q <= HalfProductWidth'(cfo_half_q) * HalfProductWidth'($signed({1'b0, recip_q}));
      cfo_high_q[1] <= cfo_high_q[0];
      cfo_layer_q[1] <= cfo_layer_q[0];
    end
    if (cfo_valid_q[1] && !cfo_high_q[1]) begin
      cfo_low_q <= cfo_part_q;
    end
    if (cfo_valid_q[1] && cfo_high_q[1]) begin
      cfo_product_q  <= (CfoProductWidth'(cfo_part_q) <<< 16) + CfoProductWidth'(cfo_low_q);
      cfo_layer_q[2] <= cfo_layer_q[1];
    end
    // rnd(x, 15 + bN) as a floor shift by one less, then add one and halve
    if (cfo_post_q[0]) begin
      cfo_floor_q <= cfo_product_q >>> (5'd14 + 5'(prb_bitlen));
      cfo_layer_q[3] <= cfo_layer_q[2];
    end
    if (cfo_post_q[1]) begin
      cfo_mean_q <= saturate_report((cfo_floor_q + CfoProductWidth'(1)) >>> 1);
      cfo_layer_q[4] <= cfo_layer_q[3];
    end
    if (cfo_post_q[2]) begin
      cfo_hz_q <= HzProductWidth'(cfo_mean_q) * HzProductWidth'($signed({1'b0, HzPerStep}));
      cfo_layer_q[5] <= cfo_layer_q[4];
    end
  end

  assign pipes_empty = (log_valid_q == '0) && (cfo_valid_q == '0) && (cfo_post_q == '0);

  function automatic logic signed [ReportWidth-1:0] timing_report(input phase24_t slope);
    logic signed [TimingWidth-1:0] rounded;
    logic signed [ReportWidth-1:0] result;
    rounded = (-TimingWidth'(slope) + TimingWidth'(1 << 7)) >>> 8;
    result  = rounded[ReportWidth-1:0];
    if (rounded > TimingWidth'(ReportMax)) result = ReportMax[ReportWidth-1:0];
    // -slope + 128 is at least 129 - 2^23, so rounded never falls below ReportMin
    /* verilator coverage_off */
    if (rounded < TimingWidth'(ReportMin)) result = ReportMin[ReportWidth-1:0];
    /* verilator coverage_on */
    return result;
  endfunction

  // report fields as they are formed; unused and unbuilt layers stay zero
  report_layer_t [  NumLayers-1:0] report_q;
  logic signed   [ReportWidth-1:0] cfo_field;

  assign cfo_field = saturate_report(
      (CfoProductWidth'(cfo_hz_q) + CfoProductWidth'(1 << 14)) >>> 15
  );

  always_ff @(posedge clk_i) begin
    if (prep_first) begin
      report_q <= '0;
    end
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (log_sum && (log_layer == 2'(layer)) && job_i.layer_enable[layer]) begin
        if (log_rsrp) begin
          report_q[layer].rsrp <= log_field;
        end else begin
          report_q[layer].sinr <= log_field;
        end
      end
      if (cfo_post_q[3] && (cfo_layer_q[5] == 2'(layer)) && job_i.layer_enable[layer]) begin
        report_q[layer].cfo <= cfo_field;
      end
      if (run_first && job_i.layer_enable[layer]) begin
        report_q[layer].timing <= timing_report(slope_i.slope[layer]);
      end
    end
  end

  always_comb begin
    report_o = '0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      report_o.layer[layer] = report_q[layer];
    end
  end

  assign report_valid_o = (state_q == ReportDone);
  assign idle_o = (state_q == ReportIdle);

`ifndef SYNTHESIS
  constants_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    run_first |-> (log_valid_q == '0) && !recip_valid)
  else $error("ckd_llr_report: run started before the job constants were formed");

  sums_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (state_q == ReportRun) |-> $stable(
      sums_i
  ) && $stable(
      slope_i
  ))
  else $error("ckd_llr_report: sums changed while they were read");

  // the reciprocal of the prb count is owed from its operand until it is taken
  logic recip_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_owed_q <= 1'b0;
    end else if (flush_i) begin
      recip_owed_q <= 1'b0;
    end else if (u_recip.en_i && u_recip.valid_i) begin
      recip_owed_q <= 1'b1;
    end else if (recip_valid) begin
      recip_owed_q <= 1'b0;
    end
  end

  recip_of_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_valid |-> recip_owed_q)
  else $error("ckd_llr_report: reciprocal result of an operand from before the last flush");

  report_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    report_valid_o && !report_ready_i |=> report_valid_o && $stable(
      report_o
  ))
  else $error("ckd_llr_report: report changed while stalled");
`endif

endmodule
