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
    // only the layer, stream and lane fields are read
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
  localparam int unsigned OffsetWidth = $clog2(BeatBytes);
  localparam int unsigned StreamWidth = $clog2(MaxStreams);

  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  logic clear;
  assign clear = flush_i || abort_i;

  // Job constants. A transfer is placed in one vector ordered by stream, so the bytes
  // of stream s start at stream_base[s], and within a stream the layers follow in order.
  logic [MaxLayers-1:0] layer_on;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] stream_bytes;
  offset_t [MaxStreams-1:0] stream_base;
  offset_t [MaxLayers-1:0] layer_offset;

  always_comb begin
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      layer_on[k] = job_i.layer_enable[k] && (k < NumLayers);
    end
    stream_bytes = '0;
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      for (int unsigned k = 0; k < MaxLayers; k++) begin
        if (layer_on[k] && (job_i.layer[k].stream == StreamWidth'(s))) begin
          stream_bytes[s] = stream_bytes[s] + ByteCountWidth'(job_i.layer[k].qm);
        end
      end
    end
    stream_base = '0;
    for (int unsigned s = 1; s < MaxStreams; s++) begin
      stream_base[s] = stream_base[s-1] + offset_t'(stream_bytes[s-1]);
    end
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      layer_offset[k] = stream_base[job_i.layer[k].stream];
      for (int unsigned j = 0; j < k; j++) begin
        if (layer_on[j] && (job_i.layer[j].stream == job_i.layer[k].stream)) begin
          layer_offset[k] = layer_offset[k] + offset_t'(job_i.layer[j].qm);
        end
      end
    end
  end

  logic [MaxLayers-1:0] layer_on_q;
  logic [MaxLayers-1:0][3:0] layer_qm_q;
  offset_t [MaxLayers-1:0] layer_offset_q;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] stream_bytes_q;
  offset_t [MaxStreams-1:0] stream_base_q;
  logic [MaxStreams-1:0] stream_on_q;
  logic [MaxStreams-1:0][MaxLayers-1:0] stream_layers_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_on_q <= '0;
      layer_qm_q <= '0;
      layer_offset_q <= '0;
      stream_bytes_q <= '0;
      stream_base_q <= '0;
      stream_on_q <= '0;
      stream_layers_q <= '0;
    end else begin
      layer_on_q <= layer_on;
      for (int unsigned k = 0; k < MaxLayers; k++) begin
        layer_qm_q[k] <= job_i.layer[k].qm;
      end
      layer_offset_q <= layer_offset;
      stream_bytes_q <= stream_bytes;
      stream_base_q <= stream_base;
      stream_on_q <= job_i.stream_enable;
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        for (int unsigned k = 0; k < MaxLayers; k++) begin
          stream_layers_q[s][k] <= layer_on[k] && (job_i.layer[k].stream == StreamWidth'(s));
        end
      end
    end
  end

  // place every layer's bytes into the transfer vector
  logic accept;
  logic placed_valid_q;
  logic placed_last_q;
  logic placed_data_q;
  logic [MaxStreams-1:0] placed_take_q;
  logic [MaxStreams-1:0] take;
  beat_bytes_t placed_q;
  beat_bytes_t placed;

  assign llr_ready_o = abort_i || (&(room_i | ~stream_on_q));
  assign accept = llr_valid_i && llr_ready_o && !clear;

  always_comb begin
    placed = '0;
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      beat_bytes_t layer_bytes;
      layer_bytes = '0;
      for (int unsigned b = 0; b < MaxQm; b++) begin
        if (layer_on_q[k] && (b < 32'(layer_qm_q[k]))) begin
          layer_bytes[b] = llr_i.llr[k][b];
        end
      end
      placed = placed | (layer_bytes << (8 * layer_offset_q[k]));
    end
  end

  // A stream takes an RE's bytes when its layers are data there. The layers of one stream
  // always agree, because a PT-RS port clears every layer of its stream.
  always_comb begin
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      take[s] = llr_i.data && ((llr_i.layer_data & stream_layers_q[s]) == stream_layers_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_valid_q <= 1'b0;
      placed_last_q  <= 1'b0;
      placed_data_q  <= 1'b0;
      placed_take_q  <= '0;
    end else if (clear) begin
      placed_valid_q <= 1'b0;
      placed_last_q  <= 1'b0;
      placed_data_q  <= 1'b0;
      placed_take_q  <= '0;
    end else begin
      placed_valid_q <= accept;
      if (accept) begin
        placed_last_q <= llr_i.last_of_job;
        placed_data_q <= llr_i.data;
        placed_take_q <= take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      placed_q <= placed;
    end
  end

  // Append to each stream's partial beat. The vector is rotated so that the stream's
  // bytes start at its fill level, and the bytes that wrap past the beat end start the
  // next partial beat.
  logic [MaxStreams-1:0][OffsetWidth-1:0] fill_q;
  beat_bytes_t [MaxStreams-1:0] partial_q;
  logic flush_pending_q;
  logic done_q;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] append_bytes;
  logic [MaxStreams-1:0][ByteCountWidth:0] total;
  logic [MaxStreams-1:0] emit_full;
  beat_bytes_t [MaxStreams-1:0] rotated;
  beat_bytes_t [MaxStreams-1:0] merged;

  // byte i of the result is byte i - amount of the value, modulo the beat
  function automatic beat_bytes_t rotate_up(beat_bytes_t value, offset_t amount);
    beat_bytes_t result;
    result = value;
    for (int unsigned level = 0; level < OffsetWidth; level++) begin
      if (amount[level]) begin
        result = (result << (8 << level)) | (result >> (BeatBits - (8 << level)));
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      append_bytes[s] = (placed_take_q[s] && stream_on_q[s]) ? stream_bytes_q[s] : '0;
      rotated[s] = rotate_up(placed_q, fill_q[s] - stream_base_q[s]);
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        merged[s][i] = (i < 32'(fill_q[s])) ? partial_q[s][i] : rotated[s][i];
      end
      total[s] = (ByteCountWidth + 1)'(fill_q[s]) + (ByteCountWidth + 1)'(append_bytes[s]);
      emit_full[s] = placed_valid_q && (total[s] >= (ByteCountWidth + 1)'(BeatBytes));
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
    end else if (placed_valid_q) begin
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        fill_q[s] <= OffsetWidth'(total[s]);
      end
      flush_pending_q <= placed_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (placed_valid_q && !flush_pending_q) begin
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        partial_q[s] <= emit_full[s] ? rotated[s] : merged[s];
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
        beat_data_o[s]  = BeatBits'(merged[s]);
        beat_bytes_o[s] = ByteCountWidth'(BeatBytes);
      end
    end
  end

  assign done_o = done_q;
  assign idle_o = !placed_valid_q && !flush_pending_q && (fill_q == '0);

`ifndef SYNTHESIS
  llr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    llr_valid_i && !llr_ready_o |=> llr_valid_i && $stable(
      llr_i
  ))
  else $error("ckd_dma_pack: llr transfer changed while stalled");

  nothing_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    (flush_pending_q || done_q) |-> !placed_valid_q)
  else $error("ckd_dma_pack: llr data after the job's last transfer");

  // The job fields are only valid while its transfers are placed, and the sum is taken
  // over every stream because the stream bases wrap at the beat.
  int unsigned transfer_bytes;
  always_comb begin
    transfer_bytes = 0;
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      transfer_bytes += 32'(stream_bytes_q[s]);
    end
  end

  transfer_fits_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    placed_valid_q && placed_data_q |-> transfer_bytes <= BeatBytes)
  else $error("ckd_dma_pack: a transfer takes more than a beat");

  for (genvar s = 0; s < MaxStreams; s++) begin : g_checks
    stream_layers_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && llr_i.data && stream_on_q[s] |->
          ((llr_i.layer_data & stream_layers_q[s]) == '0) ||
          ((llr_i.layer_data & stream_layers_q[s]) == stream_layers_q[s]))
    else $error("ckd_dma_pack: layers of stream %0d differ in layer_data", s);

    beat_needs_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept && stream_on_q[s] |-> room_i[s])
    else $error("ckd_dma_pack: stream %0d accepted without room", s);

    disabled_stream_silent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !stream_on_q[s] |-> !beat_valid_o[s])
    else $error("ckd_dma_pack: disabled stream %0d produced a beat", s);
  end
`endif

endmodule
