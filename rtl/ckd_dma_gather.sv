module ckd_dma_gather
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned BufferBeats = 64,
    parameter int unsigned BurstBeats = 16,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned AntennaWidth = $clog2(MaxAntennas),
    localparam int unsigned LenWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    // only this unit's own job fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        gather_valid_i,
    output logic        gather_ready_o,
    input  gather_cmd_t gather_i,

    // bursts towards the read channel, len in beats minus one
    output logic                    burst_valid_o,
    input  logic                    burst_ready_i,
    output logic [AntennaWidth-1:0] burst_antenna_o,
    output logic [   AddrWidth-1:0] burst_addr_o,
    output logic [    LenWidth-1:0] burst_len_o,

    input logic                    beat_valid_i,
    input logic [AntennaWidth-1:0] beat_antenna_i,
    input logic [    BeatBits-1:0] beat_data_i,

    output logic  grid_valid_o,
    input  logic  grid_ready_i,
    output grid_t grid_o,

    output logic idle_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned BeatAddrWidth = AddrWidth - 5;
  localparam int unsigned RowWidth = 36;
  localparam int unsigned SpanWidth = 10;
  localparam int unsigned WordWidth = 3;
  localparam int unsigned WordsPerBeat = BeatBits / 32;
  localparam int unsigned SpanDepth = 4;
  localparam int unsigned SegmentDepth = 16;
  localparam int unsigned ChunkSubcarriers = ChunkPrbs * SubcarriersPerPrb;

  typedef logic [AddrWidth-1:0] address_t;
  typedef logic [RowWidth-1:0] row_t;

  typedef struct packed {
    sc_t sc_first;
    sc_t last_index;
    prb_t prb_first;
    logic [MaxPtrsPorts-1:0] ptrs_ports;
    symbol_t symbol;
    logic second;
    position_t position;
    pass_e pass;
    logic first;
    logic last;
    logic last_of_pass;
    logic last_of_job;
  } segment_info_t;

  typedef struct packed {
    segment_info_t info;
    logic [MaxAntennas-1:0][WordWidth-1:0] word_offset;
  } segment_t;

  logic clear;
  assign clear = flush_i || abort_i;

  // job constants
  logic [MaxAntennas-1:0] antenna_enable_q;
  sc_t sc_begin_q;
  sc_t sc_total_q;
  logic [MaxPtrsPorts-1:0] port_on_q;
  logic [MaxPtrsPorts-1:0][1:0] port_period_q;
  logic [MaxPtrsPorts-1:0][3:0] port_re_q;
  logic [MaxPtrsPorts-1:0][1:0] port_rb_q;
  logic [MaxPtrsPorts-1:0][MaxLayers-1:0] port_layers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      antenna_enable_q <= '0;
      sc_begin_q <= '0;
      sc_total_q <= '0;
      port_on_q <= '0;
      port_period_q <= '0;
      port_re_q <= '0;
      port_rb_q <= '0;
      port_layers_q <= '0;
    end else begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        antenna_enable_q[a] <= job_i.antenna_enable[a] && (a < NumAntennas);
      end
      for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
        port_on_q[p] <= job_i.ptrs && job_i.ptrs_port[p].enable;
        port_period_q[p] <= job_i.ptrs_port[p].density4 ? 2'd3 : 2'd1;
        port_re_q[p] <= job_i.ptrs_port[p].re_offset;
        port_rb_q[p] <= job_i.ptrs_port[p].rb_offset;
        port_layers_q[p] <= job_i.ptrs_port[p].own_layers;
      end
      sc_begin_q <= (ScWidth'(job_i.prb_start) << 3) + (ScWidth'(job_i.prb_start) << 2);
      sc_total_q <= (ScWidth'(job_i.prb_count) << 3) + (ScWidth'(job_i.prb_count) << 2);
    end
  end

  // symbol times stride in two steps
  function automatic row_t partial(logic [1:0] bits, logic [31:0] stride);
    row_t term0;
    row_t term1;
    term0 = bits[0] ? row_t'(stride) : '0;
    term1 = bits[1] ? row_t'(stride) << 1 : '0;
    return term0 + term1;
  endfunction

  // command stages
  logic a_valid_q;
  gather_cmd_t a_cmd_q;
  row_t [1:0] a_low_q;
  row_t [1:0] a_high_q;
  logic a_ready;

  logic b_valid_q;
  gather_cmd_t b_cmd_q;
  row_t [1:0] b_row_q;
  logic b_ready;

  logic c_valid_q;
  gather_cmd_t c_cmd_q;
  row_t [1:0] c_row_q;
  sc_t c_sc_q;
  sc_t c_left_q;
  prb_t c_prb_q;
  logic c_first_q;
  logic c_second_q;
  logic c_load;

  symbol_t next_symbol;
  assign next_symbol = gather_i.symbol + 1'b1;

  assign gather_ready_o = abort_i || a_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (clear) begin
      a_valid_q <= 1'b0;
    end else if (a_ready) begin
      a_valid_q <= gather_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_ready && gather_valid_i) begin
      a_cmd_q <= gather_i;
      a_low_q[0] <= partial(gather_i.symbol[1:0], job_i.symbol_stride);
      a_high_q[0] <= partial(gather_i.symbol[3:2], job_i.symbol_stride) << 2;
      a_low_q[1] <= partial(next_symbol[1:0], job_i.symbol_stride);
      a_high_q[1] <= partial(next_symbol[3:2], job_i.symbol_stride) << 2;
    end
  end

  assign a_ready = !a_valid_q || b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (clear) begin
      b_valid_q <= 1'b0;
    end else if (b_ready) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_ready && a_valid_q) begin
      b_cmd_q <= a_cmd_q;
      b_row_q[0] <= a_low_q[0] + a_high_q[0];
      b_row_q[1] <= a_low_q[1] + a_high_q[1];
    end
  end

  // segment iterator: a pair alternates the two symbols chunk by chunk
  logic d_valid_q;
  segment_info_t d_info_q;
  row_t d_offset_q;
  logic d_free;
  logic emit;

  sc_t segment_length;
  logic final_segment;
  segment_info_t emit_info;
  row_t emit_offset;

  assign segment_length = (c_cmd_q.pair && (c_left_q > sc_t'(ChunkSubcarriers))) ?
      sc_t'(ChunkSubcarriers) : c_left_q;
  assign final_segment = !c_cmd_q.pair || (c_second_q && (c_left_q <= sc_t'(ChunkSubcarriers)));
  assign emit = c_valid_q && d_free;
  assign c_load = b_valid_q && (!c_valid_q || (emit && final_segment));
  assign b_ready = !b_valid_q || c_load;

  always_comb begin
    emit_info = '0;
    emit_info.sc_first = c_sc_q;
    emit_info.last_index = segment_length - 1'b1;
    emit_info.prb_first = c_prb_q;
    emit_info.symbol = c_cmd_q.symbol + symbol_t'(c_second_q);
    // ports whose PT-RS REs leave the data of this symbol
    for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
      emit_info.ptrs_ports[p] = port_on_q[p] && (c_cmd_q.pass == PassData) &&
          job_i.ptrs_port[p].symbols[emit_info.symbol];
    end
    emit_info.second = c_second_q;
    emit_info.position = c_cmd_q.position;
    emit_info.pass = c_cmd_q.pass;
    emit_info.first = c_first_q && !c_second_q;
    emit_info.last = final_segment;
    emit_info.last_of_pass = c_cmd_q.last_of_pass;
    emit_info.last_of_job = c_cmd_q.last_of_job;
    emit_offset = c_row_q[c_second_q] + (row_t'(c_sc_q) << 2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_sc_q <= '0;
      c_left_q <= '0;
      c_prb_q <= '0;
      c_first_q <= 1'b0;
      c_second_q <= 1'b0;
    end else if (clear) begin
      c_valid_q <= 1'b0;
      c_sc_q <= '0;
      c_left_q <= '0;
      c_prb_q <= '0;
      c_first_q <= 1'b0;
      c_second_q <= 1'b0;
    end else if (c_load) begin
      c_valid_q <= 1'b1;
      c_sc_q <= sc_begin_q;
      c_left_q <= sc_total_q;
      c_prb_q <= '0;
      c_first_q <= 1'b1;
      c_second_q <= 1'b0;
    end else if (emit) begin
      if (final_segment) begin
        c_valid_q <= 1'b0;
      end else if (!c_second_q) begin
        c_second_q <= 1'b1;
      end else begin
        c_second_q <= 1'b0;
        c_first_q <= 1'b0;
        c_sc_q <= c_sc_q + sc_t'(ChunkSubcarriers);
        c_left_q <= c_left_q - sc_t'(ChunkSubcarriers);
        c_prb_q <= c_prb_q + prb_t'(ChunkPrbs);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_cmd_q <= b_cmd_q;
      c_row_q <= b_row_q;
    end
  end

  // byte offset, then one start address per antenna
  logic e_valid_q;
  segment_info_t e_info_q;
  address_t [MaxAntennas-1:0] e_start_q;
  logic e_free;
  logic push;
  logic segment_ready;
  logic [MaxAntennas-1:0] span_ready;
  logic [MaxAntennas-1:0] span_push;
  logic [MaxAntennas-1:0][BeatAddrWidth-1:0] span_beat;
  logic [MaxAntennas-1:0][SpanWidth-1:0] span_beats;
  segment_t segment_in;

  assign d_free = !d_valid_q || e_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (clear) begin
      d_valid_q <= 1'b0;
    end else if (d_free) begin
      d_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      d_info_q   <= emit_info;
      d_offset_q <= emit_offset;
    end
  end

  assign e_free = !e_valid_q || push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (clear) begin
      e_valid_q <= 1'b0;
    end else if (e_free) begin
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_free && d_valid_q) begin
      e_info_q <= d_info_q;
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        e_start_q[a] <= job_i.grid_base[a][AddrWidth-1:0] + address_t'(d_offset_q);
      end
    end
  end

  // spans and segments
  always_comb begin
    segment_in.info = e_info_q;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      logic [SpanWidth+4:0] span_end;
      span_end = (SpanWidth + 5)'(e_start_q[a][4:0]) + ((SpanWidth + 5)'(e_info_q.last_index) << 2)
          + (SpanWidth + 5)'(3'd3);
      span_beat[a] = e_start_q[a][AddrWidth-1:5];
      span_beats[a] = SpanWidth'(span_end >> 5) + 1'b1;
      segment_in.word_offset[a] = e_start_q[a][4:2];
    end
  end

  assign push = e_valid_q && segment_ready && (&(span_ready | ~antenna_enable_q));

  for (genvar a = 0; a < MaxAntennas; a++) begin : g_span_push
    assign span_push[a] = push && antenna_enable_q[a];
  end

  logic [$clog2(SegmentDepth+1)-1:0] segment_count;

  // bursts and read buffers, one lane per antenna
  logic [MaxAntennas-1:0] lane_valid;
  logic [MaxAntennas-1:0] lane_pop;
  logic [MaxAntennas-1:0][BeatBits-1:0] lane_beat;
  logic lanes_idle;

  ckd_dma_lanes #(
      .Lanes(MaxAntennas),
      .BuiltLanes(NumAntennas),
      .AddrWidth(AddrWidth),
      .BufferBeats(BufferBeats),
      .BurstBeats(BurstBeats),
      .SpanDepth(SpanDepth),
      .SpanWidth(SpanWidth)
  ) u_lanes (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .head_clear_i (clear),
      .span_valid_i (span_push),
      .span_ready_o (span_ready),
      .span_beat_i  (span_beat),
      .span_beats_i (span_beats),
      .burst_valid_o(burst_valid_o),
      .burst_ready_i(burst_ready_i),
      .burst_lane_o (burst_antenna_o),
      .burst_addr_o (burst_addr_o),
      .burst_len_o  (burst_len_o),
      .beat_valid_i (beat_valid_i),
      .beat_lane_i  (beat_antenna_i),
      .beat_data_i  (beat_data_i),
      .head_valid_o (lane_valid),
      .head_pop_i   (lane_pop),
      .head_data_o  (lane_beat),
      .idle_o       (lanes_idle)
  );

  // realignment and output
  logic segment_valid;
  segment_t segment_out;
  logic segment_pop;
  sc_t index_q;
  logic [MaxAntennas-1:0][WordWidth-1:0] word_q;
  logic [MaxAntennas-1:0][WordWidth-1:0] word;
  logic lanes_ready;
  logic out_free;
  logic advance;
  logic segment_end;
  logic out_valid_q;
  grid_t out_q;
  prb_t prb_q;
  logic [3:0] tone_q;
  prb_t prb;
  logic [3:0] tone;
  logic [MaxLayers-1:0] ptrs_layers;

  ckd_fifo #(
      .T(segment_t),
      .Depth(SegmentDepth)
  ) u_segments (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (push),
      .in_ready_o (segment_ready),
      .in_i       (segment_in),
      .out_valid_o(segment_valid),
      .out_ready_i(segment_pop),
      .out_o      (segment_out),
      .count_o    (segment_count)
  );

  assign lanes_ready = &(lane_valid | ~antenna_enable_q);
  assign out_free = !out_valid_q || grid_ready_i;
  assign advance = segment_valid && lanes_ready && out_free && !clear;
  assign segment_end = (index_q == segment_out.info.last_index);
  assign segment_pop = advance && segment_end;

  for (genvar a = 0; a < MaxAntennas; a++) begin : g_word
    assign word[a] = (index_q == '0) ? segment_out.word_offset[a] : word_q[a];
    assign lane_pop[a] = advance && antenna_enable_q[a] &&
        ((word[a] == WordWidth'(WordsPerBeat - 1)) || segment_end);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      word_q  <= '0;
    end else if (clear) begin
      index_q <= '0;
      word_q  <= '0;
    end else if (advance) begin
      index_q <= segment_end ? '0 : index_q + 1'b1;
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        word_q[a] <= word[a] + 1'b1;
      end
    end
  end

  // PRB and subcarrier of the RE, counted from the first PRB of its segment
  assign prb  = (index_q == '0) ? segment_out.info.prb_first : prb_q;
  assign tone = (index_q == '0) ? '0 : tone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prb_q  <= '0;
      tone_q <= '0;
    end else if (clear) begin
      prb_q  <= '0;
      tone_q <= '0;
    end else if (advance) begin
      prb_q  <= (tone == 4'd11) ? prb + 1'b1 : prb;
      tone_q <= (tone == 4'd11) ? '0 : tone + 1'b1;
    end
  end

  // layers of the streams whose PT-RS RE this is
  always_comb begin
    ptrs_layers = '0;
    for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
      if (segment_out.info.ptrs_ports[p] && (tone == port_re_q[p]) &&
          (prb >= prb_t'(port_rb_q[p])) &&
          (((prb[1:0] - port_rb_q[p]) & port_period_q[p]) == '0)) begin
        ptrs_layers = ptrs_layers | port_layers_q[p];
      end
    end
  end

  // an abort stops new entries but keeps offering the one already out, so the stream
  // rule holds. the flush that ends the drain clears it if it was never taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        if (antenna_enable_q[a]) begin
          out_q.re[a] <= lane_beat[a][{word[a], 5'b0}+:32];
        end
      end
      out_q.sc <= segment_out.info.sc_first + index_q;
      out_q.prb <= '0;
      out_q.ptrs_port <= '0;
      out_q.layer_data <= ~ptrs_layers;
      out_q.symbol <= segment_out.info.symbol;
      out_q.second <= segment_out.info.second;
      out_q.position <= segment_out.info.position;
      out_q.pass <= segment_out.info.pass;
      out_q.first <= segment_out.info.first && (index_q == '0);
      out_q.last <= segment_out.info.last && segment_end;
      out_q.last_of_pass <= segment_out.info.last && segment_end && segment_out.info.last_of_pass;
      out_q.last_of_job <= segment_out.info.last && segment_end && segment_out.info.last_of_job;
    end
  end

  assign grid_valid_o = out_valid_q;
  assign grid_o = out_q;

  // the entry held through an abort does not keep the drain waiting on its consumer, and the
  // abort empties the read buffers, so the drain ends
  assign idle_o = !a_valid_q && !b_valid_q && !c_valid_q && !d_valid_q && !e_valid_q &&
      (segment_count == '0) && lanes_idle && !(|lane_valid) && (!out_valid_q || abort_i);

`ifndef SYNTHESIS
  grid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    grid_valid_o && !grid_ready_i |=> grid_valid_o && $stable(
      grid_o
  ))
  else $error("ckd_dma_gather: grid output changed while stalled");

  command_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    gather_valid_i && !gather_ready_o |=> gather_valid_i && $stable(
      gather_i
  ))
  else $error("ckd_dma_gather: gather command changed while stalled");
`endif

`ifndef SYNTHESIS
  // gate lemmas, proven on the unit alone
  gather_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o && !abort_i |-> !grid_valid_o)
  else $error("ckd_dma_gather: grid valid while idle");

  gather_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o && !abort_i && !gather_valid_i && !beat_valid_i |=> idle_o)
  else $error("ckd_dma_gather: left idle without a command");

  // last command of the second estimation pass in and out, and estimation commands after it
  logic est_end_in_q;
  logic est_late_q;
  logic est_end_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_end_in_q  <= 1'b0;
      est_late_q    <= 1'b0;
      est_end_out_q <= 1'b0;
    end else if (flush_i) begin
      est_end_in_q  <= 1'b0;
      est_late_q    <= 1'b0;
      est_end_out_q <= 1'b0;
    end else begin
      if (gather_valid_i && gather_ready_o && (gather_i.pass == PassEst2) &&
          gather_i.last_of_pass) begin
        est_end_in_q <= 1'b1;
      end
      if (gather_valid_i && gather_ready_o && est_end_in_q && (gather_i.pass != PassData)) begin
        est_late_q <= 1'b1;
      end
      if (grid_valid_o && grid_ready_i && (grid_o.pass == PassEst2) && grid_o.last_of_pass) begin
        est_end_out_q <= 1'b1;
      end
    end
  end

  gather_end_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) est_end_out_q |-> est_end_in_q)
  else $error("ckd_dma_gather: last estimation entry out before its command");

  gather_est_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    est_end_out_q && !est_late_q |-> !(grid_valid_o && (grid_o.pass != PassData)))
  else $error("ckd_dma_gather: estimation entry after the last one");

  // no command, segment, span, burst, reservation or beat while idle
  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !a_valid_q && !b_valid_q && !c_valid_q && !d_valid_q && !e_valid_q &&
        (u_segments.count_q == '0) && (u_lanes.span_count == '0) && (u_lanes.left_q == '0) &&
        !u_lanes.burst_valid_q && (u_lanes.reserved_q == '0) && (u_lanes.stored_q == '0) &&
        (u_lanes.head_valid_q == '0) && (!out_valid_q || abort_i))
  else $error("ckd_dma_gather: idle with work held");
`endif

endmodule
