module ckd_tb_axi_mem
  import ckd_pkg::*;
  import ckd_tb_pkg::*;
#(
    parameter type axi_req_t = ckd_pkg::axi_req_t,
    parameter type axi_rsp_t = ckd_pkg::axi_rsp_t,
    parameter int unsigned MaxReads = 32,
    parameter int unsigned MaxWrites = 16
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  localparam int unsigned NumIds = 2 ** AxiIdWidth;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam longint unsigned PageBytes = 4096;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned addr;
    int len;
    longint unsigned ready_cycle;
    longint unsigned issue_cycle;
    logic [1:0] resp;
    bit held;
  } read_txn_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned addr;
    int len;
    int beats_seen;
    logic [1:0] resp;
    bit is_record;
  } write_txn_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
    longint unsigned ready_cycle;
    bit is_record;
    bit spurious;
  } write_rsp_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int count;
    bit on_write;
    logic [1:0] resp;
    // read ID the rule applies to, or -1 for any
    int id;
  } error_rule_t;

  typedef struct {
    int job;
    longint unsigned low;
    longint unsigned high;
  } window_t;

  mem_image image = new();

  // knobs, set by the tests
  int ready_percent = 70;
  int valid_percent = 80;
  int latency_min = 2;
  int latency_max = 40;
  logic [NumIds-1:0] hold_read_ids = '0;
  bit hold_writes = 0;
  // AWREADY and WREADY held low, which backs the LLR streams up to the grid gather
  bit hold_write_channel = 0;
  // grid bursts that reach this beat count of the job are held until release_holds
  longint unsigned hold_grid_from = '1;
  // and PT-RS reads beyond this count of the job
  longint unsigned hold_ptrs_from = '1;
  error_rule_t error_rules[$];

  // write monitor state
  bit check_writes = 0;
  bit forbid_data = 0;
  int current_job = 0;
  int record_count = 0;
  region_t regions[$];
  bit job_may_touch[int];
  longint unsigned cring_base = 0;
  int cring_entries = 0;

  // byte ranges that grid reads may touch; a beat is allowed when it holds a byte of a window
  // of the running job, or of any job when grid_windows_any_job is set
  bit check_grid_reads = 0;
  bit grid_windows_any_job = 0;
  window_t grid_windows[$];
  longint unsigned grid_beats_outside = 0;

  // statistics for the tests
  longint unsigned last_write_response_cycle = 0;
  longint unsigned grid_read_count = 0;
  longint unsigned desc_read_count = 0;
  longint unsigned seq_read_count = 0;
  longint unsigned grid_beats_requested = 0;
  // cycle in which ARVALID of each grid read rose
  longint unsigned grid_read_starts[$];
  longint unsigned ar_start_cycle = 0;
  bit ar_waiting = 0;
  // longest run of cycles with read data offered and not taken, per ID
  int read_stall_max[NumIds];
  int read_stall = 0;

  // PT-RS reads: beat address and ARVALID cycle of each, and the reads whose data has returned
  longint unsigned ptrs_read_beats[$];
  longint unsigned ptrs_read_starts[$];
  longint unsigned ptrs_read_count = 0;
  longint unsigned ptrs_reads_done = 0;
  // cycles from the AR handshake to the handshake of the first R beat, per ID
  longint unsigned round_trip_min[NumIds] = '{default: '1};
  longint unsigned round_trip_max[NumIds];
  longint unsigned round_trip_sum[NumIds];
  longint unsigned round_trip_count[NumIds];

  // and of each LLR write burst
  longint unsigned llr_write_starts[$];
  longint unsigned aw_start_cycle = 0;
  bit aw_waiting = 0;
  // ring index of every record, in the order the records were written
  int record_order[$];
  time read_error_time = 0;
  longint unsigned llr_bytes_written = 0;

  read_txn_t read_queue[NumIds][$];
  write_txn_t aw_queue[$];
  beat_t w_data_queue[$];
  strb_t w_strb_queue[$];
  bit w_last_queue[$];
  write_rsp_t b_queue[$];
  read_txn_t spurious_reads[$];

  read_txn_t read_active;
  bit read_busy = 0;
  int read_beat = 0;
  int reads_outstanding = 0;
  int reads_outstanding_by_id[NumIds];
  bit b_spurious = 0;
  int writes_outstanding = 0;

  axi_rsp_t rsp;
  assign axi_rsp_o = rsp;

  // error and unexpected responses as the block accepts them
  covergroup response_cg with function sample (int kind, int resp);
    option.per_instance = 1;
    kind: coverpoint kind {
      bins descriptor_read_error = {0};
      bins grid_read_error = {1};
      bins sequence_read_error = {2};
      bins llr_write_error = {3};
      bins record_write_error = {4};
      bins unexpected_read = {5};
      bins unexpected_write = {6};
      bins ptrs_read_error = {7};
    }
    resp: coverpoint resp {bins slverr = {RespSlvErr}; bins decerr = {RespDecErr};}
  endgroup

  response_cg response_cov = new();
  bit b_is_record = 0;
  bit r_spurious = 0;

  // a group that is never sampled writes garbage counts, so it is sampled once outside its bins
  initial response_cov.sample(-1, -1);

  function automatic int read_error_kind(logic [AxiIdWidth-1:0] id);
    if (id == AxiIdWidth'(ReadIdDesc)) return 0;
    if (id == AxiIdWidth'(ReadIdGrid)) return 1;
    if (id == AxiIdWidth'(ReadIdSeq)) return 2;
    if (id == AxiIdWidth'(ReadIdPtrs)) return 7;
    return -1;
  endfunction

  // backdoor
  function automatic void write_beat(longint unsigned addr, beat_t data);
    image.write_beat(addr, data);
  endfunction

  function automatic beat_t read_beat_at(longint unsigned addr);
    return image.read_beat(addr);
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned addr);
    return image.read_byte(addr);
  endfunction

  function automatic bit load_hex(string path);
    return image.load_hex(path);
  endfunction

  function automatic void inject_error(longint unsigned low, longint unsigned high, int count,
                                       bit on_write, logic [1:0] resp);
    error_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.count = count;
    rule.on_write = on_write;
    rule.resp = resp;
    rule.id = -1;
    error_rules.push_back(rule);
  endfunction

  function automatic void inject_read_error_on_id(int id, int count, logic [1:0] resp);
    error_rule_t rule;
    rule.low = 0;
    rule.high = '1;
    rule.count = count;
    rule.on_write = 0;
    rule.resp = resp;
    rule.id = id;
    error_rules.push_back(rule);
  endfunction

  function automatic void clear_tracking();
    grid_windows.delete();
    check_grid_reads = 0;
    grid_windows_any_job = 0;
    grid_beats_outside = 0;
    image.written_mask.delete();
    image.written_job.delete();
    regions.delete();
    job_may_touch.delete();
    current_job = 0;
    record_count = 0;
    llr_bytes_written = 0;
    grid_beats_requested = 0;
    grid_read_starts.delete();
    llr_write_starts.delete();
    foreach (read_stall_max[id]) read_stall_max[id] = 0;
    record_order.delete();
    ptrs_read_beats.delete();
    ptrs_read_starts.delete();
    ptrs_read_count = 0;
    ptrs_reads_done = 0;
    foreach (round_trip_min[id]) begin
      round_trip_min[id] = '1;
      round_trip_max[id] = 0;
      round_trip_sum[id] = 0;
      round_trip_count[id] = 0;
    end
  endfunction

  function automatic void release_holds();
    hold_read_ids = '0;
    hold_writes = 0;
    hold_write_channel = 0;
    hold_grid_from = '1;
    hold_ptrs_from = '1;
    foreach (read_queue[id]) foreach (read_queue[id][i]) read_queue[id][i].held = 0;
  endfunction

  function automatic int reads_in_flight(int id);
    return reads_outstanding_by_id[id];
  endfunction

  function automatic int held_reads();
    int count = 0;
    foreach (read_queue[id]) foreach (read_queue[id][i]) count += int'(read_queue[id][i].held);
    return count;
  endfunction

  function automatic void send_unexpected_write_response(logic [AxiIdWidth-1:0] id);
    write_rsp_t entry;
    entry.id = id;
    entry.resp = RespOkay;
    entry.ready_cycle = cycle;
    entry.is_record = 0;
    entry.spurious = 1;
    b_queue.push_back(entry);
  endfunction

  function automatic void send_unexpected_read_response(logic [AxiIdWidth-1:0] id);
    read_txn_t entry;
    entry.id = id;
    entry.addr = 0;
    entry.len = 0;
    entry.ready_cycle = cycle;
    entry.resp = RespOkay;
    entry.held = 0;
    spurious_reads.push_back(entry);
  endfunction

  function automatic int outstanding();
    return reads_outstanding + writes_outstanding;
  endfunction

  function automatic logic [1:0] match_error(longint unsigned addr, int beats, bit on_write,
                                             int id = -1);
    longint unsigned last_addr = ((addr >> BeatShift) + longint'(beats)) << BeatShift;
    foreach (error_rules[i]) begin
      if (error_rules[i].on_write == on_write && error_rules[i].count > 0 &&
          (error_rules[i].id < 0 || error_rules[i].id == id) &&
          addr < error_rules[i].high && last_addr > error_rules[i].low) begin
        error_rules[i].count--;
        return error_rules[i].resp;
      end
    end
    return RespOkay;
  endfunction

  function automatic longint unsigned latency();
    return longint'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit in_cring(longint unsigned addr);
    return cring_entries > 0 && addr >= cring_base &&
        addr < cring_base + longint'(cring_entries) * RecordBytes;
  endfunction

  // checks every strobed byte of one beat against the running job's regions
  function automatic void check_write_beat(longint unsigned beat_addr, strb_t strb, bit is_record);
    longint unsigned key = beat_addr >> BeatShift;
    for (int b = 0; b < BeatBytes; b++) begin
      longint unsigned byte_addr;
      bit in_region;
      if (!strb[b]) continue;
      byte_addr = (key << BeatShift) + longint'(b);
      if (is_record) begin
        if (!in_cring(byte_addr))
          fail($sformatf("record write at %h outside the completion ring", byte_addr));
        continue;
      end
      if (forbid_data) begin
        fail($sformatf("write at %h while no job may write memory", byte_addr));
        continue;
      end
      in_region = 0;
      foreach (regions[r]) begin
        if (regions[r].job == current_job && byte_addr >= regions[r].base &&
            byte_addr < regions[r].base + regions[r].bytes)
          in_region = 1;
      end
      if (check_writes && !in_region)
        fail($sformatf("write at %h outside the llr regions of job %0d", byte_addr, current_job));
    end
    if (!is_record) begin
      if (!image.written_mask.exists(key) || image.written_job[key] != current_job) begin
        image.written_mask[key] = '0;
        image.written_job[key]  = current_job;
      end
      if ((image.written_mask[key] & strb) != '0)
        fail($sformatf(
             "llr bytes of beat %h written twice in job %0d (mask %h)",
             key << BeatShift,
             current_job,
             image.written_mask[key] & strb
             ));
      image.written_mask[key] |= strb;
      llr_bytes_written += longint'($countones(strb));
    end
  endfunction

  function automatic void add_grid_window(int job, longint unsigned low, longint unsigned high);
    window_t window;
    window.job  = job;
    window.low  = low;
    window.high = high;
    grid_windows.push_back(window);
  endfunction

  function automatic bit grid_beat_allowed(longint unsigned beat_addr);
    foreach (grid_windows[w]) begin
      if ((grid_windows_any_job || grid_windows[w].job == current_job) &&
          beat_addr < grid_windows[w].high && beat_addr + BeatBytes > grid_windows[w].low)
        return 1;
    end
    return 0;
  endfunction

  function automatic void check_grid_burst(axi_ax_t ax);
    longint unsigned first = longint'(ax.addr) >> BeatShift;
    for (longint unsigned beat = first; beat <= first + longint'(ax.len); beat++) begin
      if (!grid_beat_allowed(beat << BeatShift)) begin
        if (grid_beats_outside == 0)
          fail($sformatf(
               "grid read beat at %h of job %0d outside its PRB range and symbols",
               beat << BeatShift,
               current_job
               ));
        grid_beats_outside++;
      end
    end
  endfunction

  // request checks
  function automatic void check_burst(string channel, axi_ax_t ax);
    longint unsigned start = longint'(ax.addr);
    longint unsigned last = ((start >> BeatShift) + longint'(ax.len)) << BeatShift;
    if (ax.size != 3'(BeatShift))
      fail($sformatf("%s size %0d is not a full beat", channel, ax.size));
    if (ax.burst != 2'b01) fail($sformatf("%s burst type %0d is not INCR", channel, ax.burst));
    if ((start / PageBytes) != (last / PageBytes))
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, start, ax.len + 1));
  endfunction

  // channel stability
  axi_req_t previous_req;
  axi_rsp_t previous_rsp;
  logic previous_valid = 0;

  always @(posedge clk_i) begin
    if (checks_on && rst_ni && previous_valid) begin
      if (previous_req.ar_valid && !previous_rsp.ar_ready) begin
        if (!axi_req_i.ar_valid) fail("ARVALID dropped before ARREADY");
        else if (axi_req_i.ar != previous_req.ar) fail("AR payload changed while stalled");
      end
      if (previous_req.aw_valid && !previous_rsp.aw_ready) begin
        if (!axi_req_i.aw_valid) fail("AWVALID dropped before AWREADY");
        else if (axi_req_i.aw != previous_req.aw) fail("AW payload changed while stalled");
      end
      if (previous_req.w_valid && !previous_rsp.w_ready) begin
        if (!axi_req_i.w_valid) fail("WVALID dropped before WREADY");
        else if (axi_req_i.w != previous_req.w) fail("W payload changed while stalled");
      end
    end
    if (checks_on && !rst_ni && (axi_req_i.ar_valid || axi_req_i.aw_valid || axi_req_i.w_valid))
      fail("AXI VALID asserted during reset");
    previous_req   <= axi_req_i;
    previous_rsp   <= rsp;
    previous_valid <= rst_ni;
  end

  // channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp <= '0;
      foreach (read_queue[i]) read_queue[i].delete();
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      w_last_queue.delete();
      b_queue.delete();
      spurious_reads.delete();
      r_spurious = 0;
      ar_waiting = 0;
      aw_waiting = 0;
      read_stall = 0;
      read_busy = 0;
      read_beat = 0;
      reads_outstanding = 0;
      foreach (reads_outstanding_by_id[id]) reads_outstanding_by_id[id] = 0;
      writes_outstanding = 0;
    end else begin
      axi_rsp_t next;
      next = rsp;

      // read address
      if (axi_req_i.ar_valid && !ar_waiting) ar_start_cycle = cycle;
      ar_waiting = axi_req_i.ar_valid && !rsp.ar_ready;
      if (axi_req_i.ar_valid && rsp.ar_ready) begin
        read_txn_t txn;
        check_burst("AR", axi_req_i.ar);
        txn.id = axi_req_i.ar.id;
        txn.addr = longint'(axi_req_i.ar.addr);
        txn.len = int'(axi_req_i.ar.len);
        txn.ready_cycle = cycle + latency();
        txn.issue_cycle = cycle;
        txn.resp = match_error(txn.addr, txn.len + 1, 0, int'(txn.id));
        txn.held = 0;
        if (txn.id == AxiIdWidth'(ReadIdGrid)) begin
          if (check_grid_reads) check_grid_burst(axi_req_i.ar);
          grid_read_starts.push_back(ar_start_cycle);
          txn.held = grid_beats_requested + longint'(txn.len) + 1 > hold_grid_from;
          grid_beats_requested += longint'(txn.len) + 1;
        end
        if (txn.id == AxiIdWidth'(ReadIdPtrs)) begin
          if (txn.len != 0)
            fail($sformatf("PT-RS read at %h of %0d beats, not one", txn.addr, txn.len + 1));
          if (check_grid_reads) check_grid_burst(axi_req_i.ar);
          ptrs_read_beats.push_back(txn.addr >> BeatShift);
          ptrs_read_starts.push_back(ar_start_cycle);
          ptrs_read_count++;
          txn.held = ptrs_read_count > hold_ptrs_from;
        end
        if (txn.id == AxiIdWidth'(ReadIdSeq)) seq_read_count++;
        if (txn.id == AxiIdWidth'(ReadIdDesc)) desc_read_count++;
        else begin
          grid_read_count++;
          if (forbid_data)
            fail($sformatf("data read at %h while no job may read memory", txn.addr));
          else if (job_may_touch.exists(current_job) && !job_may_touch[current_job])
            fail($sformatf(
                 "data read at %h for job %0d, which must not touch memory", txn.addr, current_job
                 ));
        end
        read_queue[txn.id].push_back(txn);
        reads_outstanding++;
        reads_outstanding_by_id[txn.id]++;
        if (reads_outstanding > int'(MaxReads))
          fail($sformatf("%0d reads outstanding, above %0d", reads_outstanding, MaxReads));
      end
      next.ar_ready = chance(ready_percent);

      // read data
      if (rsp.r_valid && !axi_req_i.r_ready && read_busy) begin
        read_stall++;
        if (read_stall > read_stall_max[rsp.r.id]) read_stall_max[rsp.r.id] = read_stall;
      end else begin
        read_stall = 0;
      end
      if (rsp.r_valid && axi_req_i.r_ready) begin
        if (read_beat == 0 && read_busy) begin
          longint unsigned trip;
          trip = cycle - read_active.issue_cycle;
          if (trip < round_trip_min[read_active.id]) round_trip_min[read_active.id] = trip;
          if (trip > round_trip_max[read_active.id]) round_trip_max[read_active.id] = trip;
          round_trip_sum[read_active.id] += trip;
          round_trip_count[read_active.id]++;
        end
        if (rsp.r.resp != RespOkay && read_beat == 0 && read_busy) begin
          read_error_time = $time;
          response_cov.sample(read_error_kind(rsp.r.id), int'(rsp.r.resp));
        end
        if (r_spurious) response_cov.sample(5, -1);
        if (rsp.r.last) begin
          if (read_busy) begin
            reads_outstanding--;
            reads_outstanding_by_id[read_active.id]--;
            if (read_active.id == AxiIdWidth'(ReadIdPtrs)) ptrs_reads_done++;
          end
          read_busy = 0;
        end else begin
          read_beat++;
        end
        next.r_valid = 0;
      end
      if (!next.r_valid) begin
        if (!read_busy && spurious_reads.size() > 0) begin
          read_txn_t txn;
          txn = spurious_reads.pop_front();
          r_spurious = 1;
          next.r_valid = 1;
          next.r.id = txn.id;
          next.r.data = '0;
          next.r.resp = RespOkay;
          next.r.last = 1;
        end else begin
          if (!read_busy) begin
            int ready_ids[$];
            ready_ids.delete();
            for (int id = 0; id < NumIds; id++) begin
              if (!hold_read_ids[id] && read_queue[id].size() > 0 &&
                  !read_queue[id][0].held && read_queue[id][0].ready_cycle <= cycle)
                ready_ids.push_back(id);
            end
            if (ready_ids.size() > 0) begin
              int pick;
              pick = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
              read_active = read_queue[pick].pop_front();
              read_busy = 1;
              read_beat = 0;
            end
          end
          if (read_busy && chance(valid_percent)) begin
            longint unsigned beat_addr;
            beat_addr = ((read_active.addr >> BeatShift) + longint'(read_beat)) << BeatShift;
            r_spurious = 0;
            next.r_valid = 1;
            next.r.id = read_active.id;
            next.r.data = read_beat_at(beat_addr);
            next.r.resp = read_active.resp;
            next.r.last = read_beat == read_active.len;
          end
        end
      end

      // write address and data
      if (axi_req_i.aw_valid && !aw_waiting) aw_start_cycle = cycle;
      aw_waiting = axi_req_i.aw_valid && !rsp.aw_ready;
      if (axi_req_i.aw_valid && rsp.aw_ready) begin
        write_txn_t txn;
        check_burst("AW", axi_req_i.aw);
        txn.id = axi_req_i.aw.id;
        txn.addr = longint'(axi_req_i.aw.addr);
        txn.len = int'(axi_req_i.aw.len);
        txn.beats_seen = 0;
        txn.is_record = in_cring(txn.addr);
        if (!txn.is_record) llr_write_starts.push_back(aw_start_cycle);
        txn.resp = match_error(txn.addr, txn.len + 1, 1);
        aw_queue.push_back(txn);
        writes_outstanding++;
        if (writes_outstanding > int'(MaxWrites))
          fail($sformatf("%0d writes outstanding, above %0d", writes_outstanding, MaxWrites));
      end
      if (axi_req_i.w_valid && rsp.w_ready) begin
        w_data_queue.push_back(axi_req_i.w.data);
        w_strb_queue.push_back(axi_req_i.w.strb);
        w_last_queue.push_back(axi_req_i.w.last);
      end
      next.aw_ready = !hold_write_channel && chance(ready_percent);
      next.w_ready  = !hold_write_channel && chance(ready_percent);

      // apply write beats to the oldest open burst
      while (aw_queue.size() > 0 && w_data_queue.size() > 0) begin
        beat_t data;
        strb_t strb;
        bit last;
        longint unsigned beat_addr;
        beat_t old;
        bit final_beat;
        data = w_data_queue.pop_front();
        strb = w_strb_queue.pop_front();
        last = w_last_queue.pop_front();
        beat_addr = 
            ((aw_queue[0].addr >> BeatShift) + longint'(aw_queue[0].beats_seen)) << BeatShift;
        old = read_beat_at(beat_addr);
        final_beat = aw_queue[0].beats_seen == aw_queue[0].len;
        if (!final_beat && strb != '1)
          fail($sformatf(
               "partial WSTRB %h before the last beat of a burst at %h", strb, aw_queue[0].addr));
        if ((strb & (strb + 1'b1)) != '0)
          fail($sformatf("WSTRB %h does not mark leading bytes", strb));
        if (last != final_beat)
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst at %h",
               last,
               aw_queue[0].beats_seen,
               aw_queue[0].len + 1,
               aw_queue[0].addr
               ));
        check_write_beat(beat_addr, strb, aw_queue[0].is_record);
        for (int b = 0; b < BeatBytes; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
        write_beat(beat_addr, old);
        aw_queue[0].beats_seen++;
        if (final_beat || last) begin
          write_txn_t done;
          write_rsp_t entry;
          done = aw_queue.pop_front();
          entry.id = done.id;
          entry.resp = done.resp;
          entry.ready_cycle = cycle + latency();
          entry.is_record = done.is_record;
          entry.spurious = 0;
          b_queue.push_back(entry);
          // the burst that ends on the second beat of an entry finishes the record
          if (done.is_record && done.resp == RespOkay &&
              (beat_addr - cring_base) % RecordBytes == RecordBytes - BeatBytes) begin
            record_t written;
            written = image.get_record(cring_base, int'((beat_addr - cring_base) / RecordBytes));
            record_order.push_back(int'(written.ring_index));
            record_count++;
            current_job++;
          end
        end
      end

      // write response
      if (rsp.b_valid && axi_req_i.b_ready) begin
        if (b_spurious) response_cov.sample(6, -1);
        else if (rsp.b.resp != RespOkay) response_cov.sample(b_is_record ? 4 : 3, int'(rsp.b.resp));
        next.b_valid = 0;
        last_write_response_cycle = cycle;
        if (!b_spurious) writes_outstanding--;
      end
      if (!next.b_valid && !hold_writes && b_queue.size() > 0 && b_queue[0].ready_cycle <= cycle &&
          chance(
              valid_percent
          )) begin
        write_rsp_t entry;
        entry = b_queue.pop_front();
        next.b_valid = 1;
        next.b.id = entry.id;
        next.b.resp = entry.resp;
        b_spurious = entry.spurious;
        b_is_record = entry.is_record;
      end

      rsp <= next;
    end
  end

endmodule
