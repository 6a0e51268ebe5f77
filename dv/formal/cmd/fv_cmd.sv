module fv_cmd
  import ckd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // firmware: one register write at a time, at free times
    input logic        fw_valid_i,
    input logic [ 2:0] fw_select_i,
    input logic [31:0] fw_data_i,

    // ckd_dma
    input logic        desc_req_ready_i,
    input logic        desc_beat_valid_i,
    input logic        desc_beat_error_i,
    input logic        record_ready_i,
    input dma_status_t dma_status_i,

    // datapath units
    input logic                   gather_ready_i,
    input logic                   pilot_cmd_ready_i,
    input logic                   report_valid_i,
    input report_t                report_i,
    input logic                   est_done_i,
    input logic                   solve_done_i,
    input logic    [NumUnits-1:0] unit_idle_i
);

  localparam cfg_t CfgFormal = '{
      NumAntennas: 1,
      NumLayers: 1,
      MaxPrbs: 2,
      AddrWidth: 48,
      IdWidth: 2,
      QueueDepth: 2,
      MaxReads: 2,
      MaxWrites: 2
  };
  localparam int unsigned MaxRingLog2 = 2;
  localparam int unsigned BeatCountBits = $clog2(DescBeats);
  localparam int unsigned OwedBits = 2;

  // state codes of ckd_cmd_seq
  localparam logic [3:0] SeqIdle = 4'd0;
  localparam logic [3:0] SeqRecordWait = 4'd10;

  typedef logic [OwedBits-1:0] owed_t;

  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  logic irq;
  job_t job;
  logic flush;
  logic dma_abort;
  logic gather_valid;
  gather_cmd_t gather;
  logic pilot_cmd_valid;
  gather_cmd_t pilot_cmd;
  logic desc_req_valid;
  desc_req_t desc_req;
  logic desc_beat_ready;
  desc_beat_t desc_beat;
  logic record_valid;
  record_req_t record_req;
  logic report_ready;
  logic [NumUnits-1:0] clk_en;

  ckd_cmd #(
      .Cfg(CfgFormal)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lite_req_i       (lite_req),
      .lite_rsp_o       (lite_rsp),
      .irq_o            (irq),
      .job_o            (job),
      .flush_o          (flush),
      .dma_abort_o      (dma_abort),
      .dma_status_i     (dma_status_i),
      .gather_valid_o   (gather_valid),
      .gather_ready_i   (gather_ready_i),
      .gather_o         (gather),
      .pilot_cmd_valid_o(pilot_cmd_valid),
      .pilot_cmd_ready_i(pilot_cmd_ready_i),
      .pilot_cmd_o      (pilot_cmd),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready_i),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid_i),
      .desc_beat_ready_o(desc_beat_ready),
      .desc_beat_i      (desc_beat),
      .record_valid_o   (record_valid),
      .record_ready_i   (record_ready_i),
      .record_o         (record_req),
      .report_valid_i   (report_valid_i),
      .report_ready_o   (report_ready),
      .report_i         (report_i),
      .est_done_i       (est_done_i),
      .solve_done_i     (solve_done_i),
      .unit_idle_i      (unit_idle_i),
      .clk_en_o         (clk_en)
  );

  // start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // registers and status events of the block, and whether a job runs
  logic enable;
  logic fatal;
  logic idle;
  logic job_active;
  ring_index_t dring_cons;
  ring_index_t dring_mask;
  ring_index_t cring_prod;
  ring_index_t cring_cons;
  ring_index_t cring_mask;
  logic [StatusQueueWidth-1:0] queue_count;
  logic dring_reset;
  logic cring_reset;
  logic abort_valid;
  ring_index_t abort_index;
  logic abort_miss;
  logic abort_late;
  ring_index_t [1:0] entry_index;
  logic [1:0] entry_abort;

  assign enable = u_dut.enable;
  assign fatal = u_dut.fatal;
  assign idle = u_dut.idle;
  assign job_active = u_dut.job_active;
  assign dring_cons = u_dut.dring_cons;
  assign dring_mask = u_dut.dring_mask;
  assign cring_prod = u_dut.cring_prod;
  assign cring_cons = u_dut.cring_cons;
  assign cring_mask = u_dut.cring_mask;
  assign queue_count = u_dut.queue_count;
  assign dring_reset = u_dut.dring_reset;
  assign cring_reset = u_dut.cring_reset;
  assign abort_valid = u_dut.abort_valid;
  assign abort_index = u_dut.abort_index;
  assign abort_miss = u_dut.abort_miss;
  assign abort_late = u_dut.abort_late;

  // queue entries from the oldest, for the helper invariants
  assign entry_index[0] = u_dut.u_ring.entry_index_q[u_dut.u_ring.head_q[0]];
  assign entry_index[1] = u_dut.u_ring.entry_index_q[!u_dut.u_ring.head_q[0]];
  assign entry_abort[0] = u_dut.u_ring.entry_abort_q[u_dut.u_ring.head_q[0]];
  assign entry_abort[1] = u_dut.u_ring.entry_abort_q[!u_dut.u_ring.head_q[0]];

  // firmware writes
  logic [7:0][11:0] write_offsets;
  logic fw_busy_q;
  logic aw_pending_q;
  logic w_pending_q;
  logic [11:0] fw_offset_q;
  logic [31:0] fw_data_q;
  logic fw_issue;
  logic [11:0] fw_offset;

  assign write_offsets = {
    RegCringCons,
    RegCringLog2,
    RegDringProd,
    RegDringLog2,
    RegSlotReady,
    RegAbort,
    RegStatus,
    RegCtrl
  };
  assign fw_offset = write_offsets[fw_select_i];
  assign fw_issue = fw_valid_i && !fw_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_busy_q    <= 1'b0;
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else begin
      if (fw_issue) begin
        fw_busy_q    <= 1'b1;
        aw_pending_q <= 1'b1;
        w_pending_q  <= 1'b1;
      end else begin
        if (aw_pending_q && lite_rsp.aw_ready) begin
          aw_pending_q <= 1'b0;
        end
        if (w_pending_q && lite_rsp.w_ready) begin
          w_pending_q <= 1'b0;
        end
        if (lite_req.b_ready && lite_rsp.b_valid) begin
          fw_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_issue) begin
      fw_offset_q <= fw_offset;
      fw_data_q   <= fw_data_i;
    end
  end

  always_comb begin
    lite_req = '0;
    lite_req.aw_valid = aw_pending_q;
    lite_req.aw.addr = LiteAddrWidth'(fw_offset_q);
    lite_req.w_valid = w_pending_q;
    lite_req.w.data = fw_data_q;
    lite_req.w.strb = '1;
    lite_req.b_ready = fw_busy_q && !aw_pending_q && !w_pending_q;
  end

  // descriptor beats: eight per fetch taken, in order
  logic req_wait_q;
  logic [1:0] fetches_q;
  logic [BeatCountBits-1:0] beat_q;
  logic fetch_new;
  ring_index_t fetch_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= 1'b0;
      fetches_q  <= '0;
      beat_q     <= '0;
    end else begin
      req_wait_q <= desc_req_valid && !desc_req_ready_i;
      fetches_q <= fetches_q + 2'(desc_req_valid && desc_req_ready_i) -
          2'(desc_beat_valid_i && desc_beat.last);
      if (desc_beat_valid_i) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_comb begin
    desc_beat = '0;
    desc_beat.last = (beat_q == BeatCountBits'(DescBeats - 1));
    desc_beat.error = desc_beat_error_i;
  end

  // a request shown in a cycle after none was waiting is a new fetch
  assign fetch_new   = desc_req_valid && !req_wait_q;
  assign fetch_index = ring_index_t'(desc_req.addr >> $clog2(DescBytes));

  // record responses: one per record taken
  logic record_outstanding_q;
  logic record_response;
  logic record_written;
  logic record_taken;
  logic record_rise;
  logic record_valid_q;
  record_t record;

  assign record = record_req.data;
  assign record_taken = record_valid && record_ready_i;
  assign record_response = record_outstanding_q &&
      (dma_status_i.record_done || dma_status_i.record_error);
  assign record_written = record_response && !dma_status_i.record_error;
  assign record_rise = record_valid && !record_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_outstanding_q <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= record_valid;
      if (record_taken) begin
        record_outstanding_q <= 1'b1;
      end else if (record_response) begin
        record_outstanding_q <= 1'b0;
      end
    end
  end

  // ghost queue: descriptors fetched that are still in the block, from the oldest
  // without a record; slot 1 follows slot 0 in ring order
  ring_index_t record_next_q;
  owed_t owed_q;
  logic [1:0] marked_q;
  logic hit_q;
  logic late_q;
  ring_index_t cring_prod_q;
  logic report_seen_q;
  logic commit_seen_q;
  logic flushed_q;
  logic fatal_seen_q;

  owed_t owed;
  owed_t owed_next;
  logic discard;
  logic fatal_error;
  ring_index_t [1:0] slot_index;
  logic [1:0] slot_valid;
  logic [1:0] slot_match;
  logic [1:0] marked_now;
  logic [1:0] marked_next;
  logic running_hit;
  logic expect_miss;

  assign owed = owed_q + owed_t'(fetch_new);
  assign discard = !enable || fatal || fatal_error;
  assign owed_next = discard ? owed_t'(job_active && !record_written) :
      owed - owed_t'(record_written);
  assign fatal_error = (desc_beat_valid_i && desc_beat_error_i) ||
      (record_response && dma_status_i.record_error);

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_index[slot] = (record_next_q + ring_index_t'(slot)) & dring_mask;
      slot_valid[slot] = owed > owed_t'(slot);
      slot_match[slot] = abort_valid && slot_valid[slot] && (slot_index[slot] == abort_index);
    end
    running_hit = slot_match[0] && job_active;
    expect_miss = abort_valid && (slot_match == '0);

    // a new fetch takes a clear slot, and an abort marks every queued slot it names
    marked_now  = marked_q;
    if (fetch_new) begin
      marked_now[owed_q[0]] = 1'b0;
    end
    marked_now  = marked_now | (slot_match & {1'b1, !job_active});
    marked_next = record_written ? {1'b0, marked_now[1]} : marked_now;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (owed_next <= owed_t'(slot)) begin
        marked_next[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_next_q <= '0;
      owed_q <= '0;
      marked_q <= '0;
      hit_q <= 1'b0;
      late_q <= 1'b0;
      cring_prod_q <= '0;
      report_seen_q <= 1'b0;
      commit_seen_q <= 1'b0;
      flushed_q <= 1'b0;
      fatal_seen_q <= 1'b0;
    end else begin
      if (dring_reset) begin
        record_next_q <= '0;
      end else if (record_written) begin
        record_next_q <= (record_next_q + 1'b1) & dring_mask;
      end
      owed_q   <= owed_next;
      marked_q <= marked_next;

      if (!job_active || record_response) begin
        hit_q  <= 1'b0;
        late_q <= 1'b0;
      end else begin
        hit_q  <= hit_q || running_hit;
        late_q <= late_q || abort_late;
      end

      if (cring_reset) begin
        cring_prod_q <= '0;
      end else if (record_written) begin
        cring_prod_q <= (cring_prod_q + 1'b1) & cring_mask;
      end

      // report and commit of the running job before its flush
      if (!job_active) begin
        report_seen_q <= 1'b0;
        commit_seen_q <= 1'b0;
        flushed_q <= 1'b0;
      end else begin
        report_seen_q <= report_seen_q || (report_valid_i && report_ready && !flushed_q);
        commit_seen_q <= commit_seen_q || (dma_status_i.job_done && !flushed_q);
        flushed_q <= flushed_q || flush;
      end

      fatal_seen_q <= fatal_error || (fatal_seen_q && fatal);
    end
  end

  always @(posedge clk_i) begin
    if (first_q) begin
      start_in_reset : assume (!rst_ni);
    end else begin
      reset_held : assume (rst_ni);
    end

    // firmware rules: rings of at most four entries at base 0, and the completion
    // consumer moves only up to the producer
    if (fw_issue && (fw_offset == RegDringLog2 || fw_offset == RegCringLog2)) begin
      ring_size : assume (fw_data_i[3:0] <= 4'(MaxRingLog2));
    end
    if (fw_issue && fw_offset == RegCringCons) begin
      consumer_behind_producer :
      assume (((ring_index_t'(fw_data_i) - cring_cons) & cring_mask) <=
          ((cring_prod - cring_cons) & cring_mask));
    end

    // ckd_dma: eight beats for each fetch taken, with any number of fetches in flight
    if (fetches_q == '0) begin
      beat_needs_fetch : assume (!desc_beat_valid_i);
    end

    if (rst_ni && !first_q) begin
      // ring order, nothing lost or duplicated
      queue_count_owed : assert (32'(queue_count) == 32'(owed));
      fetch_in_order :
      assert (!fetch_new || fetch_index == ((record_next_q + ring_index_t'(owed_q)) & dring_mask));
      if (!discard || idle) begin
        consumer_after_owed :
        assert (dring_cons == ((record_next_q + ring_index_t'(owed)) & dring_mask));
      end
      if (idle) begin
        nothing_owed_when_idle : assert (owed == '0);
      end
      if (dring_reset) begin
        ring_reset_when_empty : assert (owed == '0);
      end
      if (record_valid) begin
        record_owed : assert (owed_q != '0);
        record_in_order : assert (record.ring_index == record_next_q);
        record_at_producer :
        assert (record_req.addr == (addr_t'(cring_prod) << $clog2(RecordBytes)));
      end

      // abort
      abort_miss_exact : assert (abort_miss == expect_miss);
      if (abort_late) begin
        abort_late_on_running : assert (running_hit);
      end
      if (gather_valid || pilot_cmd_valid) begin
        no_command_for_marked : assert (!marked_q[0]);
      end
      if (record_valid && marked_q[0]) begin
        marked_record_aborted : assert (record.status == StatusAborted);
      end
      if (record_valid && record.status == StatusAborted) begin
        aborted_record_hit : assert (marked_q[0] || hit_q);
      end
      if (record_valid && hit_q && !late_q) begin
        running_hit_ends :
        assert (record.status == StatusAborted || record.status == StatusBusError);
      end

      // fatal
      no_record_after_fatal : assert (!(record_rise && (fatal_seen_q || fatal)));
      no_fetch_after_fatal : assert (!(fetch_new && fatal));

      // one job at a time, the record after the report
      if (gather_valid || pilot_cmd_valid || flush) begin
        command_of_oldest : assert (owed != '0 && job_active && job.ring_index == record_next_q);
      end
      if (record_valid && record.status == StatusOk) begin
        record_after_report : assert (report_seen_q && commit_seen_q);
      end

      // completion ring
      cring_producer_counts : assert (cring_prod == cring_prod_q);
      if (record_written) begin
        producer_behind_consumer : assert (((cring_prod + 1'b1) & cring_mask) != cring_cons);
      end

      // helper invariants that tie the ghost queue to the ring and the sequencer
      fetch_count_matches :
      assert (32'(u_dut.u_ring.outstanding_q) == 32'(fetches_q) + 32'(desc_req_valid));
      beat_count_matches : assert (u_dut.u_ring.beat_q == beat_q);
      record_wait_matches : assert (record_outstanding_q == (u_dut.u_seq.state_q == SeqRecordWait));
      next_record_masked : assert ((record_next_q & ~dring_mask) == '0);
      if (u_dut.u_seq.state_q != SeqIdle) begin
        sequencer_on_oldest : assert (u_dut.u_seq.index_q == record_next_q);
      end
      if (slot_valid[0]) begin
        oldest_index_matches : assert (entry_index[0] == slot_index[0]);
        oldest_mark_matches : assert (entry_abort[0] == marked_q[0] || (fetch_new && owed_q == '0));
      end
      if (slot_valid[1]) begin
        second_index_matches : assert (entry_index[1] == slot_index[1]);
        second_mark_matches : assert (entry_abort[1] == marked_q[1] || (fetch_new && owed_q != '0));
      end

      // reachable cases
      ok_record : cover (record_taken && record.status == StatusOk);
      marked_record : cover (record_taken && marked_q[0]);
      running_abort : cover (record_taken && hit_q && record.status == StatusAborted);
      missed_abort : cover (abort_miss);
      queue_full : cover (owed == owed_t'(CfgFormal.QueueDepth) && record_taken);
      fatal_idle : cover (fatal && idle && owed == '0 && record_next_q != '0);
    end
  end

endmodule
