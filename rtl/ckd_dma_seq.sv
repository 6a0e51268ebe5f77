module ckd_dma_seq
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned BufferBeats = 32,
    parameter int unsigned BurstBeats = 16,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned LenWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    // only the waveform, allocation size and sequence image fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // every gather command passes here; estimation commands of DFT-s-OFDM jobs are kept
    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    // only the pass and the position are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  gather_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // bursts towards the read channel, len in beats minus one
    output logic                 burst_valid_o,
    input  logic                 burst_ready_i,
    output logic [AddrWidth-1:0] burst_addr_o,
    output logic [ LenWidth-1:0] burst_len_o,

    input logic                beat_valid_i,
    input logic [BeatBits-1:0] beat_data_i,

    output logic      fill_valid_o,
    input  logic      fill_ready_i,
    output seq_fill_t fill_o,

    output logic idle_o
);

  localparam int unsigned NumberWidth = 3;
  localparam int unsigned OffsetWidth = 32 + NumberWidth;
  localparam int unsigned ValueWidth = 11;
  localparam int unsigned SpanWidth = 8;
  localparam int unsigned WordWidth = 3;
  localparam int unsigned WordsPerBeat = BeatBits / 32;
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned SpanDepth = 2;
  localparam int unsigned InfoDepth = 8;

  typedef logic [AddrWidth-1:0] address_t;
  typedef logic [SpanWidth-1:0] span_count_t;

  typedef struct packed {
    logic [WordWidth-1:0] word_offset;
    span_count_t beats;
  } span_info_t;

  logic clear;
  assign clear = flush_i || abort_i;

  // job constants
  logic dfts_q;
  logic pair_q;
  logic [ValueWidth-1:0] values;
  logic [ValueWidth-1:0] values_q;
  span_count_t out_beats_q;

  assign values = (ValueWidth'(job_i.prb_count) << 2) + (ValueWidth'(job_i.prb_count) << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfts_q <= 1'b0;
      pair_q <= 1'b0;
      values_q <= '0;
      out_beats_q <= '0;
    end else begin
      dfts_q <= job_i.dfts;
      pair_q <= job_i.double_symbol;
      values_q <= values;
      out_beats_q <= SpanWidth'((values + ValueWidth'(WordsPerBeat - 1)) >> 3);
    end
  end

  // commands that need a sequence
  logic keep;
  logic cmd_push;
  logic cmd_push_ready;
  logic cmd_head_valid;
  position_t cmd_head;
  logic cmd_pop;
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;

  assign keep = dfts_q && (cmd_i.pass != PassData);
  assign cmd_ready_o = abort_i || cmd_push_ready;
  assign cmd_push = cmd_valid_i && cmd_push_ready && !abort_i && keep;

  ckd_fifo #(
      .T(position_t),
      .Depth(CmdDepth)
  ) u_commands (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_push_ready),
      .in_i       (cmd_i.position),
      .out_valid_o(cmd_head_valid),
      .out_ready_i(cmd_pop),
      .out_o      (cmd_head),
      .count_o    (cmd_count)
  );

  // one sequence per dmrs symbol, numbered over the job's dmrs symbols
  logic second_q;
  logic [NumberWidth-1:0] number;
  logic a_valid_q;
  logic [OffsetWidth-1:0] a_offset_q;
  logic a_free;
  logic symbol_take;

  assign number = pair_q ? {cmd_head, second_q} : {1'b0, cmd_head};
  assign symbol_take = cmd_head_valid && a_free && !clear;
  assign cmd_pop = symbol_take && (!pair_q || second_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (clear) begin
      second_q <= 1'b0;
    end else if (symbol_take) begin
      second_q <= pair_q && !second_q;
    end
  end

  // stride times symbol number in shifted terms, then the base
  function automatic logic [OffsetWidth-1:0] scaled(logic [NumberWidth-1:0] bits,
                                                    logic [31:0] stride);
    logic [OffsetWidth-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < NumberWidth; i++) begin
      if (bits[i]) begin
        sum = sum + (OffsetWidth'(stride) << i);
      end
    end
    return sum;
  endfunction

  logic b_valid_q;
  // the base and the stride are 4-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  address_t b_start_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic b_free;
  logic span_load;

  assign a_free = !a_valid_q || b_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (clear) begin
      a_valid_q <= 1'b0;
    end else if (a_free) begin
      a_valid_q <= symbol_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (symbol_take) begin
      a_offset_q <= scaled(number, job_i.seq_stride);
    end
  end

  assign b_free = !b_valid_q || span_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (clear) begin
      b_valid_q <= 1'b0;
    end else if (b_free) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_free && a_valid_q) begin
      b_start_q <= job_i.seq_base[AddrWidth-1:0] + address_t'(a_offset_q);
    end
  end

  // span of whole beats that holds the sequence
  logic [WordWidth-1:0] b_word_offset;
  span_count_t b_beats;
  logic info_push_ready;
  logic lane_ready;
  span_info_t info_in;

  assign b_word_offset = b_start_q[4:2];
  assign b_beats = SpanWidth'((ValueWidth'(b_word_offset) + values_q +
                               ValueWidth'(WordsPerBeat - 1)) >> 3);
  assign info_in = '{word_offset: b_word_offset, beats: b_beats};
  assign span_load = b_valid_q && lane_ready && info_push_ready && !clear;

  // bursts and the read buffer, whose output register is the head beat
  logic [BeatBits-1:0] head;
  logic head_valid;
  logic head_take;
  logic lane_idle;
  // one lane only
  /* verilator lint_off UNUSEDSIGNAL */
  logic lane_index;
  /* verilator lint_on UNUSEDSIGNAL */

  ckd_dma_lanes #(
      .Lanes(1),
      .AddrWidth(AddrWidth),
      .BufferBeats(BufferBeats),
      .BurstBeats(BurstBeats),
      .SpanDepth(SpanDepth),
      .SpanWidth(SpanWidth)
  ) u_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      // the head stays offered through an abort; only the flush drops it
      .head_clear_i (flush_i),
      .span_valid_i (span_load),
      .span_ready_o (lane_ready),
      .span_beat_i  (b_start_q[AddrWidth-1:5]),
      .span_beats_i (b_beats),
      .burst_valid_o(burst_valid_o),
      .burst_ready_i(burst_ready_i),
      .burst_lane_o (lane_index),
      .burst_addr_o (burst_addr_o),
      .burst_len_o  (burst_len_o),
      .beat_valid_i (beat_valid_i),
      .beat_lane_i  (1'b0),
      .beat_data_i  (beat_data_i),
      .head_valid_o (head_valid),
      .head_pop_i   (head_take),
      .head_data_o  (head),
      .idle_o       (lane_idle)
  );

  // spans in flight, retired by the realignment
  logic info_valid;
  span_info_t info;
  logic info_pop;
  logic [$clog2(InfoDepth+1)-1:0] info_count;

  ckd_fifo #(
      .T(span_info_t),
      .Depth(InfoDepth)
  ) u_spans (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (span_load),
      .in_ready_o (info_push_ready),
      .in_i       (info_in),
      .out_valid_o(info_valid),
      .out_ready_i(info_pop),
      .out_o      (info),
      .count_o    (info_count)
  );

  // realignment: fill beat i holds values 8i to 8i+7 of the symbol
  logic carry_valid_q;
  logic [BeatBits-1:0] carry_q;
  span_count_t taken_q;
  span_count_t sent_q;
  logic aligned;
  logic absorb;
  logic from_carry;
  logic fill_take;
  logic [BeatBits-1:0] upper;
  logic [2*BeatBits-1:0] pair_beats;

  assign aligned = (info.word_offset == '0);
  assign absorb = info_valid && !aligned && !carry_valid_q && head_valid && !abort_i;
  assign from_carry = info_valid && !aligned && carry_valid_q && (taken_q == info.beats);
  assign upper = from_carry ? '0 : head;
  assign pair_beats = {upper, carry_q};

  always_comb begin
    fill_valid_o = 1'b0;
    fill_o.data  = head;
    if (info_valid) begin
      if (aligned) begin
        fill_valid_o = head_valid;
      end else if (carry_valid_q) begin
        fill_valid_o = from_carry || head_valid;
        fill_o.data  = pair_beats[{1'b0, info.word_offset, 5'b0}+:BeatBits];
      end
    end
  end

  assign fill_take = fill_valid_o && fill_ready_i;
  assign head_take = absorb || (fill_take && !from_carry);
  assign info_pop  = fill_take && (sent_q + 1'b1 == out_beats_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= 1'b0;
      taken_q <= '0;
      sent_q <= '0;
    end else if (flush_i) begin
      carry_valid_q <= 1'b0;
      taken_q <= '0;
      sent_q <= '0;
    end else if (info_pop) begin
      carry_valid_q <= 1'b0;
      taken_q <= '0;
      sent_q <= '0;
    end else begin
      if (absorb) begin
        carry_valid_q <= 1'b1;
      end
      if (head_take) begin
        taken_q <= taken_q + 1'b1;
      end
      if (fill_take) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_take) begin
      carry_q <= head;
    end
  end

  // an abort drops the issue side at once and leaves the realignment to the flush
  assign idle_o = !a_valid_q && !b_valid_q && (cmd_count == '0) && lane_idle &&
      (abort_i || ((info_count == '0) && !head_valid));

`ifndef SYNTHESIS
  fill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ))
  else $error("ckd_dma_seq: fill beat changed while stalled");

  beats_within_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_valid |-> (taken_q <= info.beats) && (sent_q < out_beats_q))
  else $error("ckd_dma_seq: realignment ran past its span");

  span_fits_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_load |-> (b_beats == out_beats_q) || (b_beats == out_beats_q + 1'b1))
  else $error("ckd_dma_seq: span and fill beat counts disagree");

`endif

endmodule
