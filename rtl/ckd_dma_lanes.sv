module ckd_dma_lanes
  import ckd_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    parameter int unsigned BuiltLanes = Lanes,
    parameter int unsigned AddrWidth = 48,
    parameter int unsigned BufferBeats = 64,
    parameter int unsigned BurstBeats = 16,
    parameter int unsigned SpanDepth = 4,
    parameter int unsigned SpanWidth = 10,
    localparam int unsigned LaneWidth = (Lanes > 1) ? $clog2(Lanes) : 1,
    localparam int unsigned BeatAddrWidth = AddrWidth - 5,
    localparam int unsigned LenWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // clear_i stops the bursts and empties the buffers, head_clear_i drops the head beats
    input logic clear_i,
    input logic head_clear_i,

    // spans of whole beats to read, one queue per lane
    input  logic [Lanes-1:0]                    span_valid_i,
    output logic [Lanes-1:0]                    span_ready_o,
    input  logic [Lanes-1:0][BeatAddrWidth-1:0] span_beat_i,
    input  logic [Lanes-1:0][    SpanWidth-1:0] span_beats_i,

    // bursts towards the read channel, len in beats minus one
    output logic                 burst_valid_o,
    input  logic                 burst_ready_i,
    output logic [LaneWidth-1:0] burst_lane_o,
    output logic [AddrWidth-1:0] burst_addr_o,
    output logic [ LenWidth-1:0] burst_len_o,

    input logic                 beat_valid_i,
    input logic [LaneWidth-1:0] beat_lane_i,
    input logic [ BeatBits-1:0] beat_data_i,

    // each buffer's output register holds its lane's head beat
    output logic [Lanes-1:0]               head_valid_o,
    input  logic [Lanes-1:0]               head_pop_i,
    output logic [Lanes-1:0][BeatBits-1:0] head_data_o,

    // no span, burst, reservation or buffered beat, the head beats aside
    output logic idle_o
);

  localparam int unsigned BurstWidth = $clog2(BurstBeats);
  localparam int unsigned BufferPointerWidth = $clog2(BufferBeats);
  localparam int unsigned BufferCountWidth = $clog2(BufferBeats + 1);
  localparam int unsigned SpanCountWidth = $clog2(SpanDepth + 1);

  typedef struct packed {
    logic [BeatAddrWidth-1:0] beat;
    logic [SpanWidth-1:0] beats;
  } span_t;

  // spans, cut into bursts that end on a burst boundary
  span_t [Lanes-1:0] span_in;
  logic [Lanes-1:0] span_valid;
  span_t [Lanes-1:0] span_out;
  logic [Lanes-1:0] span_pop;
  logic [Lanes-1:0][SpanCountWidth-1:0] span_count;
  logic [Lanes-1:0][BeatAddrWidth-1:0] cursor_q;
  logic [Lanes-1:0][SpanWidth-1:0] left_q;
  logic [Lanes-1:0][BufferCountWidth-1:0] reserved_q;
  logic [Lanes-1:0][BurstWidth:0] burst_beats;
  logic [Lanes-1:0] eligible;
  logic [Lanes-1:0] grant;
  logic [Lanes-1:0] buffer_read;

  for (genvar l = 0; l < Lanes; l++) begin : g_burst
    logic [BurstWidth:0] to_boundary;

    assign span_in[l] = '{beat: span_beat_i[l], beats: span_beats_i[l]};

    ckd_fifo #(
        .T(span_t),
        .Depth(SpanDepth)
    ) u_spans (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (span_valid_i[l]),
        .in_ready_o (span_ready_o[l]),
        .in_i       (span_in[l]),
        .out_valid_o(span_valid[l]),
        .out_ready_i(span_pop[l]),
        .out_o      (span_out[l]),
        .count_o    (span_count[l])
    );

    assign span_pop[l] = span_valid[l] && (left_q[l] == '0);
    assign to_boundary = (BurstWidth + 1)'(BurstBeats) -
        (BurstWidth + 1)'(cursor_q[l][BurstWidth-1:0]);
    assign burst_beats[l] = (SpanWidth'(to_boundary) < left_q[l]) ? to_boundary :
        (BurstWidth + 1)'(left_q[l]);
    assign eligible[l] = (left_q[l] != '0) &&
        ((BufferCountWidth + 1)'(reserved_q[l]) + (BufferCountWidth + 1)'(burst_beats[l]) <=
         (BufferCountWidth + 1)'(BufferBeats));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
      left_q <= '0;
      reserved_q <= '0;
    end else if (clear_i) begin
      cursor_q <= '0;
      left_q <= '0;
      reserved_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (span_pop[l]) begin
          cursor_q[l] <= span_out[l].beat;
          left_q[l]   <= span_out[l].beats;
        end else if (grant[l]) begin
          // every burst but a span's last ends on a burst boundary, and the cursor is
          // reloaded after the last one, so the next boundary is always right
          cursor_q[l] <= {cursor_q[l][BeatAddrWidth-1:BurstWidth] + 1'b1, BurstWidth'(0)};
          left_q[l]   <= left_q[l] - SpanWidth'(burst_beats[l]);
        end
        reserved_q[l] <= reserved_q[l] + (grant[l] ? BufferCountWidth'(burst_beats[l]) : '0)
            - BufferCountWidth'(buffer_read[l]);
      end
    end
  end

  // round robin from the lane after the last grant
  logic [LaneWidth-1:0] grant_index;
  logic grant_any;
  logic burst_free;
  logic burst_valid_q;
  logic [LaneWidth-1:0] burst_lane_q;
  logic [AddrWidth-1:0] burst_addr_q;
  logic [LenWidth-1:0] burst_len_q;

  if (Lanes > 1) begin : g_arbiter
    logic [LaneWidth-1:0] last_grant_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_grant_q <= '0;
      end else if (!clear_i && burst_free && grant_any) begin
        last_grant_q <= grant_index;
      end
    end

    ckd_round_robin #(
        .Count(Lanes)
    ) u_round_robin (
        .request_i(eligible),
        .last_i   (last_grant_q),
        .valid_o  (grant_any),
        .index_o  (grant_index)
    );
  end else begin : g_single
    assign grant_any   = eligible[0];
    assign grant_index = '0;
  end

  assign burst_free = !burst_valid_q || burst_ready_i;

  for (genvar l = 0; l < Lanes; l++) begin : g_grant
    assign grant[l] = burst_free && grant_any && !clear_i &&
        (grant_index == LaneWidth'(unsigned'(l)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      burst_lane_q  <= '0;
      burst_addr_q  <= '0;
      burst_len_q   <= '0;
    end else if (clear_i) begin
      burst_valid_q <= 1'b0;
    end else if (burst_free) begin
      burst_valid_q <= grant_any;
      if (grant_any) begin
        burst_lane_q <= grant_index;
        burst_addr_q <= {cursor_q[grant_index], 5'b0};
        burst_len_q  <= LenWidth'(burst_beats[grant_index]) - 1'b1;
      end
    end
  end

  assign burst_valid_o = burst_valid_q;
  assign burst_lane_o  = burst_lane_q;
  assign burst_addr_o  = burst_addr_q;
  assign burst_len_o   = burst_len_q;

  // read buffers
  logic [Lanes-1:0] head_valid_q;
  logic [Lanes-1:0] buffer_write;
  logic [Lanes-1:0][BufferCountWidth-1:0] stored_q;
  logic [Lanes-1:0][BufferPointerWidth-1:0] write_pointer_q;
  logic [Lanes-1:0][BufferPointerWidth-1:0] read_pointer_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_buffer_control
    if (l < BuiltLanes) begin : g_built
      assign buffer_write[l] = beat_valid_i && !clear_i &&
          (beat_lane_i == LaneWidth'(unsigned'(l)));
      assign buffer_read[l] = (stored_q[l] != '0) && !clear_i &&
          (!head_valid_q[l] || head_pop_i[l]);
    end else begin : g_absent
      assign buffer_write[l] = 1'b0;
      assign buffer_read[l]  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
    end else if (clear_i) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      stored_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (buffer_write[l]) begin
          write_pointer_q[l] <= write_pointer_q[l] + 1'b1;
        end
        if (buffer_read[l]) begin
          read_pointer_q[l] <= read_pointer_q[l] + 1'b1;
        end
        stored_q[l] <= stored_q[l] + BufferCountWidth'(buffer_write[l])
            - BufferCountWidth'(buffer_read[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
    end else if (head_clear_i) begin
      head_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (buffer_read[l]) begin
          head_valid_q[l] <= 1'b1;
        end else if (head_pop_i[l]) begin
          head_valid_q[l] <= 1'b0;
        end
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_buffer
    if (l < BuiltLanes) begin : g_built
      ckd_ram_1r1w #(
          .Words(BufferBeats),
          .Width(BeatBits)
      ) u_buffer (
          .clk_i    (clk_i),
          .wr_en_i  (buffer_write[l]),
          .wr_addr_i(write_pointer_q[l]),
          .wr_data_i(beat_data_i),
          .rd_en_i  (buffer_read[l]),
          .rd_addr_i(read_pointer_q[l]),
          .rd_data_o(head_data_o[l])
      );
    end else begin : g_absent
      assign head_data_o[l] = '0;
    end
  end

  assign head_valid_o = head_valid_q;
  assign idle_o = (span_count == '0) && (left_q == '0) && !burst_valid_q && (reserved_q == '0) &&
      (stored_q == '0);

`ifndef SYNTHESIS
  burst_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    burst_valid_o && !burst_ready_i |=> burst_valid_o &&
        $stable(
      {burst_lane_o, burst_addr_o, burst_len_o}
  ))
  else $error("ckd_dma_lanes: burst request changed while stalled");

  burst_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> ({1'b0, burst_addr_o[11:0]} + (({5'b0, burst_len_o} + 13'd1) << 5)
        <= 13'h1000))
  else $error("ckd_dma_lanes: burst crosses a 4 KB boundary");

  for (genvar l = 0; l < Lanes; l++) begin : g_checks
    reserved_within_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserved_q[l] <= BufferCountWidth'(BufferBeats))
    else $error("ckd_dma_lanes: lane %0d reserved past its buffer", l);

    stored_within_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stored_q[l] <= reserved_q[l])
    else $error("ckd_dma_lanes: lane %0d holds beats it never asked for", l);

    beat_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !clear_i && (beat_lane_i == LaneWidth'(unsigned'(l))) |->
          (stored_q[l] < reserved_q[l]))
    else $error("ckd_dma_lanes: beat for lane %0d without a reservation", l);

    span_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      span_valid_i[l] |-> (span_beats_i[l] != '0))
    else $error("ckd_dma_lanes: empty span on lane %0d", l);
  end
`endif

endmodule
