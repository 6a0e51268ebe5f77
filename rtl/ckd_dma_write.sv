module ckd_dma_write
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned BufferBeats = 32,
    parameter int unsigned BurstBeats = 16,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned IdWidth = Cfg.IdWidth,
    localparam int unsigned LenWidth = 8,
    localparam int unsigned ByteCountWidth = $clog2(BeatBytes + 1),
    localparam int unsigned WriteCountWidth = $clog2(Cfg.MaxWrites + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    // only this unit's own job fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // packed llr beats
    input  logic [MaxStreams-1:0]                     beat_valid_i,
    input  logic [MaxStreams-1:0][      BeatBits-1:0] beat_data_i,
    input  logic [MaxStreams-1:0][ByteCountWidth-1:0] beat_bytes_i,
    input  logic                                      pack_done_i,
    output logic [MaxStreams-1:0]                     room_o,

    // the record is read in place, so it is taken only once its last W beat is sent
    input  logic        record_valid_i,
    output logic        record_ready_o,
    input  record_req_t record_i,

    // axi write channels
    output logic                 aw_valid_o,
    input  logic                 aw_ready_i,
    output logic [AddrWidth-1:0] aw_addr_o,
    output logic [ LenWidth-1:0] aw_len_o,
    output logic                 w_valid_o,
    input  logic                 w_ready_i,
    output logic [ BeatBits-1:0] w_data_o,
    output logic [BeatBytes-1:0] w_strb_o,
    output logic                 w_last_o,
    output logic                 b_ready_o,
    input  logic                 b_valid_i,
    input  logic [  IdWidth-1:0] b_id_i,
    input  logic [          1:0] b_resp_i,

    output logic                       job_done_o,
    output logic                       write_error_o,
    output logic                       record_done_o,
    output logic                       record_error_o,
    output logic                       unexpected_o,
    output logic [WriteCountWidth-1:0] outstanding_o,
    output logic                       idle_o
);

  localparam int unsigned BeatAddrWidth = AddrWidth - 5;
  localparam int unsigned PointerWidth = $clog2(BufferBeats) + 1;
  localparam int unsigned BurstWidth = $clog2(BurstBeats);
  localparam int unsigned StreamWidth = $clog2(MaxStreams);
  localparam int unsigned EntryWidth = BeatBits + ByteCountWidth;
  localparam int unsigned PackBeats = 4;
  localparam int unsigned CreditWidth = $clog2(Cfg.MaxWrites * BurstBeats + 1);

  typedef logic [PointerWidth-1:0] pointer_t;

  typedef struct packed {
    logic record;
    logic [StreamWidth-1:0] stream;
    logic [BurstWidth-1:0] len;
  } burst_t;

  // stream buffers
  pointer_t [MaxStreams-1:0] write_pointer_q;
  pointer_t [MaxStreams-1:0] issue_pointer_q;
  pointer_t [MaxStreams-1:0] read_pointer_q;
  pointer_t [MaxStreams-1:0] stored;
  pointer_t [MaxStreams-1:0] unissued;
  logic [MaxStreams-1:0] buffer_read;
  logic [MaxStreams-1:0][EntryWidth-1:0] buffer_rdata;
  logic [MaxStreams-1:0] stream_on;

  for (genvar s = 0; s < MaxStreams; s++) begin : g_buffer
    assign stored[s] = write_pointer_q[s] - read_pointer_q[s];
    assign unissued[s] = write_pointer_q[s] - issue_pointer_q[s];
    assign room_o[s] = (stored[s] <= PointerWidth'(BufferBeats - PackBeats));
    assign stream_on[s] = job_i.stream_enable[s];

    ckd_ram_1r1w #(
        .Words(BufferBeats),
        .Width(EntryWidth)
    ) u_buffer (
        .clk_i    (clk_i),
        .wr_en_i  (beat_valid_i[s]),
        .wr_addr_i(write_pointer_q[s][PointerWidth-2:0]),
        .wr_data_i({beat_bytes_i[s], beat_data_i[s]}),
        .rd_en_i  (buffer_read[s]),
        .rd_addr_i(read_pointer_q[s][PointerWidth-2:0]),
        .rd_data_o(buffer_rdata[s])
    );
  end

  // burst choice: a full aligned burst, or whatever is left once the job is packed
  logic [MaxStreams-1:0][BeatAddrWidth-1:0] cursor_q;
  logic [MaxStreams-1:0] cursor_loaded_q;
  logic [MaxStreams-1:0][BeatAddrWidth-1:0] cursor;
  logic [MaxStreams-1:0][BurstWidth:0] burst_beats;
  logic [MaxStreams-1:0] stream_ready;

  for (genvar s = 0; s < MaxStreams; s++) begin : g_choice
    logic [BurstWidth:0] to_boundary;

    assign cursor[s] = cursor_loaded_q[s] ? cursor_q[s] : job_i.llr_base[s][AddrWidth-1:5];
    assign to_boundary = (BurstWidth + 1)'(BurstBeats) -
        (BurstWidth + 1)'(cursor[s][BurstWidth-1:0]);
    assign burst_beats[s] = (PointerWidth'(to_boundary) < unissued[s]) ? to_boundary :
        (BurstWidth + 1)'(unissued[s]);
    assign stream_ready[s] = stream_on[s] && (unissued[s] != '0) &&
        ((PointerWidth'(to_boundary) <= unissued[s]) || pack_done_i);
  end

  // address channel
  logic aw_valid_q;
  logic [AddrWidth-1:0] aw_addr_q;
  logic [LenWidth-1:0] aw_len_q;
  logic aw_free;
  logic record_issued_q;
  logic record_issue;
  logic stream_issue;
  logic [StreamWidth-1:0] stream_index;
  logic [StreamWidth-1:0] last_stream_q;
  logic stream_any;
  logic burst_push;
  logic burst_push_ready;
  burst_t burst_in;
  logic response_push_ready;
  logic [WriteCountWidth-1:0] response_count;
  logic [WriteCountWidth-1:0] llr_outstanding_q;

  assign aw_free = !aw_valid_q || aw_ready_i;

  ckd_round_robin #(
      .Count(MaxStreams)
  ) u_round_robin (
      .request_i(stream_ready),
      .last_i   (last_stream_q),
      .valid_o  (stream_any),
      .index_o  (stream_index)
  );

  // the record goes first; a record whose burst is issued is written even during an abort
  assign record_issue = aw_free && burst_push_ready && response_push_ready && !abort_i &&
      record_valid_i && !record_issued_q;
  assign stream_issue = aw_free && burst_push_ready && response_push_ready && !abort_i &&
      !record_issue && stream_any;
  assign burst_push = record_issue || stream_issue;

  always_comb begin
    burst_in.record = record_issue;
    burst_in.stream = stream_index;
    burst_in.len = record_issue ? BurstWidth'(RecordBeats - 1) :
        BurstWidth'(burst_beats[stream_index] - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      last_stream_q <= '0;
    end else if (burst_push) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= record_issue ? record_i.addr[AddrWidth-1:0] : {cursor[stream_index], 5'b0};
      aw_len_q   <= LenWidth'(burst_in.len);
      if (stream_issue) begin
        last_stream_q <= stream_index;
      end
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_addr_o  = aw_addr_q;
  assign aw_len_o   = aw_len_q;

  // stream pointers and cursors
  logic w_fetch;
  logic fetch_record;
  logic [StreamWidth-1:0] fetch_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      issue_pointer_q <= '0;
      read_pointer_q <= '0;
      cursor_q <= '0;
      cursor_loaded_q <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      issue_pointer_q <= '0;
      read_pointer_q  <= '0;
      cursor_loaded_q <= '0;
    end else begin
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        // an abort drops every beat that no issued burst owns
        if (abort_i) begin
          write_pointer_q[s] <= issue_pointer_q[s];
        end else if (beat_valid_i[s]) begin
          write_pointer_q[s] <= write_pointer_q[s] + 1'b1;
        end
        if (stream_issue && (stream_index == StreamWidth'(unsigned'(s)))) begin
          issue_pointer_q[s] <= issue_pointer_q[s] + PointerWidth'(burst_beats[s]);
          // only a stream's last burst of the job stops short of a burst boundary
          cursor_q[s] <= {cursor[s][BeatAddrWidth-1:BurstWidth] + 1'b1, BurstWidth'(0)};
          cursor_loaded_q[s] <= 1'b1;
        end
        if (buffer_read[s]) begin
          read_pointer_q[s] <= read_pointer_q[s] + 1'b1;
        end
      end
    end
  end

  // Bursts awaiting their W beats. The W beat is driven from the output register of its
  // stream buffer, or from the record port, so the next beat is read only when the
  // present one is taken.
  logic [WriteCountWidth-1:0] burst_count;
  logic burst_valid;
  burst_t burst_out;
  logic burst_pop;
  logic [BurstWidth-1:0] fetch_index_q;
  logic w_valid_q;
  logic w_record_q;
  logic [StreamWidth-1:0] w_stream_q;
  logic w_last_q;
  logic w_record_beat_q;
  logic [ByteCountWidth-1:0] w_bytes;

  ckd_fifo #(
      .T(burst_t),
      .Depth(Cfg.MaxWrites)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_push),
      .in_ready_o (burst_push_ready),
      .in_i       (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_o      (burst_out),
      .count_o    (burst_count)
  );

  assign fetch_record = burst_out.record;
  assign fetch_stream = burst_out.stream;
  assign w_fetch = burst_valid && (!w_valid_q || w_ready_i);
  assign burst_pop = w_fetch && (fetch_index_q == burst_out.len);

  for (genvar s = 0; s < MaxStreams; s++) begin : g_read
    assign buffer_read[s] = w_fetch && !fetch_record &&
        (fetch_stream == StreamWidth'(unsigned'(s)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_index_q <= '0;
      w_valid_q <= 1'b0;
      w_record_q <= 1'b0;
      w_stream_q <= '0;
      w_last_q <= 1'b0;
      w_record_beat_q <= 1'b0;
    end else begin
      if (w_fetch) begin
        fetch_index_q <= burst_pop ? '0 : fetch_index_q + 1'b1;
        w_valid_q <= 1'b1;
        w_record_q <= fetch_record;
        w_stream_q <= fetch_stream;
        w_last_q <= burst_pop;
        w_record_beat_q <= fetch_index_q[0];
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign w_bytes = w_record_q ? ByteCountWidth'(BeatBytes) :
      buffer_rdata[w_stream_q][BeatBits+:ByteCountWidth];
  assign w_valid_o = w_valid_q;
  assign w_data_o = w_record_q ? record_i.data[{w_record_beat_q, 8'b0}+:BeatBits] :
      buffer_rdata[w_stream_q][BeatBits-1:0];
  assign w_last_o = w_last_q;

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      w_strb_o[i] = (i < 32'(w_bytes));
    end
  end

  // record port
  assign record_ready_o = w_valid_q && w_ready_i && w_record_q && w_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_issued_q <= 1'b0;
    end else if (record_ready_o) begin
      record_issued_q <= 1'b0;
    end else if (record_issue) begin
      record_issued_q <= 1'b1;
    end
  end

  // responses, in issue order on one id
  logic b_valid_q;
  logic [IdWidth-1:0] b_id_q;
  logic [1:0] b_resp_q;
  logic response_valid;
  logic response_record;
  logic response_match;
  logic job_done_q;
  logic job_done_sent_q;
  logic write_error_q;
  logic record_done_q;
  logic record_error_q;
  logic unexpected_q;
  logic job_complete;

  assign b_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
    end else begin
      b_valid_q <= b_valid_i;
      if (b_valid_i) begin
        b_id_q   <= b_id_i;
        b_resp_q <= b_resp_i;
      end
    end
  end

  ckd_fifo #(
      .T(logic),
      .Depth(Cfg.MaxWrites)
  ) u_responses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_push),
      .in_ready_o (response_push_ready),
      .in_i       (record_issue),
      .out_valid_o(response_valid),
      .out_ready_i(response_match),
      .out_o      (response_record),
      .count_o    (response_count)
  );

  // a burst still waiting on the address channel cannot have been answered yet
  assign response_match = b_valid_q && (b_id_q == IdWidth'(WriteId)) && response_valid &&
      !(aw_valid_q && (response_count == WriteCountWidth'(1'b1)));
  assign outstanding_o = response_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_outstanding_q <= '0;
    end else begin
      llr_outstanding_q <= llr_outstanding_q + WriteCountWidth'(stream_issue)
          - WriteCountWidth'(response_match && !response_record);
    end
  end

  // the job is done once it is packed, every beat is issued and every llr response is back
  assign job_complete = pack_done_i && (unissued == '0) && (llr_outstanding_q == '0) &&
      !job_done_sent_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_done_q <= 1'b0;
      job_done_sent_q <= 1'b0;
      write_error_q <= 1'b0;
      record_done_q <= 1'b0;
      record_error_q <= 1'b0;
      unexpected_q <= 1'b0;
    end else begin
      job_done_q <= job_complete && !flush_i;
      if (flush_i) begin
        job_done_sent_q <= 1'b0;
      end else if (job_complete) begin
        job_done_sent_q <= 1'b1;
      end
      write_error_q  <= response_match && !response_record && (b_resp_q != RespOkay);
      record_done_q  <= response_match && response_record;
      record_error_q <= response_match && response_record && (b_resp_q != RespOkay);
      unexpected_q   <= b_valid_q && !response_match;
    end
  end

  assign job_done_o = job_done_q;
  assign write_error_o = write_error_q;
  assign record_done_o = record_done_q;
  assign record_error_o = record_error_q;
  assign unexpected_o = unexpected_q;

  assign idle_o = !aw_valid_q && (response_count == '0) && (burst_count == '0) && !w_valid_q &&
      !record_issued_q && (stored == '0) && !b_valid_q;

`ifndef SYNTHESIS
  // bursts accepted on the address channel, retired at the response register; the design's
  // own count and its stray flag must agree with this one
  logic [WriteCountWidth:0] open_q;
  logic shadow_legal;
  logic shadow_stray_q;

  assign shadow_legal = b_valid_q && (b_id_q == IdWidth'(WriteId)) && (open_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      shadow_stray_q <= 1'b0;
    end else begin
      shadow_stray_q <= b_valid_q && !shadow_legal;
      open_q <= open_q + (WriteCountWidth + 1)'(aw_valid_o && aw_ready_i) -
          (WriteCountWidth + 1)'(shadow_legal);
    end
  end

  every_burst_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(outstanding_o) == 32'(open_q) + (aw_valid_o ? 32'd1 : 32'd0))
  else $error("ckd_dma_write: burst count lost or duplicated a response");

  stray_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unexpected_o == shadow_stray_q)
  else $error("ckd_dma_write: stray response not flagged, or a real one flagged");

  // w beats owed by bursts already on the address channel
  logic [CreditWidth-1:0] w_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_q + (burst_push ? CreditWidth'(burst_in.len) + 1'b1 : '0)
          - CreditWidth'(w_valid_o && w_ready_i);
    end
  end

  w_behind_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> (w_owed_q != '0))
  else $error("ckd_dma_write: w beat ahead of its burst");

  // each stream's bursts tile its region from the base upward
  logic [MaxStreams-1:0][BeatAddrWidth-1:0] issued_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_beats_q <= '0;
    end else if (flush_i) begin
      issued_beats_q <= '0;
    end else if (stream_issue) begin
      issued_beats_q[stream_index] <= issued_beats_q[stream_index] +
          BeatAddrWidth'(burst_beats[stream_index]);
    end
  end

  for (genvar s = 0; s < MaxStreams; s++) begin : g_checks
    stream_address_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_issue && (stream_index == StreamWidth'(unsigned'(s))) |->
          (cursor[s] == job_i.llr_base[s][AddrWidth-1:5] + issued_beats_q[s]))
    else $error("ckd_dma_write: stream %0d burst out of address order", s);

    buffer_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stored[s] <= PointerWidth'(BufferBeats))
    else $error("ckd_dma_write: stream %0d buffer overflow", s);

    read_only_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_read[s] |-> (read_pointer_q[s] != issue_pointer_q[s]))
    else $error("ckd_dma_write: stream %0d beat read before its burst", s);

    burst_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_issue && (stream_index == StreamWidth'(unsigned'(s))) |->
          (PointerWidth'(burst_beats[s]) <= unissued[s]))
    else $error("ckd_dma_write: stream %0d burst issued before its data", s);
  end

  // a burst still owing w beats has its response outstanding too
  bursts_within_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_count <= response_count)
  else $error("ckd_dma_write: burst without an outstanding response");

  idle_means_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (open_q == '0) && !aw_valid_o && !w_valid_o)
  else $error("ckd_dma_write: idle with a write in flight");

  responses_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_ready_o)
  else $error("ckd_dma_write: BREADY low");

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      {aw_addr_o, aw_len_o}
  ))
  else $error("ckd_dma_write: AW changed while stalled");

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      {w_data_o, w_strb_o, w_last_o}
  ))
  else $error("ckd_dma_write: W changed while stalled");

  aw_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> ({1'b0, aw_addr_o[11:0]} + (({5'b0, aw_len_o} + 13'd1) << 5) <= 13'h1000))
  else $error("ckd_dma_write: burst crosses a 4 KB boundary");

  writes_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_o <= WriteCountWidth'(Cfg.MaxWrites))
  else $error("ckd_dma_write: too many writes outstanding");

  flush_when_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |-> (llr_outstanding_q == '0) && (stored == '0))
  else $error("ckd_dma_write: flush with llr writes in flight");

  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_i && !record_ready_o |=> record_valid_i && $stable(
      record_i
  ))
  else $error("ckd_dma_write: record changed while stalled");

  record_issued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_issued_q |-> record_valid_i)
  else $error("ckd_dma_write: record withdrawn after its burst was issued");
`endif

`ifndef SYNTHESIS
  // write-once invariants
  logic aw_record_q;
  logic [StreamWidth-1:0] aw_stream_q;
  logic [MaxStreams-1:0][BeatAddrWidth-1:0] taken_end_q;
  logic [MaxStreams-1:0][BeatAddrWidth-1:0] cursor_offset;
  logic [BeatAddrWidth-1:0] aw_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_record_q <= 1'b0;
      aw_stream_q <= '0;
    end else if (burst_push) begin
      aw_record_q <= record_issue;
      aw_stream_q <= stream_index;
    end
  end

  assign aw_offset = aw_addr_o[AddrWidth-1:5] - job_i.llr_base[aw_stream_q][AddrWidth-1:5];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_end_q <= '0;
    end else if (flush_i) begin
      taken_end_q <= '0;
    end else if (aw_valid_o && aw_ready_i && !aw_record_q) begin
      taken_end_q[aw_stream_q] <= aw_offset + BeatAddrWidth'(aw_len_o) + 1'b1;
    end
  end

  fetch_within_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid ? (fetch_index_q <= burst_out.len) : (fetch_index_q == '0))
  else $error("ckd_dma_write: W fetch index past its burst");

  for (genvar s = 0; s < MaxStreams; s++) begin : g_once
    assign cursor_offset[s] = cursor[s] - job_i.llr_base[s][AddrWidth-1:5];

    read_behind_issue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unissued[s] <= stored[s])
    else $error("ckd_dma_write: stream %0d buffer read past its issued beats", s);

    cursor_past_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cursor_offset[s] - issued_beats_q[s] < BeatAddrWidth'(BurstBeats))
    else $error("ckd_dma_write: stream %0d cursor apart from its issued beats", s);

    padding_after_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cursor_offset[s] != issued_beats_q[s]) |-> (unissued[s] == '0))
    else $error("ckd_dma_write: stream %0d beats after its last short burst", s);

    pending_below_cursor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_record_q && (aw_stream_q == StreamWidth'(unsigned'(s))) |->
          ({1'b0, aw_offset} + (BeatAddrWidth + 1)'(aw_len_o) < {1'b0, cursor_offset[s]}) &&
          (aw_offset >= taken_end_q[s]))
    else $error("ckd_dma_write: stream %0d burst on AW outside its free range", s);
  end

  llr_bursts_ascend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && aw_ready_i && !aw_record_q |-> (aw_offset >= taken_end_q[aw_stream_q]))
  else $error("ckd_dma_write: llr beat address written twice in one job");
`endif

endmodule
