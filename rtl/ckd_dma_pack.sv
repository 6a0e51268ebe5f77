module ckd_dma_pack
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned ByteCountWidth = $clog2(BeatBytes + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    // only this unit's own job fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic llr_valid_i,
    output logic llr_ready_o,
    input  llr_t llr_i,

    // per stream: room for every beat the pipeline may still produce
    input logic [MaxStreams-1:0] room_i,

    output logic [MaxStreams-1:0]                     beat_valid_o,
    output logic [MaxStreams-1:0][      BeatBits-1:0] beat_data_o,
    output logic [MaxStreams-1:0][ByteCountWidth-1:0] beat_bytes_o,

    output logic done_o,
    output logic idle_o
);

  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned FillWidth = $clog2(BeatBytes);
  localparam int unsigned OffsetWidth = $clog2(BeatBytes);
  localparam int unsigned StreamWidth = $clog2(MaxStreams);

  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;

  logic clear;
  assign clear = flush_i || abort_i;

  // job constants: where each layer's bytes sit within its stream's share of a transfer
  logic [MaxLayers-1:0] layer_on_q;
  logic [MaxLayers-1:0][StreamWidth-1:0] layer_stream_q;
  logic [MaxLayers-1:0][3:0] layer_qm_q;
  logic [MaxLayers-1:0][OffsetWidth-1:0] layer_offset_q;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] stream_bytes_q;
  logic [MaxStreams-1:0] stream_on_q;

  logic [MaxLayers-1:0][OffsetWidth-1:0] layer_offset;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] stream_bytes;

  always_comb begin
    stream_bytes = '0;
    layer_offset = '0;
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      if (job_i.layer_enable[k] && (k < NumLayers)) begin
        stream_bytes[job_i.layer[k].stream] = stream_bytes[job_i.layer[k].stream] +
            ByteCountWidth'(job_i.layer[k].qm);
      end
      for (int unsigned j = 0; j < k; j++) begin
        if (job_i.layer_enable[j] && (j < NumLayers) &&
            (job_i.layer[j].stream == job_i.layer[k].stream)) begin
          layer_offset[k] = layer_offset[k] + OffsetWidth'(job_i.layer[j].qm);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_on_q <= '0;
      layer_stream_q <= '0;
      layer_qm_q <= '0;
      layer_offset_q <= '0;
      stream_bytes_q <= '0;
      stream_on_q <= '0;
    end else begin
      for (int unsigned k = 0; k < MaxLayers; k++) begin
        layer_on_q[k] <= job_i.layer_enable[k] && (k < NumLayers);
        layer_stream_q[k] <= job_i.layer[k].stream;
        layer_qm_q[k] <= job_i.layer[k].qm;
      end
      layer_offset_q <= layer_offset;
      stream_bytes_q <= stream_bytes;
      stream_on_q <= job_i.stream_enable;
    end
  end

  // input register
  logic p1_valid_q;
  llr_t p1_q;
  logic accept;

  assign llr_ready_o = abort_i || (&(room_i | ~stream_on_q));
  assign accept = llr_valid_i && llr_ready_o && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else if (clear) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      p1_q <= llr_i;
    end
  end

  // place each layer's bytes at its offset within its stream
  logic p2_valid_q;
  logic p2_last_q;
  beat_bytes_t [MaxStreams-1:0] p2_vector_q;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] p2_bytes_q;
  beat_bytes_t [MaxStreams-1:0] placed;

  always_comb begin
    placed = '0;
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      beat_bytes_t layer_bytes;
      layer_bytes = '0;
      for (int unsigned b = 0; b < MaxQm; b++) begin
        if (b < 32'(layer_qm_q[k])) begin
          layer_bytes[b] = p1_q.llr[k][b];
        end
      end
      layer_bytes = layer_bytes << (8 * layer_offset_q[k]);
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        if (layer_on_q[k] && (layer_stream_q[k] == StreamWidth'(s))) begin
          placed[s] = placed[s] | layer_bytes;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_last_q  <= 1'b0;
      p2_bytes_q <= '0;
    end else if (clear) begin
      p2_valid_q <= 1'b0;
      p2_last_q  <= 1'b0;
      p2_bytes_q <= '0;
    end else begin
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_last_q <= p1_q.last_of_job;
        for (int unsigned s = 0; s < MaxStreams; s++) begin
          p2_bytes_q[s] <= (p1_q.data && stream_on_q[s]) ? stream_bytes_q[s] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_vector_q <= placed;
    end
  end

  // append to each stream's partial beat
  logic [MaxStreams-1:0][FillWidth-1:0] fill_q;
  beat_bytes_t [MaxStreams-1:0] partial_q;
  logic flush_pending_q;
  logic done_q;
  logic [MaxStreams-1:0] emit_full;
  logic [MaxStreams-1:0][ByteCountWidth:0] total;
  beat_bytes_t [MaxStreams-1:0] low_half;
  beat_bytes_t [MaxStreams-1:0] high_half;

  always_comb begin
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      logic [2*BeatBits-1:0] shifted;
      shifted = {{BeatBits{1'b0}}, p2_vector_q[s]} << {fill_q[s], 3'b0};
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        low_half[s][i]  = (i < 32'(fill_q[s])) ? partial_q[s][i] : shifted[8*i+:8];
        high_half[s][i] = shifted[BeatBits+8*i+:8];
      end
      total[s] = (ByteCountWidth + 1)'(fill_q[s]) + (ByteCountWidth + 1)'(p2_bytes_q[s]);
      emit_full[s] = p2_valid_q && (total[s] >= (ByteCountWidth + 1)'(BeatBytes));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      flush_pending_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear) begin
      fill_q <= '0;
      flush_pending_q <= 1'b0;
      done_q <= 1'b0;
    end else if (flush_pending_q) begin
      fill_q <= '0;
      flush_pending_q <= 1'b0;
      done_q <= 1'b1;
    end else if (p2_valid_q) begin
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        fill_q[s] <= FillWidth'(total[s]);
      end
      flush_pending_q <= p2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q && !flush_pending_q) begin
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        partial_q[s] <= emit_full[s] ? high_half[s] : low_half[s];
      end
    end
  end

  // a full beat while appending, the partial one when the job's last transfer is through
  always_comb begin
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      if (flush_pending_q) begin
        beat_valid_o[s] = (fill_q[s] != '0);
        beat_data_o[s]  = BeatBits'(partial_q[s]);
        beat_bytes_o[s] = ByteCountWidth'(fill_q[s]);
      end else begin
        beat_valid_o[s] = emit_full[s];
        beat_data_o[s]  = BeatBits'(low_half[s]);
        beat_bytes_o[s] = ByteCountWidth'(BeatBytes);
      end
    end
  end

  assign done_o = done_q;
  assign idle_o = !p1_valid_q && !p2_valid_q && !flush_pending_q && (fill_q == '0);

`ifndef SYNTHESIS
  llr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    llr_valid_i && !llr_ready_o |=> llr_valid_i && $stable(
      llr_i
  ))
  else $error("ckd_dma_pack: llr transfer changed while stalled");

  nothing_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    (flush_pending_q || done_q) |-> !p1_valid_q && !p2_valid_q)
  else $error("ckd_dma_pack: llr data after the job's last transfer");

  for (genvar s = 0; s < MaxStreams; s++) begin : g_checks
    stream_share_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_bytes_q[s] <= ByteCountWidth'(BeatBytes))
    else $error("ckd_dma_pack: stream %0d takes more than a beat per transfer", s);

    beat_needs_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept && stream_on_q[s] |-> room_i[s])
    else $error("ckd_dma_pack: stream %0d accepted without room", s);

    disabled_stream_silent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !stream_on_q[s] |-> !beat_valid_o[s])
    else $error("ckd_dma_pack: disabled stream %0d produced a beat", s);
  end
`endif

endmodule
