module ckd_cmd_seq
  import ckd_pkg::*;
#(
    parameter int unsigned TimeWidth = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  discard_i,
    input logic                  fatal_i,
    input logic  [         15:0] slot_ready_i,
    input logic                  cring_room_i,
    input addr_t                 record_addr_i,
    input logic  [TimeWidth-1:0] time_i,
    input logic                  fetch_busy_i,

    input  logic                        head_valid_i,
    input  ring_index_t                 head_index_i,
    input  logic                        head_abort_i,
    input  logic        [TimeWidth-1:0] head_issue_time_i,
    input  logic                        head_blocked_i,
    output logic                        head_read_o,
    output logic        [          2:0] head_beat_o,
    input  logic        [ BeatBits-1:0] head_data_i,

    output logic job_active_o,
    output logic job_abortable_o,
    output logic job_late_o,
    output logic pop_o,
    output logic record_error_o,
    input  logic abort_run_i,

    output logic        decode_valid_o,
    output desc_t       decode_desc_o,
    output ring_index_t decode_index_o,
    input  logic        decode_valid_i,
    input  job_t        decode_job_i,
    input  error_e      decode_error_i,

    input  coef_bank_t coef_i,
    input  logic       coef_ready_i,
    output logic       coef_lock_o,
    output logic       coef_lock_bank_o,

    output logic job_done_set_o,
    output logic slot_done_set_o,
    output logic job_error_set_o,
    output logic idle_o,

    output job_t        job_o,
    output logic        flush_o,
    output logic        dma_abort_o,
    // unexpected responses are counted in ckd_cmd_regs
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_status_t dma_status_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        gather_valid_o,
    input  logic        gather_ready_i,
    output gather_cmd_t gather_o,

    output logic        pilot_cmd_valid_o,
    input  logic        pilot_cmd_ready_i,
    output gather_cmd_t pilot_cmd_o,

    output logic        record_valid_o,
    input  logic        record_ready_i,
    output record_req_t record_o,

    input  logic    report_valid_i,
    output logic    report_ready_o,
    input  report_t report_i,

    input  logic                est_done_i,
    input  logic                solve_done_i,
    // ckd_cmd has no idle of its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumUnits-1:0] unit_idle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NumUnits-1:0] clk_en_o
);

  localparam int unsigned BeatIndexBits = $clog2(DescBeats);
  localparam int unsigned BeatShift = $clog2(BeatBits);
  localparam int unsigned DrainWait = 2;
  localparam int unsigned JobCyclesWidth = 32;
  localparam int unsigned PositionBits = $clog2(MaxPositions);

  typedef enum logic [3:0] {
    SeqIdle,
    SeqLoad,
    SeqDecode,
    SeqWait,
    SeqRun,
    SeqDrain,
    SeqFlush,
    SeqFinish,
    SeqBuild,
    SeqRecord,
    SeqRecordWait
  } state_e;

  state_e state_q;
  state_e state_next;

  // job state
  logic active_q;
  logic stale_q;
  logic committed_q;
  logic report_seen_q;
  logic aborted_q;
  logic bus_error_q;
  logic no_record_q;
  logic invalid_q;
  logic [1:0] drain_count_q;
  desc_t desc_q;
  ring_index_t index_q;
  // only the fields that the decoder computes are read from the stored job
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t job_view;
  error_e error_q;
  report_t report_q;
  logic [TimeWidth-1:0] elapsed_q;

  // head load
  logic [BeatIndexBits-1:0] read_beat_q;
  logic read_done_q;
  logic capture_q;
  logic [BeatIndexBits-1:0] capture_beat_q;
  logic decode_valid_q;

  assign head_read_o = (state_q == SeqLoad) && !read_done_q && !head_blocked_i;
  assign head_beat_o = read_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
      read_done_q <= 1'b0;
      capture_q <= 1'b0;
      capture_beat_q <= '0;
      decode_valid_q <= 1'b0;
    end else begin
      capture_q <= head_read_o;
      capture_beat_q <= read_beat_q;
      decode_valid_q <= capture_q && (capture_beat_q == BeatIndexBits'(DescBeats - 1));
      if (state_q != SeqLoad) begin
        read_beat_q <= '0;
        read_done_q <= 1'b0;
      end else if (head_read_o) begin
        read_beat_q <= read_beat_q + 1'b1;
        read_done_q <= (read_beat_q == BeatIndexBits'(DescBeats - 1));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      desc_q[{capture_beat_q, BeatShift'(0)}+:BeatBits] <= head_data_i;
    end
    if ((state_q == SeqIdle) && head_valid_i) begin
      index_q <= head_index_i;
    end
  end

  assign decode_valid_o = decode_valid_q;
  assign decode_desc_o  = desc_q;
  assign decode_index_o = index_q;

  // start conditions
  logic [15:0] slot_distance;
  logic slot_ahead;
  logic start;

  assign slot_distance = desc_q.slot_seq - slot_ready_i;
  assign slot_ahead = (slot_distance != '0) && !slot_distance[15];
  assign start = (state_q == SeqWait) && !discard_i && !stale_q && !slot_ahead && cring_room_i;

  // run events
  logic commit_now;
  logic read_error_now;
  logic run_end;
  logic report_fire;

  assign commit_now = (state_q == SeqRun) && !committed_q && dma_status_i.job_done;
  assign read_error_now = (state_q == SeqRun) && !committed_q && !commit_now &&
      dma_status_i.read_error;
  assign report_fire = report_valid_i && report_ready_o;
  assign run_end = (committed_q || commit_now) && (report_seen_q || report_fire);

  // command iterators
  logic gather_valid_q;
  gather_cmd_t gather_q;
  pass_e gather_pass_q;
  logic [SymbolWidth-1:0] gather_index_q;
  logic gather_done_q;
  logic pilot_valid_q;
  gather_cmd_t pilot_q;
  pass_e pilot_pass_q;
  logic [PositionBits-1:0] pilot_index_q;
  logic pilot_done_q;

  logic [SymbolsPerSlot-1:0] data_mask;
  logic has_data;

  always_comb begin
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      data_mask[symbol] = job_view.symbol_map[symbol].data;
    end
  end

  assign has_data = (data_mask != '0);

  function automatic gather_cmd_t estimation_command(input pass_e pass,
                                                     input logic [PositionBits-1:0] position);
    gather_cmd_t command;
    command = '0;
    command.pass = pass;
    command.symbol = job_view.position_symbol[position];
    command.pair = job_view.double_symbol;
    command.position = position;
    command.last_of_pass = (3'(position) + 3'd1 >= job_view.num_positions);
    command.last_of_job = (pass == PassEst2) && command.last_of_pass && !has_data;
    return command;
  endfunction

  // first data symbol at or above the search start, and whether another follows it
  logic [SymbolWidth-1:0] data_symbol;
  logic data_last;

  always_comb begin
    logic found;
    found = 1'b0;
    data_symbol = '0;
    data_last = 1'b1;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (data_mask[symbol] && (SymbolWidth'(symbol) >= gather_index_q)) begin
        if (found) begin
          data_last = 1'b0;
        end else begin
          found = 1'b1;
          data_symbol = SymbolWidth'(symbol);
        end
      end
    end
  end

  // PT-RS commands, in increasing symbol order on both streams. Before the data gather of
  // symbol l every PT-RS symbol up to need(l) is issued, need(l) being the latest over the
  // ports of the earliest PT-RS symbol of the port at or after l in l's segment.
  symbol_mask_t ptrs_issued_q;
  symbol_mask_t ptrs_pending;
  symbol_mask_t ptrs_needed;
  symbol_mask_t ptrs_next;
  logic [SymbolWidth-1:0] ptrs_symbol;
  logic ptrs_now;

  assign ptrs_pending = job_view.ptrs ? (job_view.ptrs_symbols & ~ptrs_issued_q) : '0;

  always_comb begin
    symbol_mask_t segment_ahead;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      segment_ahead[symbol] = (SymbolWidth'(symbol) >= data_symbol) &&
          (job_view.symbol_map[symbol].position == job_view.symbol_map[data_symbol].position);
    end
    ptrs_needed = '0;
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      symbol_mask_t ahead;
      ahead = job_view.ptrs_port[port].symbols & segment_ahead;
      // every bit up to the lowest one of ahead
      if (ahead != '0) begin
        ptrs_needed |= ahead ^ (ahead - 1'b1);
      end
    end
  end

  // symbol number of a one-hot symbol mask
  function automatic logic [SymbolWidth-1:0] symbol_of(input symbol_mask_t one_hot);
    logic [SymbolWidth-1:0] symbol_number;
    symbol_number = '0;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (one_hot[symbol]) begin
        symbol_number = SymbolWidth'(symbol);
      end
    end
    return symbol_number;
  endfunction

  // lowest pending symbol
  assign ptrs_next = ptrs_pending & (~ptrs_pending + 1'b1);
  assign ptrs_symbol = symbol_of(ptrs_next);

  assign ptrs_now = (gather_pass_q == PassData) && ((ptrs_pending & ptrs_needed) != '0);

  function automatic gather_cmd_t ptrs_command(input logic [SymbolWidth-1:0] symbol);
    gather_cmd_t command;
    command = '0;
    command.pass = PassPtrs;
    command.symbol = symbol;
    command.position = job_view.symbol_map[symbol].position;
    return command;
  endfunction

  gather_cmd_t gather_next;
  logic pilot_last;
  logic est_done_q;
  logic gather_load;
  logic pilot_load;
  logic issuing;

  assign issuing = (state_q == SeqRun);
  assign pilot_last = (3'(pilot_index_q) + 3'd1 >= job_view.num_positions);
  // the FIR coefficients are used from the second estimation pass on, so its commands wait
  // for the copy of the job's bank; data gathers wait for the end of estimation, which opens
  // the gates of ckd_eq, ckd_tdec and ckd_llr
  assign gather_load = issuing && !gather_done_q && (!gather_valid_q || gather_ready_i) &&
      (coef_ready_i || (gather_pass_q == PassEst1)) &&
      (est_done_q || (gather_pass_q != PassData));
  assign pilot_load = issuing && !pilot_done_q && (!pilot_valid_q || pilot_cmd_ready_i);

  // a PT-RS pilot command follows the gather of its symbol
  symbol_mask_t pilot_ptrs_issued_q;
  symbol_mask_t pilot_ptrs_pending;
  symbol_mask_t pilot_ptrs_next;
  logic [SymbolWidth-1:0] pilot_ptrs_symbol;
  logic pilot_ptrs_load;

  assign pilot_ptrs_pending = ptrs_issued_q & ~pilot_ptrs_issued_q;
  assign pilot_ptrs_next = pilot_ptrs_pending & (~pilot_ptrs_pending + 1'b1);
  assign pilot_ptrs_load = issuing && pilot_done_q && (pilot_ptrs_pending != '0) &&
      (!pilot_valid_q || pilot_cmd_ready_i);
  assign pilot_ptrs_symbol = symbol_of(pilot_ptrs_next);

  always_comb begin
    if (ptrs_now) begin
      gather_next = ptrs_command(ptrs_symbol);
    end else if (gather_pass_q == PassData) begin
      gather_next = '0;
      gather_next.pass = PassData;
      gather_next.symbol = data_symbol;
      gather_next.position = job_view.symbol_map[data_symbol].position;
      gather_next.last_of_pass = data_last;
      gather_next.last_of_job = data_last;
    end else begin
      gather_next = estimation_command(gather_pass_q, gather_index_q[PositionBits-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
      gather_pass_q <= PassEst1;
      gather_index_q <= '0;
      gather_done_q <= 1'b1;
      pilot_valid_q <= 1'b0;
      pilot_pass_q <= PassEst1;
      pilot_index_q <= '0;
      pilot_done_q <= 1'b1;
      ptrs_issued_q <= '0;
      pilot_ptrs_issued_q <= '0;
    end else if (start) begin
      gather_pass_q <= PassEst1;
      gather_index_q <= '0;
      gather_done_q <= 1'b0;
      pilot_pass_q <= PassEst1;
      pilot_index_q <= '0;
      pilot_done_q <= 1'b0;
      ptrs_issued_q <= '0;
      pilot_ptrs_issued_q <= '0;
    end else if (flush_o) begin
      // flush ends the job on both sides, so a command still offered is withdrawn here
      gather_valid_q <= 1'b0;
      gather_done_q <= 1'b1;
      pilot_valid_q <= 1'b0;
      pilot_done_q <= 1'b1;
      ptrs_issued_q <= '0;
      pilot_ptrs_issued_q <= '0;
    end else begin
      if (gather_load) begin
        gather_valid_q <= 1'b1;
        if (gather_next.last_of_job) begin
          gather_done_q <= 1'b1;
        end else if (ptrs_now) begin
          ptrs_issued_q <= ptrs_issued_q | ptrs_next;
        end else if (gather_pass_q == PassData) begin
          gather_index_q <= data_symbol + 1'b1;
        end else if (gather_next.last_of_pass) begin
          gather_pass_q  <= (gather_pass_q == PassEst1) ? PassEst2 : PassData;
          gather_index_q <= '0;
        end else begin
          gather_index_q <= gather_index_q + 1'b1;
        end
      end else if (gather_ready_i) begin
        gather_valid_q <= 1'b0;
      end
      if (pilot_load) begin
        pilot_valid_q <= 1'b1;
        if (pilot_pass_q == PassEst2 && pilot_last) begin
          pilot_done_q <= 1'b1;
        end else if (pilot_last) begin
          pilot_pass_q  <= PassEst2;
          pilot_index_q <= '0;
        end else begin
          pilot_index_q <= pilot_index_q + 1'b1;
        end
      end else if (pilot_ptrs_load) begin
        pilot_valid_q <= 1'b1;
        pilot_ptrs_issued_q <= pilot_ptrs_issued_q | pilot_ptrs_next;
      end else if (pilot_cmd_ready_i) begin
        pilot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_load) begin
      gather_q <= gather_next;
    end
    if (pilot_load) begin
      pilot_q <= estimation_command(pilot_pass_q, pilot_index_q);
    end else if (pilot_ptrs_load) begin
      pilot_q <= ptrs_command(pilot_ptrs_symbol);
    end
  end

  assign gather_valid_o = gather_valid_q;
  assign gather_o = gather_q;
  assign pilot_cmd_valid_o = pilot_valid_q;
  assign pilot_cmd_o = pilot_q;

  // state machine
  always_comb begin
    state_next = state_q;
    case (state_q)
      SeqIdle: begin
        if (head_valid_i) begin
          state_next = SeqLoad;
        end
      end
      SeqLoad: begin
        if (decode_valid_q) begin
          state_next = SeqDecode;
        end
      end
      SeqDecode: begin
        if (decode_valid_i) begin
          state_next = SeqWait;
        end
      end
      SeqWait: begin
        if (discard_i || stale_q) begin
          state_next = SeqIdle;
        end else if (start) begin
          if (head_abort_i || (error_q != ErrNone)) begin
            state_next = SeqFinish;
          end else begin
            state_next = SeqRun;
          end
        end
      end
      SeqRun: begin
        if (fatal_i || abort_run_i || read_error_now) begin
          state_next = SeqDrain;
        end else if (run_end) begin
          state_next = SeqFlush;
        end
      end
      SeqDrain: begin
        if ((drain_count_q == 2'(DrainWait)) && dma_status_i.idle) begin
          state_next = SeqFlush;
        end
      end
      SeqFlush:  state_next = SeqFinish;
      SeqFinish: state_next = (fatal_i || no_record_q) ? SeqIdle : SeqBuild;
      SeqBuild:  state_next = fatal_i ? SeqIdle : SeqRecord;
      SeqRecord: begin
        if (record_ready_i) begin
          state_next = SeqRecordWait;
        end
      end
      SeqRecordWait: begin
        if (dma_status_i.record_done || dma_status_i.record_error) begin
          state_next = SeqIdle;
        end
      end
      default:   state_next = SeqIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      active_q <= 1'b0;
      stale_q <= 1'b0;
      committed_q <= 1'b0;
      report_seen_q <= 1'b0;
      aborted_q <= 1'b0;
      bus_error_q <= 1'b0;
      no_record_q <= 1'b0;
      invalid_q <= 1'b0;
      drain_count_q <= '0;
    end else begin
      state_q <= state_next;

      if (state_q == SeqIdle) begin
        stale_q <= 1'b0;
      end else if (discard_i && !active_q) begin
        stale_q <= 1'b1;
      end

      if (start) begin
        active_q <= 1'b1;
        committed_q <= 1'b0;
        report_seen_q <= 1'b0;
        aborted_q <= head_abort_i;
        bus_error_q <= 1'b0;
        no_record_q <= 1'b0;
        invalid_q <= !head_abort_i && (error_q != ErrNone);
      end else if (state_next == SeqIdle) begin
        active_q <= 1'b0;
      end

      if (state_q == SeqRun) begin
        if (commit_now) begin
          committed_q <= 1'b1;
        end
        if (report_fire) begin
          report_seen_q <= 1'b1;
        end
        if (abort_run_i) begin
          aborted_q <= 1'b1;
        end
        if (read_error_now || dma_status_i.write_error) begin
          bus_error_q <= 1'b1;
        end
      end
      if (fatal_i && active_q && (state_q != SeqRecordWait)) begin
        no_record_q <= 1'b1;
      end

      if (state_q != SeqDrain) begin
        drain_count_q <= '0;
      end else if (drain_count_q != 2'(DrainWait)) begin
        drain_count_q <= drain_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == SeqDecode) && decode_valid_i) begin
      job_q   <= decode_job_i;
      error_q <= decode_error_i;
    end
    if ((state_q == SeqRun) && report_fire) begin
      report_q <= report_i;
    end
    if (state_q == SeqFinish) begin
      elapsed_q <= time_i - head_issue_time_i;
    end
  end

  // completion record
  status_e status;
  record_t record;

  always_comb begin
    if (invalid_q) begin
      status = StatusInvalid;
    end else if (bus_error_q) begin
      status = StatusBusError;
    end else if (aborted_q) begin
      status = StatusAborted;
    end else begin
      status = StatusOk;
    end
  end

  always_comb begin
    record = '0;
    record.tag = desc_q.tag;
    record.status = status;
    record.error = invalid_q ? error_q : ErrNone;
    record.ring_index = index_q;
    record.slot_seq = desc_q.slot_seq;
    record.end_of_slot = desc_q.end_of_slot;
    record.job_cycles = (elapsed_q[TimeWidth-1:JobCyclesWidth] != '0) ? '1 :
        elapsed_q[JobCyclesWidth-1:0];
    if (status == StatusOk) begin
      for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
        record.llr_bytes[stream] = 32'(job_view.stream_bytes[stream]);
      end
      for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
        if (job_view.layer_enable[layer]) begin
          record.report.layer[layer] = report_q.layer[layer];
        end
      end
    end
  end

  assign record_valid_o = (state_q == SeqRecord);
  // Every source of the record is a register that holds from the build to the record's
  // response, and ckd_dma reads the record in place, so the record is not stored again.
  assign record_o = '{addr: record_addr_i, data: record};

  // completion
  // an error response may come with record_done as well, and the error wins
  logic record_ok;
  assign record_ok = (state_q == SeqRecordWait) && dma_status_i.record_done &&
      !dma_status_i.record_error;
  assign pop_o = record_ok;
  assign record_error_o = (state_q == SeqRecordWait) && dma_status_i.record_error;
  assign job_done_set_o = record_ok && desc_q.irq;
  assign slot_done_set_o = record_ok && desc_q.end_of_slot;
  assign job_error_set_o = record_ok && (status != StatusOk);

  assign job_active_o = active_q;
  assign job_abortable_o = (state_q == SeqRun) && !committed_q && !commit_now;
  assign job_late_o = active_q && (committed_q || commit_now || invalid_q);
  assign idle_o = (state_q == SeqIdle);

  // The decoder reads copied fields straight from the held descriptor, so only the
  // fields it computes are taken from the stored job.
  always_comb begin
    job_view = decode_job_i;
    job_view.layer_enable = job_q.layer_enable;
    job_view.antenna_enable = job_q.antenna_enable;
    job_view.stream_enable = job_q.stream_enable;
    job_view.stream_bytes = job_q.stream_bytes;
    job_view.num_positions = job_q.num_positions;
    job_view.position_symbol = job_q.position_symbol;
    job_view.position_time2 = job_q.position_time2;
    job_view.cfo_scale = job_q.cfo_scale;
    job_view.symbol_map = job_q.symbol_map;
    job_view.ptrs = job_q.ptrs;
    job_view.ptrs_port = job_q.ptrs_port;
    job_view.ptrs_symbols = job_q.ptrs_symbols;
    job_view.ptrs_take = job_q.ptrs_take;
    job_view.ptrs_take_port = job_q.ptrs_take_port;
    job_view.ptrs_dfts = job_q.ptrs_dfts;
  end

  // decoded job with the coefficients of its bank
  always_comb begin
    job_o = job_view;
    job_o.fir_coef = coef_i;
  end

  assign coef_lock_o = active_q;
  assign coef_lock_bank_o = job_view.fir_bank;

  assign flush_o = (state_q == SeqFlush);
  assign dma_abort_o = (state_q == SeqDrain) || (state_q == SeqFlush);
  assign report_ready_o = 1'b1;

  // clock gates
  logic run_window;
  logic dma_window;

  assign run_window = (state_q == SeqRun) || (state_q == SeqDrain) || (state_q == SeqFlush);
  assign dma_window = run_window || fetch_busy_i || (state_q == SeqRecord) ||
      (state_q == SeqRecordWait);

  // for cp-ofdm the pilot commands are the only input of ckd_dmrs, so its gate may close once
  // the last one is taken and the unit is idle; every unit is clocked for the flush
  logic pilots_pending;
  logic ptrs_pilots_open;
  logic dmrs_window;

  assign pilots_pending = !pilot_done_q || pilot_valid_q;
  // from the first PT-RS pilot command to the last one
  assign ptrs_pilots_open = (pilot_ptrs_issued_q != '0) &&
      (pilot_ptrs_issued_q != job_view.ptrs_symbols);
  assign dmrs_window = (state_q == SeqFlush) ||
      (run_window && (job_view.dfts || pilots_pending || ptrs_pilots_open));

  // phases of the running job, marked from the streams that end them: the last channel
  // estimate ends estimation and the last segment header ends the solves
  logic solve_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_done_q   <= 1'b0;
      solve_done_q <= 1'b0;
    end else if (!run_window) begin
      est_done_q   <= 1'b0;
      solve_done_q <= 1'b0;
    end else begin
      if (est_done_i) begin
        est_done_q <= 1'b1;
      end
      if (solve_done_i) begin
        solve_done_q <= 1'b1;
      end
    end
  end

  // every unit is clocked for the flush
  logic flush_window;
  logic est_window;
  logic solve_window;
  logic weight_window;
  logic detect_window;

  assign flush_window = state_q == SeqFlush;
  assign est_window = flush_window || (run_window && !est_done_q);
  assign solve_window = flush_window || (run_window && !solve_done_q);
  assign weight_window = flush_window || (run_window && est_done_q && !solve_done_q);
  assign detect_window = flush_window || (run_window && est_done_q);

  always_comb begin
    clk_en_o = '0;
    clk_en_o[UnitCmd] = 1'b1;
    clk_en_o[UnitDma] = dma_window || !unit_idle_i[UnitDma];
    clk_en_o[UnitDmrs] = dmrs_window || !unit_idle_i[UnitDmrs];
    clk_en_o[UnitLs] = est_window || !unit_idle_i[UnitLs];
    clk_en_o[UnitFint] = est_window || !unit_idle_i[UnitFint];
    clk_en_o[UnitTint] = solve_window || !unit_idle_i[UnitTint];
    clk_en_o[UnitCov] = solve_window || !unit_idle_i[UnitCov];
    clk_en_o[UnitWgt] = weight_window || !unit_idle_i[UnitWgt];
    clk_en_o[UnitEq] = detect_window || !unit_idle_i[UnitEq];
    clk_en_o[UnitTdec] = (job_view.dfts && detect_window) || !unit_idle_i[UnitTdec];
    clk_en_o[UnitLlr] = detect_window || !unit_idle_i[UnitLlr];
  end

`ifndef SYNTHESIS
  gather_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_o)
    gather_valid_o && !gather_ready_i |=> gather_valid_o && $stable(
      gather_o
  ))
  else $error("ckd_cmd_seq: gather command dropped");

  pilot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_o)
    pilot_cmd_valid_o && !pilot_cmd_ready_i |=> pilot_cmd_valid_o && $stable(
      pilot_cmd_o
  ))
  else $error("ckd_cmd_seq: pilot command dropped");

  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_o && !record_ready_i |=> record_valid_o && $stable(
      record_o
  ))
  else $error("ckd_cmd_seq: record request dropped");

  coefficients_before_pass2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_o && (gather_o.pass != PassEst1) |-> coef_ready_i)
  else $error("ckd_cmd_seq: second pass before the coefficients are copied");

  commands_only_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gather_valid_o || pilot_cmd_valid_o) |-> run_window)
  else $error("ckd_cmd_seq: command outside a job");

  gated_units_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqIdle) && !fetch_busy_i |-> (clk_en_o[NumUnits-1:UnitDma] ==
                                                ~unit_idle_i[NumUnits-1:UnitDma]))
  else $error("ckd_cmd_seq: gate open with nothing to do");

  decode_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_valid_i |-> (state_q == SeqDecode))
  else $error("ckd_cmd_seq: decode answer outside the decode wait");

  ok_record_after_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_o && (status == StatusOk) |-> report_seen_q && committed_q)
  else $error("ckd_cmd_seq: record ahead of the report or the commit");

  one_record_per_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> active_q)
  else $error("ckd_cmd_seq: record completion without a job");

  ptrs_before_last_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_o && (gather_o.pass == PassData) && gather_o.last_of_job |-> (ptrs_pending == '0))
  else $error("ckd_cmd_seq: last data gather with PT-RS commands still to issue");

  ptrs_pilot_after_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pilot_cmd_valid_o && (pilot_cmd_o.pass == PassPtrs) |->
      ptrs_issued_q[pilot_cmd_o.symbol] && job_view.ptrs_symbols[pilot_cmd_o.symbol])
  else $error("ckd_cmd_seq: PT-RS pilot command ahead of its gather");

  pilot_into_clocked_dmrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pilot_cmd_valid_o |-> clk_en_o[UnitDmrs])
  else $error("ckd_cmd_seq: pilot command while ckd_dmrs is gated");

  // ckd_wgt_seq starts its run on its first clocked edge after a flush, so ckd_wgt must stay
  // idle, and its gate closed, until the weight window of the running job opens
  weights_wait_for_estimation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(run_window && est_done_q) |-> unit_idle_i[UnitWgt])
  else $error("ckd_cmd_seq: ckd_wgt busy outside the weight window of a job");
`endif

`ifndef SYNTHESIS
  // phase and job facts of the gate proof
  decode_start_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_valid_q |-> (state_q == SeqLoad))
  else $error("ckd_cmd_seq: descriptor decode started outside the load");

  job_held_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_window |=> $stable(job_view))
  else $error("ckd_cmd_seq: job changed while it runs");

  solve_after_est :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_window && solve_done_q |-> est_done_q)
  else $error("ckd_cmd_seq: solves done before the end of estimation");
`endif

endmodule
