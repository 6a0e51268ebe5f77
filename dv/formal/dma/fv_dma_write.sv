module fv_dma_write
  import ckd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    input job_t job_i,

    // abstract packer: any beat pattern within the room it is given
    input logic [MaxStreams-1:0] beat_valid_i,
    input logic                  pack_done_i,

    input logic        record_valid_i,
    input record_req_t record_i,

    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       b_valid_i,
    input logic [1:0] b_id_i,
    input logic [1:0] b_resp_i,

    // the beat address watched for a second write
    input logic [10:0] watch_i
);

  // reduced configuration
  localparam cfg_t CfgFormal = '{
      NumAntennas: 2,
      NumLayers: 1,
      MaxPrbs: 273,
      AddrWidth: 16,
      IdWidth: 2,
      QueueDepth: 16,
      MaxReads: 4,
      MaxWrites: 2
  };
  localparam int unsigned BufferBeats = 8;
  localparam int unsigned BurstBeats = 4;
  localparam int unsigned CountWidth = $clog2(CfgFormal.MaxWrites + 1);
  localparam int unsigned OwedWidth = 8;

  logic [MaxStreams-1:0] room;
  logic record_ready;
  logic aw_valid;
  logic [15:0] aw_addr;
  logic [7:0] aw_len;
  logic w_valid;
  logic [BeatBits-1:0] w_data;
  logic [BeatBytes-1:0] w_strb;
  logic w_last;
  logic b_ready;
  logic job_done;
  logic write_error;
  logic record_done;
  logic record_error;
  logic unexpected;
  logic [CountWidth-1:0] outstanding;
  logic write_idle;

  ckd_dma_write #(
      .Cfg(CfgFormal),
      .BufferBeats(BufferBeats),
      .BurstBeats(BurstBeats)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .abort_i       (abort_i),
      .job_i         (job_i),
      .beat_valid_i  (beat_valid_i),
      .beat_data_i   ('0),
      .beat_bytes_i  ('0),
      .pack_done_i   (pack_done_i),
      .room_o        (room),
      .record_valid_i(record_valid_i),
      .record_ready_o(record_ready),
      .record_i      (record_i),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready_i),
      .aw_addr_o     (aw_addr),
      .aw_len_o      (aw_len),
      .w_valid_o     (w_valid),
      .w_ready_i     (w_ready_i),
      .w_data_o      (w_data),
      .w_strb_o      (w_strb),
      .w_last_o      (w_last),
      .b_ready_o     (b_ready),
      .b_valid_i     (b_valid_i),
      .b_id_i        (b_id_i),
      .b_resp_i      (b_resp_i),
      .job_done_o    (job_done),
      .write_error_o (write_error),
      .record_done_o (record_done),
      .record_error_o(record_error),
      .unexpected_o  (unexpected),
      .outstanding_o (outstanding),
      .idle_o        (write_idle)
  );

  // start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // inputs held by their producers
  logic record_wait_q;
  logic [15:0] record_addr_held_q;
  job_t job_held_q;
  logic [10:0] watch_held_q;
  logic done_q;
  logic [MaxStreams-1:0][4:0] beats_q;

  always_ff @(posedge clk_i) begin
    record_wait_q <= rst_ni && record_valid_i && !record_ready;
    record_addr_held_q <= record_i.addr[15:0];
    job_held_q <= job_i;
    watch_held_q <= watch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      beats_q <= '0;
    end else if (flush_i) begin
      done_q  <= 1'b0;
      beats_q <= '0;
    end else begin
      done_q <= pack_done_i;
      for (int unsigned s = 0; s < MaxStreams; s++) begin
        beats_q[s] <= beats_q[s] + (beat_valid_i[s] ? 1'b1 : 1'b0);
      end
    end
  end

  // abstract subordinate: a write response only for a burst whose address and last data beat
  // it has taken, or a stray one; the response is judged at the dut's response register
  logic [CountWidth:0] open_q;
  logic [CountWidth:0] complete_q;
  logic b_valid_q;
  logic [1:0] b_id_q;
  logic legal;
  logic stray_q;
  logic [CountWidth:0] open_left;
  logic [CountWidth:0] complete_left;
  logic [OwedWidth-1:0] owed_q;
  logic aw_stalled_q;
  logic aw_new;
  logic w_take;
  logic aw_take;
  logic [1:0] watched_q;
  logic watch_hit;
  logic [10:0] aw_beat;

  assign aw_take = aw_valid && aw_ready_i;
  assign w_take = w_valid && w_ready_i;
  assign aw_new = aw_valid && !aw_stalled_q;
  assign legal = b_valid_q && (b_id_q == 2'(WriteId)) && (open_q != '0);
  assign open_left = open_q - (legal ? 1'b1 : 1'b0);
  assign complete_left = complete_q - (legal ? 1'b1 : 1'b0);
  assign aw_beat = aw_addr[15:5];
  assign watch_hit = aw_take && !aw_addr[15] && (watch_i >= aw_beat) &&
      (watch_i <= aw_beat + 11'(aw_len));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      complete_q <= '0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      stray_q <= 1'b0;
      owed_q <= '0;
      aw_stalled_q <= 1'b0;
      watched_q <= '0;
    end else begin
      b_valid_q <= b_valid_i;
      b_id_q <= b_id_i;
      stray_q <= b_valid_q && !legal;
      aw_stalled_q <= aw_valid && !aw_ready_i;
      open_q <= open_left + (aw_take ? 1'b1 : 1'b0);
      complete_q <= complete_left + ((w_take && w_last) ? 1'b1 : 1'b0);
      owed_q <= owed_q + (aw_new ? OwedWidth'(aw_len) + 1'b1 : '0) - (w_take ? 1'b1 : 1'b0);
      if (flush_i) begin
        watched_q <= '0;
      end else if (watch_hit && (watched_q != 2'd3)) begin
        watched_q <= watched_q + 1'b1;
      end
    end
  end

  // beats taken into each stream buffer and beats issued in bursts since the flush
  logic [MaxStreams-1:0][ 4:0] accepted_q;
  logic [MaxStreams-1:0][ 4:0] issued_q;
  logic [MaxStreams-1:0][10:0] base;
  logic [MaxStreams-1:0][11:0] cursor_offset;

  for (genvar s = 0; s < MaxStreams; s++) begin : g_ghost
    assign base[s] = job_i.llr_base[s][15:5];
    assign cursor_offset[s] = {1'b0, u_write.cursor[s] - base[s]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accepted_q[s] <= '0;
        issued_q[s]   <= '0;
      end else if (flush_i) begin
        accepted_q[s] <= '0;
        issued_q[s]   <= '0;
      end else begin
        if (abort_i) begin
          accepted_q[s] <= issued_q[s];
        end else if (beat_valid_i[s]) begin
          accepted_q[s] <= accepted_q[s] + 1'b1;
        end
        if (u_write.stream_issue && (u_write.stream_index == 2'(s))) begin
          issued_q[s] <= issued_q[s] + 5'(u_write.burst_beats[s]);
        end
      end
    end
  end

  // job fields as ckd_cmd decodes them
  always @(posedge clk_i) begin
    if (!first_q) begin
      // only the fields this unit reads
      job_constant :
      assume (job_i.layer_enable == job_held_q.layer_enable &&
              job_i.layer == job_held_q.layer &&
              job_i.stream_enable == job_held_q.stream_enable &&
              job_i.llr_base == job_held_q.llr_base);
      watch_constant : assume (watch_i == watch_held_q);
    end
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      logic qm_legal;
      qm_legal = job_i.layer[k].qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8};
      if (job_i.layer_enable[k]) begin
        assume (qm_legal);
      end
      if (k >= CfgFormal.NumLayers) begin
        assume (!job_i.layer_enable[k]);
      end
      for (int unsigned j = 0; j < MaxLayers; j++) begin
        if (job_i.layer_enable[k] && job_i.layer_enable[j] &&
            (job_i.layer[k].stream == job_i.layer[j].stream)) begin
          assume (job_i.layer[k].qm == job_i.layer[j].qm);
        end
      end
    end
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      logic used;
      used = 1'b0;
      for (int unsigned k = 0; k < MaxLayers; k++) begin
        used = used || (job_i.layer_enable[k] && (job_i.layer[k].stream == 2'(s)));
      end
      assume (job_i.stream_enable[s] == used);
      // streams in separate regions below the record region, each far longer than a job
      assume (job_i.llr_base[s][4:0] == '0 && job_i.llr_base[s][15:11] == 5'(s << 1));
    end
    record_placed : assume (record_i.addr[15] && record_i.addr[5:0] == '0);

    if (first_q) begin
      start_in_reset : assume (!rst_ni);
    end else begin
      reset_held : assume (rst_ni);
    end
    if (record_wait_q) begin
      record_held : assume (record_valid_i && (record_i.addr[15:0] == record_addr_held_q));
    end
    // the packer writes only into room it was given, stays done until the flush, and
    // writes nothing once done; a job is far shorter than a stream's region
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      if (beat_valid_i[s]) begin
        assume (room[s] && job_i.stream_enable[s] && !done_q && !pack_done_i &&
                (beats_q[s] < 5'd16) && !abort_i && !flush_i);
      end
    end
    if (done_q && !flush_i) begin
      done_held : assume (pack_done_i);
    end
    if (flush_i || abort_i) begin
      done_cleared : assume (!pack_done_i);
    end
    if (flush_i) begin
      flush_after_drain : assume (write_idle);
    end
    // no response for a burst whose data is still to come
    if (b_valid_i && (b_id_i == 2'(WriteId)) && (open_left != '0)) begin
      response_after_data : assume (complete_left != '0);
    end

    if (rst_ni && !first_q) begin
`ifndef FV_ONCE
      // every burst gets exactly one response: the dut's count follows the subordinate's
      outstanding_matches : assert (32'(outstanding) == 32'(open_q) + (aw_valid ? 32'd1 : 32'd0));

      writes_within_limit : assert (outstanding <= CountWidth'(CfgFormal.MaxWrites));

      // a response is flagged exactly when nothing is outstanding on its id
      stray_flagged : assert (unexpected == stray_q);

      aw_in_4k :
      assert (!aw_valid || (13'(aw_addr[11:0]) + 13'(aw_len + 9'd1) * 13'd32 <= 13'h1000));

      idle_means_quiet : assert (!write_idle || (open_q == '0 && !aw_valid && !w_valid));

      responses_taken : assert (b_ready);
`endif

`ifdef FV_ORDER
      // w beats never run ahead of the bursts on the address channel
      w_behind_aw : assert (!w_take || (owed_q != '0) || aw_new);
`endif

`ifdef FV_ONCE
      // each llr beat address is written at most once per job
      llr_written_once : assert (watched_q <= 2'd1);
`endif

      // reachability of the cases the proof is about
      full_cover : cover (outstanding == CountWidth'(CfgFormal.MaxWrites));
      watched_cover : cover (watched_q == 2'd1 && flush_i);
      stray_cover : cover (unexpected && outstanding != '0);
    end
  end

`ifdef FV_ONCE
  // beats of each stream issued in bursts and not yet read for W
  logic head_valid;
  logic [4:0] head;
  logic second_valid;
  logic [4:0] second;
  logic [1:0] fetch_index;

  assign head_valid = u_write.u_bursts.g_flop.head_valid_q;
  assign head = u_write.u_bursts.g_flop.head_q;
  assign second_valid = u_write.u_bursts.g_flop.stored_q != '0;
  assign second = u_write.u_bursts.g_flop.storage_q[0];
  assign fetch_index = u_write.fetch_index_q;

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      burst_queue_shape :
      assert (u_write.u_bursts.g_flop.stored_q <= 2'd1 && (!second_valid || head_valid) &&
              u_write.u_bursts.count_q == 2'(head_valid) + u_write.u_bursts.g_flop.stored_q &&
              (!u_write.u_bursts.in_ready_q || u_write.u_bursts.count_q != 2'd2));
      fetch_within_head : assert (head_valid ? (fetch_index <= head[1:0]) : (fetch_index == '0));
    end
  end

  // address invariants that make write-once inductive
  for (genvar s = 0; s < MaxStreams; s++) begin : g_once
    logic [4:0] owed;

    assign owed = ((head_valid && !head[4] && (head[3:2] == 2'(s))) ?
        5'(head[1:0]) + 5'd1 - 5'(fetch_index) : 5'd0) +
        ((second_valid && !second[4] && (second[3:2] == 2'(s))) ? 5'(second[1:0]) + 5'd1 : 5'd0);

    always @(posedge clk_i) begin
      if (rst_ni && !first_q) begin
        read_behind_issue :
        assert (u_write.issue_pointer_q[s] - u_write.read_pointer_q[s] == owed[3:0]);
        buffer_within_size : assert (owed + 5'(u_write.unissued[s]) <= 5'd8);
        pointers_follow_counts :
        assert (u_write.write_pointer_q[s] == accepted_q[s][3:0] &&
                u_write.issue_pointer_q[s] == issued_q[s][3:0]);
        counts_ordered :
        assert (issued_q[s] <= accepted_q[s] && accepted_q[s] <= beats_q[s] && beats_q[s] <= 5'd16);
        cursor_past_issued :
        assert (cursor_offset[s] >= 12'(issued_q[s]) &&
                cursor_offset[s] <= 12'(issued_q[s]) + 12'd3);
        padding_after_last :
        assert (cursor_offset[s] == 12'(issued_q[s]) || (done_q && accepted_q[s] == issued_q[s]));
        pending_below_cursor :
        assert (!aw_valid || aw_addr[15] || (aw_addr[14:12] != 3'(s)) ||
                (aw_addr[4:0] == '0 && {1'b0, aw_beat} >= {1'b0, base[s]} &&
                 {1'b0, aw_beat} + 12'(aw_len) + 12'd1 <= {1'b0, u_write.cursor[s]}));
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      pending_in_stream_block : assert (!aw_valid || aw_addr[15] || !aw_addr[14]);
    end
    if (rst_ni && !first_q && (watched_q != '0)) begin
      watched_below_cursor : assert (watch_i[10:9] == '0 && watch_i < u_write.cursor[watch_i[8:7]]);
      watched_below_pending :
      assert (!aw_valid || aw_addr[15] || (aw_addr[14:12] != {1'b0, watch_i[8:7]}) ||
              (watch_i < aw_beat));
    end
  end
`endif

  // outputs that the properties do not use
  logic unused;
  assign unused = ^{w_data, w_strb, job_done, write_error, record_done, record_error};

endmodule
