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

  localparam int unsigned SumWidth = 48;
  localparam int unsigned BitlenWidth = 6;
  localparam int unsigned MantissaIndexWidth = 7;
  localparam int unsigned LogTableSize = 128;
  localparam int unsigned LogWidth = 18;
  localparam int unsigned DbAccWidth = 24;
  localparam int unsigned DbWidth = 17;
  localparam int unsigned ReportWidth = 16;
  localparam int unsigned DiffWidth = 20;
  localparam int unsigned CfoSumWidth = 32;
  localparam int unsigned CfoPartialWidth = 33;
  localparam int unsigned CfoProductWidth = 49;
  localparam int unsigned HzProductWidth = 32;
  localparam int unsigned TimingWidth = 26;
  localparam int unsigned DenominatorOps = 2;
  localparam int unsigned LogOps = DenominatorOps + 2 * MaxLayers;
  localparam int unsigned OpWidth = 4;
  localparam int unsigned StepWidth = 5;
  localparam logic [StepWidth-1:0] CfoFirstStep = StepWidth'(8);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(20);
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
  function automatic log_table_t build_log_table();
    log_table_t entries;
    for (int unsigned i = 0; i < LogTableSize; i++) begin
      real value;
      value = 65536.0 * 10.0 * $ln(1.0 + (real'(i) + 0.5) / 128.0) / Ln10;
      entries[i] = LogWidth'(longint'($floor(value + 0.5)));
    end
    return entries;
  endfunction

  localparam log_table_t LogTable = build_log_table();

  typedef enum logic [1:0] {
    ReportIdle,
    ReportRun,
    ReportDone
  } report_state_e;

  report_state_e state_q;
  logic [StepWidth-1:0] step_q;
  report_sums_t sums_q;
  slope_t slope_q;
  logic start;

  assign start_ready_o = (state_q == ReportIdle);
  assign start = start_valid_i && start_ready_o;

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
          if (start) begin
            state_q <= ReportRun;
            step_q  <= '0;
          end
        end
        ReportRun: begin
          step_q <= step_q + 1'b1;
          if (step_q == LastStep) begin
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

  always_ff @(posedge clk_i) begin
    if (start) begin
      sums_q  <= sums_i;
      slope_q <= slope_i;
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
    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      antennas += 3'(job_i.antenna_enable[antenna]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      sinr_count_q <= (PrbWidth + 3)'(job_i.prb_count) * (PrbWidth + 3)'(segments);
      rsrp_count_q <= (PrbWidth + 5)'(job_i.prb_count) * (PrbWidth + 5)'(job_i.num_positions) *
          (PrbWidth + 5)'(antennas);
    end
  end

  // decibel pipeline, one operand per step
  logic log_issue;
  logic [OpWidth-1:0] log_op;
  logic [SumWidth-1:0] log_operand;
  logic log_zero;
  logic [$clog2(SumWidth+1)-1:0] log_leading;
  logic log_valid1_q;
  logic log_valid2_q;
  logic log_valid3_q;
  logic [OpWidth-1:0] log_op1_q;
  logic [OpWidth-1:0] log_op2_q;
  logic [OpWidth-1:0] log_op3_q;
  logic log_zero1_q;
  logic log_zero2_q;
  logic [BitlenWidth-1:0] log_bitlen1_q;
  logic [MantissaIndexWidth-1:0] log_index1_q;
  logic [DbAccWidth-1:0] log_octave2_q;
  logic [LogWidth-1:0] log_fraction2_q;
  logic signed [DbWidth-1:0] log_result3_q;
  logic signed [LogOps-1:0][DbWidth-1:0] db_q;

  assign log_issue = (state_q == ReportRun) && (step_q < StepWidth'(LogOps));
  assign log_op = OpWidth'(step_q);

  always_comb begin
    case (log_op)
      4'd0: log_operand = SumWidth'(sinr_count_q);
      4'd1: log_operand = SumWidth'(rsrp_count_q);
      4'd2, 4'd3, 4'd4, 4'd5: log_operand = SumWidth'(sums_q.sinr[log_op-4'd2]);
      default: log_operand = sums_q.rsrp[2'(log_op-4'd6)];
    endcase
  end

  ckd_lzc #(
      .Width(SumWidth)
  ) u_lzc (
      .value_i(log_operand),
      .count_o(log_leading),
      .zero_o (log_zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid1_q <= 1'b0;
      log_valid2_q <= 1'b0;
      log_valid3_q <= 1'b0;
    end else if (flush_i) begin
      log_valid1_q <= 1'b0;
      log_valid2_q <= 1'b0;
      log_valid3_q <= 1'b0;
    end else begin
      log_valid1_q <= log_issue;
      log_valid2_q <= log_valid1_q;
      log_valid3_q <= log_valid2_q;
    end
  end

  // leading one and 8-bit mantissa
  always_ff @(posedge clk_i) begin
    if (log_issue) begin
      log_op1_q <= log_op;
      log_zero1_q <= log_zero;
      log_bitlen1_q <= BitlenWidth'(SumWidth - log_leading);
      log_index1_q <= MantissaIndexWidth'((log_operand << log_leading) >>
                                          (SumWidth - 1 - MantissaIndexWidth));
    end
  end

  // octave and table
  always_ff @(posedge clk_i) begin
    if (log_valid1_q) begin
      log_op2_q <= log_op1_q;
      log_zero2_q <= log_zero1_q;
      log_octave2_q <= DbAccWidth'(log_bitlen1_q - 1'b1) * Log2Step;
      log_fraction2_q <= LogTable[log_index1_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid2_q) begin
      log_op3_q <= log_op2_q;
      log_result3_q <= log_zero2_q ? DbZero : DbWidth'(
          (log_octave2_q + DbAccWidth'(log_fraction2_q) + DbAccWidth'(1 << 7)) >> 8);
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid3_q) begin
      db_q[log_op3_q] <= log_result3_q;
    end
  end

  // mean cfo phase: reciprocal of the prb count
  logic [3:0] prb_bitlen;
  logic [15:0] prb_mantissa;
  logic recip_valid;
  logic [15:0] recip_value;
  logic [15:0] recip_q;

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
      .en_i   (state_q == ReportRun),
      .valid_i((state_q == ReportRun) && (step_q == '0)),
      .x_i    (prb_mantissa),
      .valid_o(recip_valid),
      .y_o    (recip_value)
  );

  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      recip_q <= recip_value;
    end
  end

  // cfo per layer: sum * y, round by 15 + bN, then to Hz
  logic cfo_issue;
  logic [1:0] cfo_layer;
  logic signed [CfoSumWidth-1:0] cfo_sum;
  logic [5:0] cfo_valid_q;
  logic [4:0][1:0] cfo_layer_q;
  logic signed [CfoPartialWidth-1:0] cfo_low_q;
  logic signed [CfoPartialWidth-1:0] cfo_high_q;
  logic signed [CfoProductWidth-1:0] cfo_product_q;
  logic signed [CfoProductWidth-1:0] cfo_floor_q;
  logic signed [ReportWidth-1:0] cfo_mean_q;
  logic signed [HzProductWidth-1:0] cfo_hz_q;
  logic signed [MaxLayers-1:0][ReportWidth-1:0] cfo_report_q;

  assign cfo_issue = (state_q == ReportRun) && (step_q >= CfoFirstStep) &&
      (step_q < CfoFirstStep + StepWidth'(MaxLayers));
  assign cfo_layer = 2'(step_q - CfoFirstStep);
  assign cfo_sum = $signed(sums_q.cfo[cfo_layer]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfo_valid_q <= '0;
    end else if (flush_i) begin
      cfo_valid_q <= '0;
    end else begin
      cfo_valid_q <= {cfo_valid_q[4:0], cfo_issue};
    end
  end

  function automatic logic signed [ReportWidth-1:0] saturate_report(
      input logic signed [CfoProductWidth-1:0] value);
    if (value > CfoProductWidth'(ReportMax)) return ReportMax[ReportWidth-1:0];
    if (value < CfoProductWidth'(ReportMin)) return ReportMin[ReportWidth-1:0];
    return value[ReportWidth-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (cfo_issue) begin
      cfo_low_q <= CfoPartialWidth'($signed(
          {1'b0, cfo_sum[15:0]}
      )) * CfoPartialWidth'($signed(
          {1'b0, recip_q}
      ));
      cfo_high_q <= CfoPartialWidth'($signed(
          cfo_sum[31:16]
      )) * CfoPartialWidth'($signed(
          {1'b0, recip_q}
      ));
      cfo_layer_q[0] <= cfo_layer;
    end
    if (cfo_valid_q[0]) begin
      cfo_product_q  <= (CfoProductWidth'(cfo_high_q) <<< 16) + CfoProductWidth'(cfo_low_q);
      cfo_layer_q[1] <= cfo_layer_q[0];
    end
    // rnd(x, 15 + bN) as a floor shift by one less, then add one and halve
    if (cfo_valid_q[1]) begin
      cfo_floor_q <= cfo_product_q >>> (5'd14 + 5'(prb_bitlen));
      cfo_layer_q[2] <= cfo_layer_q[1];
    end
    if (cfo_valid_q[2]) begin
      cfo_mean_q <= saturate_report((cfo_floor_q + CfoProductWidth'(1)) >>> 1);
      cfo_layer_q[3] <= cfo_layer_q[2];
    end
    if (cfo_valid_q[3]) begin
      cfo_hz_q <= HzProductWidth'(cfo_mean_q) * HzProductWidth'($signed({1'b0, HzPerStep}));
      cfo_layer_q[4] <= cfo_layer_q[3];
    end
    if (cfo_valid_q[4]) begin
      cfo_report_q[cfo_layer_q[4]] <=
          saturate_report((CfoProductWidth'(cfo_hz_q) + CfoProductWidth'(1 << 14)) >>> 15);
    end
  end

  // report assembly
  function automatic logic signed [ReportWidth-1:0] decibel_report(
      input logic signed [DbWidth-1:0] value, input logic signed [DbWidth-1:0] count,
      input logic signed [DiffWidth-1:0] offset);
    logic signed [DiffWidth-1:0] difference;
    difference = DiffWidth'(value) - DiffWidth'(count) - offset;
    if (difference > ReportMax) return ReportMax[ReportWidth-1:0];
    if (difference < ReportMin) return ReportMin[ReportWidth-1:0];
    return difference[ReportWidth-1:0];
  endfunction

  function automatic logic signed [ReportWidth-1:0] timing_report(input phase24_t slope);
    logic signed [TimingWidth-1:0] rounded;
    rounded = (-TimingWidth'(slope) + TimingWidth'(1 << 7)) >>> 8;
    if (rounded > TimingWidth'(ReportMax)) return ReportMax[ReportWidth-1:0];
    if (rounded < TimingWidth'(ReportMin)) return ReportMin[ReportWidth-1:0];
    return rounded[ReportWidth-1:0];
  endfunction

  report_t report_q;

  always_ff @(posedge clk_i) begin
    if ((state_q == ReportRun) && (step_q == LastStep)) begin
      report_q <= '0;
      for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
        if (job_i.layer_enable[layer]) begin
          report_q.layer[layer].sinr <= decibel_report(db_q[2+layer], db_q[0], SinrOffset);
          report_q.layer[layer].rsrp <= decibel_report(db_q[6+layer], db_q[1], RsrpOffset);
          report_q.layer[layer].timing <= timing_report(slope_q.slope[layer]);
          report_q.layer[layer].cfo <= cfo_report_q[layer];
        end
      end
    end
  end

  assign report_o = report_q;
  assign report_valid_o = (state_q == ReportDone);
  assign idle_o = (state_q == ReportIdle);

`ifndef SYNTHESIS
  pipes_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (state_q == ReportDone) |-> !log_valid3_q && (cfo_valid_q == '0) && !recip_valid)
  else $error("ckd_llr_report: report raised before its pipelines drained");

  report_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    report_valid_o && !report_ready_i |=> report_valid_o && $stable(
      report_o
  ))
  else $error("ckd_llr_report: report changed while stalled");
`endif

endmodule
