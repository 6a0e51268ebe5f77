module tb_dma;
  import ckd_pkg::*;

  localparam int unsigned AddrWidth = CfgDefault.AddrWidth;
  localparam int unsigned IdWidth = CfgDefault.IdWidth;
  localparam longint unsigned GridRegion = 64'h1_0000_0000;
  localparam longint unsigned LlrRegion = 64'h2_0000_0000;
  localparam longint unsigned DescRegion = 64'h3_0000_0000;
  localparam longint unsigned RecordRegion = 64'h4_0000_0000;
  localparam longint unsigned SeqRegion = 64'h5_0000_0000;
  localparam int unsigned TimeoutCycles = 400000;
  localparam logic [IdWidth-1:0] StrayId = IdWidth'(5);
  localparam int RateSkip = 64;
  localparam int WriteRateSkip = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  // dut
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  dma_status_t status;
  job_t job;
  logic flush = 1'b0;
  logic abort = 1'b0;
  logic idle;

  logic desc_req_valid = 1'b0;
  logic desc_req_ready;
  desc_req_t desc_req;
  logic desc_beat_valid;
  logic desc_beat_ready = 1'b0;
  desc_beat_t desc_beat;
  logic record_valid = 1'b0;
  logic record_ready;
  record_req_t record;
  logic gather_valid = 1'b0;
  logic gather_ready;
  gather_cmd_t gather;
  logic grid_est_valid;
  logic grid_est_ready = 1'b0;
  grid_t grid_est;
  logic grid_data_valid;
  logic grid_data_ready = 1'b0;
  grid_t grid_data;
  logic seq_fill_valid;
  logic seq_fill_ready;
  seq_fill_t seq_fill;
  logic llr_valid = 1'b0;
  logic llr_ready;
  llr_t llr;

  ckd_dma #(
      .Cfg(CfgDefault),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .abort_i          (abort),
      .job_i            (job),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .status_o         (status),
      .desc_req_valid_i (desc_req_valid),
      .desc_req_ready_o (desc_req_ready),
      .desc_req_i       (desc_req),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready),
      .desc_beat_o      (desc_beat),
      .record_valid_i   (record_valid),
      .record_ready_o   (record_ready),
      .record_i         (record),
      .gather_valid_i   (gather_valid),
      .gather_ready_o   (gather_ready),
      .gather_i         (gather),
      .grid_est_valid_o (grid_est_valid),
      .grid_est_ready_i (grid_est_ready),
      .grid_est_o       (grid_est),
      .grid_data_valid_o(grid_data_valid),
      .grid_data_ready_i(grid_data_ready),
      .grid_data_o      (grid_data),
      .seq_fill_valid_o (seq_fill_valid),
      .seq_fill_ready_i (seq_fill_ready),
      .seq_fill_o       (seq_fill),
      .llr_valid_i      (llr_valid),
      .llr_ready_o      (llr_ready),
      .llr_i            (llr),
      .idle_o           (idle)
  );

  // knobs, in percent
  int ar_ready_rate = 100;
  int r_valid_rate = 100;
  int aw_ready_rate = 100;
  int w_ready_rate = 100;
  int b_valid_rate = 100;
  int latency_min = 4;
  int latency_max = 4;
  int grid_error_rate = 0;
  int ptrs_error_rate = 0;
  int seq_error_rate = 0;
  int desc_error_rate = 0;
  int write_error_rate = 0;
  int stray_rate = 0;
  int consumer_ready_rate = 100;
  int producer_valid_rate = 100;
  int llr_empty_rate = 5;
  int llr_drop_rate = 10;

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // memory: unwritten bytes come from a hash of the address
  byte unsigned written_data [longint unsigned];
  int unsigned  written_count[longint unsigned];

  function automatic logic [31:0] hash_word(longint unsigned word_index);
    longint unsigned x;
    x = word_index * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic byte unsigned memory_byte(longint unsigned address);
    logic [31:0] word;
    if (written_data.exists(address)) begin
      return written_data[address];
    end
    word = hash_word(address >> 2);
    return word[8*(address%4)+:8];
  endfunction

  function automatic logic [BeatBits-1:0] memory_beat(longint unsigned address);
    logic [BeatBits-1:0] beat;
    for (int j = 0; j < BeatBytes; j++) begin
      beat[8*j+:8] = memory_byte(address + longint'(j));
    end
    return beat;
  endfunction

  function automatic logic [31:0] memory_word(longint unsigned address);
    logic [31:0] word;
    for (int j = 0; j < 4; j++) begin
      word[8*j+:8] = memory_byte(address + longint'(j));
    end
    return word;
  endfunction

  // write regions
  longint unsigned llr_low[MaxStreams];
  longint unsigned llr_high[MaxStreams];
  bit records_in_flight[longint unsigned];

  // counters checked against the dut's pulses
  int grid_error_beats = 0;
  int ptrs_error_beats = 0;
  int seq_error_beats = 0;
  int desc_error_beats = 0;
  int llr_error_bursts = 0;
  int record_error_bursts = 0;
  int record_bursts = 0;
  int strays_sent = 0;
  int read_error_pulses = 0;
  int write_error_pulses = 0;
  int unexpected_pulses = 0;
  int record_done_pulses = 0;
  int record_error_pulses = 0;
  int job_done_pulses = 0;

  // axi subordinate model
  typedef struct {
    longint unsigned addr;
    int len;
    logic [IdWidth-1:0] id;
    longint unsigned ready_cycle;
    bit error;
  } burst_t;

  typedef struct {
    logic [BeatBits-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } w_beat_t;

  typedef struct {
    logic [IdWidth-1:0] id;
    logic [1:0] resp;
    longint unsigned ready_cycle;
    bit llr;
  } b_entry_t;

  burst_t read_queue[4][$];
  burst_t aw_queue[$];
  w_beat_t w_queue[$];
  b_entry_t b_queue[$];
  int reads_accepted = 0;
  int reads_completed = 0;
  int writes_accepted = 0;
  int writes_completed = 0;

  bit force_b_valid = 0;
  bit stray_now = 0;
  bit r_active = 0;
  bit r_stray = 0;
  int r_client = 0;
  int r_beat = 0;
  bit b_stray = 0;

  function automatic void check_burst(string channel, longint unsigned addr, int len,
                                      logic [2:0] size, logic [1:0] burst);
    if (addr % 32 != 0) fail($sformatf("%s burst at %h not beat aligned", channel, addr));
    if ((addr % 4096) + 32 * (len + 1) > 4096)
      fail($sformatf("%s burst at %h len %0d crosses 4 KB", channel, addr, len));
    if (size != 3'd5) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
    if (len > 15) fail($sformatf("%s burst of %0d beats", channel, len + 1));
  endfunction

  // pt-rs reads: single beats in the order computed from the interface rules
  longint unsigned ptrs_read_expect[$];
  bit checking_ptrs = 1;
  int ptrs_reads_seen = 0;

  function automatic void check_ptrs_read(longint unsigned addr, int len);
    ptrs_reads_seen++;
    if (len != 0) fail($sformatf("pt-rs read at %h of %0d beats", addr, len + 1));
    if (!checking_ptrs) return;
    if (ptrs_read_expect.size() == 0) begin
      fail($sformatf("pt-rs read at %h without an expected one", addr));
    end else begin
      longint unsigned want;
      want = ptrs_read_expect.pop_front();
      if (want != addr) fail($sformatf("pt-rs read at %h, expected %h", addr, want));
    end
  endfunction

  function automatic int latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  function automatic void apply_write(burst_t aw);
    bit is_record;
    is_record = records_in_flight.exists(aw.addr);
    for (int beat = 0; beat <= aw.len; beat++) begin
      w_beat_t w;
      w = w_queue.pop_front();
      if (w.last != (beat == aw.len))
        fail($sformatf("WLAST %0d on beat %0d of %0d", w.last, beat, aw.len + 1));
      for (int j = 0; j < BeatBytes; j++) begin
        longint unsigned address;
        bit in_region;
        if (!w.strb[j]) continue;
        address   = aw.addr + longint'(32 * beat + j);
        in_region = 0;
        if (is_record) begin
          in_region = 1;
        end else begin
          for (int s = 0; s < MaxStreams; s++) begin
            if (address >= llr_low[s] && address < llr_high[s]) in_region = 1;
          end
          if (in_region) begin
            if (written_count.exists(address) && written_count[address] != 0)
              fail($sformatf("llr byte %h written twice", address));
            written_count[address] = written_count.exists(address) ? written_count[address] + 1 : 1;
          end
        end
        if (!in_region) fail($sformatf("write outside the job's regions at %h", address));
        written_data[address] = w.data[8*j+:8];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      foreach (read_queue[i]) read_queue[i].delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_active = 0;
      r_stray  = 0;
      b_stray  = 0;
    end else begin
      // a stray r and a stray b in one cycle give one pulse
      stray_now = 0;

      // address handshakes
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t ar;
        ar.addr = longint'(axi_req.ar.addr);
        ar.len = int'(axi_req.ar.len);
        ar.id = axi_req.ar.id;
        ar.ready_cycle = cycle + longint'(latency());
        ar.error = 0;
        check_burst("AR", ar.addr, ar.len, axi_req.ar.size, axi_req.ar.burst);
        if (ar.id == IdWidth'(ReadIdGrid)) ar.error = chance(grid_error_rate);
        else if (ar.id == IdWidth'(ReadIdPtrs)) begin
          ar.error = chance(ptrs_error_rate);
          check_ptrs_read(ar.addr, ar.len);
        end else if (ar.id == IdWidth'(ReadIdSeq)) ar.error = chance(seq_error_rate);
        else if (ar.id == IdWidth'(ReadIdDesc)) ar.error = chance(desc_error_rate);
        else fail($sformatf("AR with id %0d", ar.id));
        if (ar.id == IdWidth'(ReadIdDesc)) begin
          if (ar.len != 7) fail("descriptor burst not 8 beats");
          if (desc_addresses.size() == 0) fail("descriptor read without a request");
          else if (desc_addresses.pop_front() != ar.addr)
            fail("descriptor read at the wrong address");
        end
        read_queue[ar.id].push_back(ar);
        reads_accepted++;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t aw;
        aw.addr = longint'(axi_req.aw.addr);
        aw.len = int'(axi_req.aw.len);
        aw.id = axi_req.aw.id;
        aw.ready_cycle = 0;
        aw.error = 0;
        check_burst("AW", aw.addr, aw.len, axi_req.aw.size, axi_req.aw.burst);
        if (aw.id != IdWidth'(WriteId)) fail($sformatf("AW with id %0d", aw.id));
        aw_queue.push_back(aw);
        writes_accepted++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_beat_t w;
        w.data = axi_req.w.data;
        w.strb = axi_req.w.strb;
        w.last = axi_req.w.last;
        w_queue.push_back(w);
      end
      if (!axi_req.r_ready || !axi_req.b_ready) fail("RREADY or BREADY low");

      // bursts whose data is complete are written and answered
      while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) begin
        burst_t aw;
        b_entry_t b;
        bit is_record;
        aw = aw_queue.pop_front();
        is_record = records_in_flight.exists(aw.addr);
        apply_write(aw);
        b.id   = aw.id;
        b.resp = RespOkay;
        b.llr  = !is_record;
        if (is_record) begin
          record_bursts++;
          if (chance(write_error_rate)) begin
            b.resp = RespSlvErr;
            record_error_bursts++;
          end
        end else if (chance(write_error_rate)) begin
          b.resp = RespSlvErr;
          llr_error_bursts++;
        end
        b.ready_cycle = cycle + longint'(latency());
        b_queue.push_back(b);
      end

      // read data, in order per id and interleaved between ids at burst boundaries
      if (axi_rsp.r_valid) begin
        if (r_stray) begin
          r_stray = 0;
        end else if (r_beat == read_queue[r_client][0].len) begin
          void'(read_queue[r_client].pop_front());
          r_active = 0;
          reads_completed++;
        end else begin
          r_beat++;
        end
      end
      axi_rsp.r_valid <= 1'b0;
      if (!r_active && !r_stray) begin
        int candidates[$];
        candidates.delete();
        for (int id = 0; id < 4; id++) begin
          if (read_queue[id].size() > 0 && read_queue[id][0].ready_cycle <= cycle)
            candidates.push_back(id);
        end
        if (chance(stray_rate)) begin
          r_stray   = 1;
          stray_now = 1;
        end else if (candidates.size() > 0) begin
          r_client = candidates[$urandom_range(candidates.size()-1)];
          r_active = 1;
          r_beat   = 0;
        end
      end
      if (r_stray) begin
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id <= StrayId;
        axi_rsp.r.data <= '0;
        axi_rsp.r.resp <= RespOkay;
        axi_rsp.r.last <= 1'b1;
      end else if (r_active && chance(r_valid_rate)) begin
        burst_t head;
        head = read_queue[r_client][0];
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id <= head.id;
        axi_rsp.r.data <= memory_beat(head.addr + longint'(32 * r_beat));
        axi_rsp.r.resp <= head.error ? RespSlvErr : RespOkay;
        axi_rsp.r.last <= (r_beat == head.len);
        if (head.error && head.id == IdWidth'(ReadIdGrid)) grid_error_beats++;
        if (head.error && head.id == IdWidth'(ReadIdPtrs)) ptrs_error_beats++;
        if (head.error && head.id == IdWidth'(ReadIdSeq)) seq_error_beats++;
        if (head.id == IdWidth'(ReadIdDesc)) begin
          desc_beat_t e;
          e.data  = memory_beat(head.addr + longint'(32 * r_beat));
          e.last  = (r_beat == head.len);
          e.error = head.error;
          if (head.error) desc_error_beats++;
          desc_expect.push_back(e);
        end
      end

      // write responses in order
      if (axi_rsp.b_valid) begin
        if (b_stray) b_stray = 0;
        else begin
          void'(b_queue.pop_front());
          writes_completed++;
        end
      end
      axi_rsp.b_valid <= 1'b0;
      if (chance(stray_rate) || force_b_valid) begin
        b_stray   = 1;
        stray_now = 1;
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= force_b_valid ? IdWidth'(WriteId) : StrayId;
        axi_rsp.b.resp <= RespOkay;
      end else if (b_queue.size() > 0 && b_queue[0].ready_cycle <= cycle && chance(
              b_valid_rate
          )) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= b_queue[0].id;
        axi_rsp.b.resp <= b_queue[0].resp;
      end

      if (stray_now) strays_sent++;
      axi_rsp.ar_ready <= chance(ar_ready_rate);
      axi_rsp.aw_ready <= chance(aw_ready_rate);
      axi_rsp.w_ready  <= chance(w_ready_rate);
    end
  end

  function automatic bit reads_open();
    int pending;
    pending = 0;
    foreach (read_queue[i]) pending += read_queue[i].size();
    return pending != 0;
  endfunction

  function automatic bit writes_open();
    return (aw_queue.size() + b_queue.size()) != 0;
  endfunction

  function automatic bit memory_quiet();
    int pending;
    pending = aw_queue.size() + w_queue.size() + b_queue.size();
    foreach (read_queue[i]) pending += read_queue[i].size();
    return (pending == 0) && !r_active && !r_stray && !b_stray;
  endfunction

  // status pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (status.read_error) read_error_pulses++;
      if (status.write_error) write_error_pulses++;
      if (status.unexpected_response) unexpected_pulses++;
      if (status.record_done) record_done_pulses++;
      if (status.record_error) record_error_pulses++;
      if (status.job_done) begin
        job_done_pulses++;
        // the commit point follows every llr write response
        if (llr_writes_open()) fail("job_done with llr writes still in flight");
      end
      if (status.idle != idle) fail("status idle differs from idle_o");
    end
  end

  function automatic bit llr_writes_open();
    bit open;
    open = (axi_req.aw_valid && !records_in_flight.exists(longint'(axi_req.aw.addr)));
    foreach (aw_queue[i]) if (!records_in_flight.exists(aw_queue[i].addr)) open = 1;
    foreach (b_queue[i]) if (b_queue[i].llr) open = 1;
    return open;
  endfunction

  // stream drivers
  gather_cmd_t gather_queue[$];
  llr_t llr_queue[$];
  desc_req_t desc_queue[$];
  record_req_t record_queue[$];

  bit reset_releasing = 0;

  always @(posedge clk) begin
    if (!rst_n && !reset_releasing) begin
      gather_valid <= 1'b0;
      llr_valid <= 1'b0;
      desc_req_valid <= 1'b0;
      record_valid <= 1'b0;
    end else begin
      if (!gather_valid || gather_ready) begin
        gather_valid <= 1'b0;
        if (gather_queue.size() > 0 && chance(producer_valid_rate)) begin
          gather <= gather_queue.pop_front();
          gather_valid <= 1'b1;
        end
      end
      if (!llr_valid || llr_ready) begin
        llr_valid <= 1'b0;
        if (llr_queue.size() > 0 && chance(producer_valid_rate)) begin
          llr <= llr_queue.pop_front();
          llr_valid <= 1'b1;
        end
      end
      if (!desc_req_valid || desc_req_ready) begin
        desc_req_valid <= 1'b0;
        if (desc_queue.size() > 0 && chance(producer_valid_rate)) begin
          desc_req <= desc_queue.pop_front();
          desc_req_valid <= 1'b1;
        end
      end
      if (!record_valid || record_ready) begin
        record_valid <= 1'b0;
        if (record_queue.size() > 0 && chance(50)) begin
          record <= record_queue[0];
          records_in_flight[longint'(record_queue[0].addr)] = 1;
          void'(record_queue.pop_front());
          record_valid <= 1'b1;
        end
      end
    end
  end

  // expected streams
  typedef struct {
    logic [MaxAntennas-1:0][31:0] re;
    logic [MaxAntennas-1:0] enabled;
    sc_t sc;
    symbol_t symbol;
    logic second;
    position_t position;
    pass_e pass;
    logic first;
    logic last;
    logic last_of_pass;
    logic last_of_job;
    logic [MaxLayers-1:0] layer_data;
    bit ptrs;
    prb_t prb;
    ptrs_port_t ptrs_port;
  } grid_expect_t;

  grid_expect_t grid_expect[$];
  logic [MaxAntennas-1:0][31:0] lane_last;
  logic [MaxAntennas-1:0] lane_known = '0;
  bit checking_grid = 1;
  int grid_seen = 0;
  longint unsigned grid_first_cycle = 0;
  longint unsigned grid_last_cycle = 0;
  desc_beat_t desc_expect[$];
  int w_beats = 0;
  longint unsigned w_first_cycle = 0;
  longint unsigned w_last_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      grid_est_ready  <= 1'b0;
      grid_data_ready <= 1'b0;
      desc_beat_ready <= 1'b0;
    end else begin
      grid_t seen;
      bit taken;
      taken = 0;
      if (grid_est_valid && grid_data_valid) fail("grid valid on both ports");
      if (grid_est_valid && grid_est.pass == PassData) fail("data pass on the estimation port");
      if (grid_data_valid && grid_data.pass != PassData && grid_data.pass != PassPtrs)
        fail("estimation pass on the data port");
      if (grid_est_valid && grid_est_ready) begin
        seen  = grid_est;
        taken = 1;
      end
      if (grid_data_valid && grid_data_ready) begin
        seen  = grid_data;
        taken = 1;
      end
      if (taken && checking_grid) begin
        if (grid_expect.size() == 0) begin
          fail("grid RE without an expected one");
        end else begin
          grid_expect_t e;
          e = grid_expect.pop_front();
          // the rate is taken once every lane has had its first burst
          if (grid_seen == RateSkip) grid_first_cycle = cycle;
          grid_last_cycle = cycle;
          grid_seen++;
          for (int a = 0; a < MaxAntennas; a++) begin
            logic [31:0] want;
            want = (e.enabled[a] || e.ptrs) ? e.re[a] : lane_last[a];
            if ((e.enabled[a] || e.ptrs || lane_known[a]) && seen.re[a] != want)
              fail($sformatf(
                   "grid sc %0d symbol %0d antenna %0d: %h, expected %h",
                   e.sc,
                   e.symbol,
                   a,
                   seen.re[a],
                   want
                   ));
          end
          if (seen.sc != e.sc || seen.symbol != e.symbol || seen.second != e.second ||
              seen.position != e.position || seen.pass != e.pass || seen.first != e.first ||
              seen.last != e.last || seen.last_of_pass != e.last_of_pass ||
              seen.last_of_job != e.last_of_job)
            fail($sformatf(
                 "grid tags sc %0d/%0d symbol %0d/%0d second %0d/%0d first %0d/%0d last %0d/%0d lop %0d/%0d loj %0d/%0d",
                 seen.sc,
                 e.sc,
                 seen.symbol,
                 e.symbol,
                 seen.second,
                 e.second,
                 seen.first,
                 e.first,
                 seen.last,
                 e.last,
                 seen.last_of_pass,
                 e.last_of_pass,
                 seen.last_of_job,
                 e.last_of_job
                 ));
          if (seen.layer_data != e.layer_data)
            fail($sformatf(
                 "grid sc %0d symbol %0d pass %0d: layer_data %b, expected %b",
                 e.sc,
                 e.symbol,
                 e.pass,
                 seen.layer_data,
                 e.layer_data
                 ));
          if (e.ptrs && !e.last && (seen.prb != e.prb || seen.ptrs_port != e.ptrs_port))
            fail($sformatf(
                 "pt-rs RE sc %0d symbol %0d: prb %0d/%0d port %0d/%0d",
                 e.sc,
                 e.symbol,
                 seen.prb,
                 e.prb,
                 seen.ptrs_port,
                 e.ptrs_port
                 ));
          if (e.ptrs && e.last && seen.prb != '0) fail("pt-rs terminator with a PRB");
          // the gather's lanes hold their own values across pt-rs transfers
          if (!e.ptrs) begin
            lane_last  = seen.re;
            lane_known = lane_known | e.enabled;
          end
        end
      end else if (taken && seen.pass != PassPtrs) begin
        lane_last = seen.re;
      end
      grid_est_ready  <= chance(consumer_ready_rate);
      grid_data_ready <= chance(consumer_ready_rate);

      if (desc_beat_valid && desc_beat_ready) begin
        if (desc_expect.size() == 0) fail("descriptor beat without a request");
        else begin
          desc_beat_t e;
          e = desc_expect.pop_front();
          if (desc_beat != e)
            fail($sformatf(
                 "descriptor beat: last %0d/%0d error %0d/%0d data match %0d",
                 desc_beat.last,
                 e.last,
                 desc_beat.error,
                 e.error,
                 desc_beat.data == e.data
                 ));
        end
      end
      // ckd_cmd takes a descriptor beat in every cycle
      desc_beat_ready <= 1'b1;

      if (axi_req.w_valid && axi_rsp.w_ready) begin
        // the first bursts of a stream are shorter, so the rate is taken after them
        if (w_beats == WriteRateSkip) w_first_cycle = cycle;
        w_last_cycle = cycle;
        w_beats++;
      end
    end
  end

  // a stalled grid entry stays until taken or flushed, aborts included
  bit grid_stalled = 0;
  bit grid_stalled_data = 0;
  grid_t grid_stalled_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      grid_stalled = 0;
    end else begin
      if (grid_stalled) begin
        if (grid_stalled_data ? !grid_data_valid : !grid_est_valid)
          fail($sformatf("grid valid dropped before it was taken, abort %0d", abort));
        else if ((grid_stalled_data ? grid_data : grid_est) != grid_stalled_value)
          fail($sformatf("grid entry changed before it was taken, abort %0d", abort));
      end
      grid_stalled = !flush &&
          ((grid_est_valid && !grid_est_ready) || (grid_data_valid && !grid_data_ready));
      grid_stalled_data = grid_data_valid;
      grid_stalled_value = grid_data_valid ? grid_data : grid_est;
    end
  end

  // the gather owes the REs of each command it took until they are taken, and must not report
  // idle while it owes any or holds a read beat in a lane buffer; an abort drops both
  int gather_owed = 0;
  int ptrs_owed[$];

  function automatic bit lanes_hold_beat();
    return (u_dut.u_gather.u_lanes.stored_q != '0) || (u_dut.u_gather.u_lanes.head_valid_q != '0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_owed = 0;
    end else begin
      if (lanes_hold_beat() && (u_dut.u_gather.idle_o || idle))
        fail($sformatf(
             "idle (gather %0d, dma %0d) with a read beat in a lane buffer",
             u_dut.u_gather.idle_o,
             idle
             ));
      // the gather and the PT-RS client together owe the REs
      if (!abort && (gather_owed != 0) && (u_dut.gather_idle || idle))
        fail($sformatf(
             "idle (gather %0d, pt-rs %0d, dma %0d) with %0d REs owed",
             u_dut.u_gather.idle_o,
             u_dut.u_ptrs.idle_o,
             idle,
             gather_owed
             ));
      if (flush || abort) begin
        gather_owed = 0;
      end else begin
        if (gather_valid && gather_ready && gather.pass == PassPtrs)
          gather_owed += ptrs_owed.size() > 0 ? ptrs_owed.pop_front() : 1;
        else if (gather_valid && gather_ready)
          gather_owed += (gather.pair ? 24 : 12) * int'(job.prb_count);
        if ((grid_est_valid && grid_est_ready) || (grid_data_valid && grid_data_ready))
          gather_owed--;
      end
    end
  end

  // sequence fill beats: eight values of one DMRS symbol, realigned from the image
  typedef struct {
    logic [BeatBits-1:0] data;
    logic [BeatBits-1:0] mask;
  } fill_expect_t;

  fill_expect_t fill_expect[$];
  bit checking_fill = 1;
  int fill_seen = 0;
  bit fill_stalled = 0;
  seq_fill_t fill_stalled_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_fill_ready <= 1'b0;
      fill_stalled = 0;
    end else begin
      if (fill_stalled) begin
        if (!seq_fill_valid) fail("fill valid dropped before it was taken");
        else if (seq_fill != fill_stalled_value) fail("fill beat changed before it was taken");
      end
      if (seq_fill_valid && seq_fill_ready && checking_fill) begin
        if (fill_expect.size() == 0) begin
          fail("sequence fill beat without an expected one");
        end else begin
          fill_expect_t e;
          e = fill_expect.pop_front();
          fill_seen++;
          if ((seq_fill.data & e.mask) != (e.data & e.mask))
            fail(
                $sformatf(
                "fill beat %0d: %h, expected %h", fill_seen, seq_fill.data & e.mask, e.data & e.mask
                ));
        end
      end
      fill_stalled = !flush && seq_fill_valid && !seq_fill_ready;
      fill_stalled_value = seq_fill;
      seq_fill_ready <= chance(consumer_ready_rate);
    end
  end

  // job setup
  typedef struct {
    int antennas_mask;
    int prb_start;
    int prb_count;
    longint unsigned grid_base[MaxAntennas];
    longint unsigned stride;
    int layers_mask;
    int layer_stream[MaxLayers];
    int stream_qm[MaxStreams];
    longint unsigned llr_base[MaxStreams];
    bit dfts;
    bit pair;
    longint unsigned seq_base;
    longint unsigned seq_stride;
    bit ptrs;
    int symbol_start;
    int symbol_count;
    int dmrs_mask;
    bit port_on[MaxPtrsPorts];
    int port_layer[MaxPtrsPorts];
    int port_k[MaxPtrsPorts];
    int port_l[MaxPtrsPorts];
    int port_rb[MaxPtrsPorts];
    int port_re[MaxPtrsPorts];
    int port_symbols[MaxPtrsPorts];
    int port_own[MaxPtrsPorts];
  } job_plan_t;

  byte unsigned stream_expect[MaxStreams][$];

  function automatic int pick_qm();
    int table_qm[5] = '{1, 2, 4, 6, 8};
    return table_qm[$urandom_range(4)];
  endfunction

  function automatic job_plan_t random_plan(bit packed_rows);
    job_plan_t plan;
    plan.antennas_mask = $urandom_range(15, 1);
    if ($urandom_range(2) == 0) begin
      plan.prb_count = 273;
    end else begin
      plan.prb_count = $urandom_range(273, 1);
    end
    plan.prb_start = $urandom_range(273 - plan.prb_count);
    plan.stride = packed_rows ? 64'd13104 : 64'd13104 + 4 * longint'($urandom_range(600));
    for (int a = 0; a < MaxAntennas; a++) begin
      plan.grid_base[a] = GridRegion + longint'(a) * 64'h0100_0000 +
          32 * longint'($urandom_range(5000)) + 4 * longint'($urandom_range(7));
    end
    plan.layers_mask = $urandom_range(15, 1);
    for (int s = 0; s < MaxStreams; s++) begin
      plan.stream_qm[s] = pick_qm();
      plan.llr_base[s] = LlrRegion + longint'(s) * 64'h0100_0000 +
          32 * longint'($urandom_range(20000));
    end
    for (int k = 0; k < MaxLayers; k++) plan.layer_stream[k] = $urandom_range(3);
    plan.dfts = 0;
    plan.pair = 0;
    plan.seq_base = 0;
    plan.seq_stride = 0;
    plan.ptrs = 0;
    plan.symbol_start = 0;
    plan.symbol_count = 14;
    plan.dmrs_mask = 0;
    for (int p = 0; p < MaxPtrsPorts; p++) begin
      plan.port_on[p] = 0;
      plan.port_layer[p] = 0;
      plan.port_k[p] = 2;
      plan.port_l[p] = 1;
      plan.port_rb[p] = 0;
      plan.port_re[p] = 0;
      plan.port_symbols[p] = 0;
      plan.port_own[p] = 0;
    end
    return plan;
  endfunction

  // PT-RS symbols of a port by the l_ref rule of the interface chapter, as a slot symbol mask
  function automatic int ptrs_symbol_mask(job_plan_t plan, int time_density);
    int mask;
    int reference;
    mask = 0;
    reference = plan.symbol_start;
    for (int l = plan.symbol_start; l < plan.symbol_start + plan.symbol_count; l++) begin
      if (plan.dmrs_mask[l]) reference = l;
      else if ((l - reference) % time_density == 0) mask |= 1 << l;
    end
    return mask;
  endfunction

  // the decoded port fields that depend on the layers and the allocation
  function automatic job_plan_t ptrs_derive(job_plan_t plan);
    for (int p = 0; p < MaxPtrsPorts; p++) begin
      plan.port_own[p] = 0;
      plan.port_symbols[p] = 0;
      if (!plan.port_on[p]) continue;
      for (int k = 0; k < MaxLayers; k++) begin
        if (plan.layers_mask[k] && plan.layer_stream[k] == plan.layer_stream[plan.port_layer[p]])
          plan.port_own[p] |= 1 << k;
      end
      plan.port_symbols[p] = ptrs_symbol_mask(plan, plan.port_l[p]);
    end
    return plan;
  endfunction

  // a CP-OFDM job with PT-RS: DMRS symbols, then ports on distinct layers and subcarriers
  function automatic job_plan_t ptrs_plan(bit packed_rows, int ports);
    job_plan_t plan;
    int chosen;
    int layers[$];
    int tones[$];
    plan = random_plan(packed_rows);
    plan.ptrs = 1;
    plan.symbol_start = $urandom_range(2);
    plan.symbol_count = $urandom_range(14 - plan.symbol_start, 4);
    plan.dmrs_mask = 0;
    for (int l = plan.symbol_start; l < plan.symbol_start + plan.symbol_count; l++) begin
      if ($urandom_range(6) == 0) plan.dmrs_mask |= 1 << l;
    end
    plan.dmrs_mask &= ~(1 << (plan.symbol_start + $urandom_range(plan.symbol_count - 1)));
    if ($countones(plan.layers_mask) < ports) plan.layers_mask = 15;
    for (int k = 0; k < MaxLayers; k++) if (plan.layers_mask[k]) layers.push_back(k);
    layers.shuffle();
    for (int t = 0; t < 12; t++) tones.push_back(t);
    tones.shuffle();
    chosen = 0;
    while (chosen < ports) begin
      int p;
      p = $urandom_range(MaxPtrsPorts - 1);
      if (plan.port_on[p]) continue;
      plan.port_on[p] = 1;
      plan.port_layer[p] = layers.pop_front();
      plan.port_k[p] = $urandom_range(1) ? 4 : 2;
      plan.port_l[p] = 1 << $urandom_range(2);
      plan.port_rb[p] = $urandom_range(plan.port_k[p] - 1);
      plan.port_re[p] = tones.pop_front();
      chosen++;
    end
    return ptrs_derive(plan);
  endfunction

  // PT-RS REs of one symbol in gather order: PRB ascending, then port
  function automatic void ptrs_res(job_plan_t plan, int symbol, ref int prbs[$], ref int ports[$]);
    prbs.delete();
    ports.delete();
    for (int n = 0; n < plan.prb_count; n++) begin
      for (int p = 0; p < MaxPtrsPorts; p++) begin
        if (plan.port_on[p] && plan.port_symbols[p][symbol] && n >= plan.port_rb[p] &&
            (n - plan.port_rb[p]) % plan.port_k[p] == 0) begin
          prbs.push_back(n);
          ports.push_back(p);
        end
      end
    end
  endfunction

  function automatic int ptrs_union(job_plan_t plan);
    int mask;
    mask = 0;
    for (int p = 0; p < MaxPtrsPorts; p++) if (plan.port_on[p]) mask |= plan.port_symbols[p];
    return plan.ptrs ? mask : 0;
  endfunction

  function automatic longint unsigned ptrs_word_address(job_plan_t plan, int antenna, int symbol,
                                                        int prb, int port);
    int sc;
    sc = 12 * (plan.prb_start + prb) + plan.port_re[port];
    return plan.grid_base[antenna] + longint'(symbol) * plan.stride + 4 * longint'(sc);
  endfunction

  // every read of the job's fetches, symbol by symbol, RE by RE, antenna by antenna
  function automatic void plan_ptrs_reads(job_plan_t plan);
    int mask;
    int prbs [$];
    int ports[$];
    mask = ptrs_union(plan);
    for (int t = 0; t < SymbolsPerSlot; t++) begin
      if (!mask[t]) continue;
      ptrs_res(plan, t, prbs, ports);
      foreach (prbs[i]) begin
        for (int a = 0; a < MaxAntennas; a++) begin
          if (plan.antennas_mask[a])
            ptrs_read_expect.push_back(ptrs_word_address(plan, a, t, prbs[i], ports[i]) & ~64'd31);
        end
      end
    end
  endfunction

  // one PassPtrs command with its transfers and terminator
  function automatic void plan_ptrs_command(job_plan_t plan, gather_cmd_t g);
    int prbs[$];
    int ports[$];
    grid_expect_t e;
    gather_queue.push_back(g);
    ptrs_res(plan, int'(g.symbol), prbs, ports);
    ptrs_owed.push_back(prbs.size() + 1);
    foreach (prbs[i]) begin
      e.enabled = '1;
      for (int a = 0; a < MaxAntennas; a++) begin
        e.re[a] = plan.antennas_mask[a] ?
            memory_word(ptrs_word_address(plan, a, int'(g.symbol), prbs[i], ports[i])) : '0;
      end
      e.sc = sc_t'(12 * (plan.prb_start + prbs[i]) + plan.port_re[ports[i]]);
      e.symbol = g.symbol;
      e.second = 0;
      e.position = g.position;
      e.pass = PassPtrs;
      e.first = (i == 0);
      e.last = 0;
      e.last_of_pass = 0;
      e.last_of_job = 0;
      e.layer_data = '1;
      e.ptrs = 1;
      e.prb = prb_t'(prbs[i]);
      e.ptrs_port = ptrs_port_t'(ports[i]);
      grid_expect.push_back(e);
    end
    e.enabled = '1;
    e.re = '0;
    e.sc = '0;
    e.symbol = g.symbol;
    e.second = 0;
    e.position = g.position;
    e.pass = PassPtrs;
    e.first = (prbs.size() == 0);
    e.last = 1;
    e.last_of_pass = 0;
    e.last_of_job = 0;
    e.layer_data = '1;
    e.ptrs = 1;
    e.prb = '0;
    e.ptrs_port = '0;
    grid_expect.push_back(e);
  endfunction

  // layers for which a data RE is data: a PT-RS RE of a port leaves its stream's layers
  function automatic logic [MaxLayers-1:0] data_layers(job_plan_t plan, pass_e pass, int symbol,
                                                       int sc);
    logic [MaxLayers-1:0] cleared;
    int tone;
    int prb;
    cleared = '0;
    if (!plan.ptrs || pass != PassData) return '1;
    tone = (sc - 12 * plan.prb_start) % 12;
    prb  = (sc - 12 * plan.prb_start) / 12;
    for (int p = 0; p < MaxPtrsPorts; p++) begin
      if (plan.port_on[p] && plan.port_symbols[p][symbol] && tone == plan.port_re[p] &&
          prb >= plan.port_rb[p] && (prb - plan.port_rb[p]) % plan.port_k[p] == 0)
        cleared |= MaxLayers'(plan.port_own[p]);
    end
    return ~cleared;
  endfunction

  // a DFT-s-OFDM plan; the sequence image starts at any word of a beat
  function automatic job_plan_t dfts_plan(bit packed_rows);
    job_plan_t plan;
    plan = random_plan(packed_rows);
    plan.dfts = 1;
    plan.pair = $urandom_range(1);
    plan.prb_count = $urandom_range(2) == 0 ? 270 : $urandom_range(270, 1);
    plan.prb_start = $urandom_range(273 - plan.prb_count);
    plan.layers_mask = 1;
    plan.seq_stride = 24 * longint'(plan.prb_count) + 4 * longint'($urandom_range(40));
    plan.seq_base = SeqRegion + 32 * longint'($urandom_range(20000)) +
        4 * longint'($urandom_range(7));
    return plan;
  endfunction

  function automatic job_t job_from_plan(job_plan_t plan);
    job_t j;
    j = '0;
    j.prb_start = prb_t'(plan.prb_start);
    j.prb_count = prb_t'(plan.prb_count);
    j.antenna_enable = plan.antennas_mask[MaxAntennas-1:0];
    j.layer_enable = plan.layers_mask[MaxLayers-1:0];
    for (int a = 0; a < MaxAntennas; a++) j.grid_base[a] = plan.grid_base[a];
    j.symbol_stride = plan.stride[31:0];
    for (int k = 0; k < MaxLayers; k++) begin
      j.layer[k].stream = 2'(plan.layer_stream[k]);
      j.layer[k].qm = 4'(plan.stream_qm[plan.layer_stream[k]]);
      if (plan.layers_mask[k]) j.stream_enable[plan.layer_stream[k]] = 1'b1;
    end
    for (int s = 0; s < MaxStreams; s++) j.llr_base[s] = plan.llr_base[s];
    j.dfts = plan.dfts;
    j.double_symbol = plan.pair;
    j.seq_base = plan.seq_base;
    j.seq_stride = plan.seq_stride[31:0];
    j.ptrs = plan.ptrs;
    for (int p = 0; p < MaxPtrsPorts; p++) begin
      if (!plan.ptrs || !plan.port_on[p]) continue;
      j.ptrs_port[p].enable = 1'b1;
      j.ptrs_port[p].layer = 2'(plan.port_layer[p]);
      j.ptrs_port[p].stream = 2'(plan.layer_stream[plan.port_layer[p]]);
      j.ptrs_port[p].own_layers = MaxLayers'(plan.port_own[p]);
      j.ptrs_port[p].density4 = (plan.port_k[p] == 4);
      j.ptrs_port[p].re_offset = 4'(plan.port_re[p]);
      j.ptrs_port[p].rb_offset = 2'(plan.port_rb[p]);
      j.ptrs_port[p].prbs = plan.prb_count > plan.port_rb[p] ?
          prb_t'((plan.prb_count - plan.port_rb[p] + plan.port_k[p] - 1) / plan.port_k[p]) : '0;
      j.ptrs_port[p].symbols = symbol_mask_t'(plan.port_symbols[p]);
    end
    j.ptrs_symbols = symbol_mask_t'(ptrs_union(plan));
    return j;
  endfunction

  // fill beats of one estimation command, one sequence per DMRS symbol
  function automatic void plan_fill(job_plan_t plan, gather_cmd_t g);
    int values;
    values = 6 * plan.prb_count;
    for (int second = 0; second <= int'(plan.pair); second++) begin
      int number;
      longint unsigned start;
      number = plan.pair ? 2 * int'(g.position) + second : int'(g.position);
      start  = plan.seq_base + longint'(number) * plan.seq_stride;
      for (int beat = 0; beat < (values + 7) / 8; beat++) begin
        fill_expect_t e;
        e.data = '0;
        e.mask = '0;
        for (int word = 0; word < 8; word++) begin
          if (8 * beat + word < values) begin
            e.data[32*word+:32] = memory_word(start + 4 * longint'(8 * beat + word));
            e.mask[32*word+:32] = '1;
          end
        end
        fill_expect.push_back(e);
      end
    end
  endfunction

  // one grid gather command with its expected REs
  function automatic void plan_gather(job_plan_t plan, gather_cmd_t g);
    int total;
    int sc0;
    int first_index;
    total = 12 * plan.prb_count;
    sc0   = 12 * plan.prb_start;
    gather_queue.push_back(g);
    first_index = grid_expect.size();
    for (int offset = 0; offset < total; offset += (g.pair ? 24 : total)) begin
      int length;
      length = g.pair ? ((total - offset) < 24 ? (total - offset) : 24) : total;
      for (int half = 0; half <= int'(g.pair); half++) begin
        for (int i = 0; i < length; i++) begin
          grid_expect_t e;
          int sc;
          int symbol;
          sc = sc0 + offset + i;
          symbol = int'(g.symbol) + half;
          e.enabled = plan.antennas_mask[MaxAntennas-1:0];
          for (int a = 0; a < MaxAntennas; a++) begin
            e.re[a] =
                memory_word(plan.grid_base[a] + longint'(symbol) * plan.stride + 4 * longint'(sc));
          end
          e.sc = sc_t'(sc);
          e.symbol = symbol_t'(symbol);
          e.second = half[0];
          e.position = g.position;
          e.pass = g.pass;
          e.first = 0;
          e.last = 0;
          e.last_of_pass = 0;
          e.last_of_job = 0;
          e.layer_data = data_layers(plan, g.pass, symbol, sc);
          e.ptrs = 0;
          e.prb = '0;
          e.ptrs_port = '0;
          grid_expect.push_back(e);
        end
      end
    end
    if (plan.dfts && g.pass != PassData) plan_fill(plan, g);
    grid_expect[first_index].first = 1;
    grid_expect[$].last = 1;
    grid_expect[$].last_of_pass = g.last_of_pass;
    grid_expect[$].last_of_job = g.last_of_job;
  endfunction

  // random gather commands of one job
  function automatic void plan_gathers(job_plan_t plan, int commands);
    if (plan.ptrs) begin
      plan_ptrs_gathers(plan);
      return;
    end
    for (int c = 0; c < commands; c++) begin
      gather_cmd_t g;
      g.pair = plan.dfts ? plan.pair : 1'($urandom_range(1));
      g.symbol = symbol_t'($urandom_range(g.pair ? 12 : 13));
      g.pass = pass_e'($urandom_range(2));
      g.position = position_t'($urandom_range(3));
      g.last_of_pass = $urandom_range(1);
      g.last_of_job = (c == commands - 1);
      plan_gather(plan, g);
    end
  endfunction

  // A job with PT-RS as ckd_cmd orders it: estimation of the first DMRS symbol, then every
  // data symbol in turn, each after the PT-RS commands up to a random look-ahead.
  function automatic void plan_ptrs_gathers(job_plan_t plan);
    int mask;
    int issued;
    int first_dmrs;
    int data_symbols[$];
    gather_cmd_t g;
    mask = ptrs_union(plan);
    issued = 0;
    first_dmrs = -1;
    plan_ptrs_reads(plan);
    for (int l = plan.symbol_start; l < plan.symbol_start + plan.symbol_count; l++) begin
      if (plan.dmrs_mask[l] && first_dmrs < 0) first_dmrs = l;
      if (!plan.dmrs_mask[l]) data_symbols.push_back(l);
    end
    if (first_dmrs >= 0) begin
      for (int pass = 0; pass < 2; pass++) begin
        g.pass = pass_e'(pass);
        g.symbol = symbol_t'(first_dmrs);
        g.pair = 0;
        g.position = 0;
        g.last_of_pass = 1;
        g.last_of_job = 0;
        plan_gather(plan, g);
      end
    end
    foreach (data_symbols[i]) begin
      int ahead;
      ahead = $urandom_range(3);
      for (int t = 0; t < SymbolsPerSlot; t++) begin
        if (mask[t] && !issued[t] && t <= data_symbols[i] + ahead) begin
          g.pass = PassPtrs;
          g.symbol = symbol_t'(t);
          g.pair = 0;
          g.position = position_t'($urandom_range(3));
          g.last_of_pass = 0;
          g.last_of_job = 0;
          plan_ptrs_command(plan, g);
          issued |= 1 << t;
        end
      end
      g.pass = PassData;
      g.symbol = symbol_t'(data_symbols[i]);
      g.pair = 0;
      g.position = position_t'($urandom_range(3));
      g.last_of_pass = (i == data_symbols.size() - 1);
      g.last_of_job = (i == data_symbols.size() - 1);
      plan_gather(plan, g);
    end
    if (data_symbols.size() == 0 || issued != mask)
      fail("pt-rs plan without data or with a symbol left");
  endfunction

  // llr transfers of one job with each stream's expected image
  // A stream drops an RE's bytes when layer_data clears its layers, as for a PT-RS RE of one
  // of its ports. Bits of layers the job does not use are random.
  function automatic void plan_llrs(job_plan_t plan, int transfers, bit last_has_data);
    for (int s = 0; s < MaxStreams; s++) stream_expect[s].delete();
    for (int t = 0; t < transfers; t++) begin
      llr_t l;
      bit   dropped[MaxStreams];
      for (int k = 0; k < MaxLayers; k++) begin
        for (int b = 0; b < MaxQm; b++) l.llr[k][b] = 8'($urandom());
      end
      for (int s = 0; s < MaxStreams; s++) dropped[s] = chance(llr_drop_rate);
      for (int k = 0; k < MaxLayers; k++) begin
        l.layer_data[k] = plan.layers_mask[k] ? !dropped[plan.layer_stream[k]] : 1'($urandom());
      end
      l.last_of_job = (t == transfers - 1);
      l.data = l.last_of_job ? last_has_data : (chance(llr_empty_rate) ? 1'b0 : 1'b1);
      llr_queue.push_back(l);
      if (l.data) begin
        for (int s = 0; s < MaxStreams; s++) begin
          if (dropped[s]) continue;
          for (int k = 0; k < MaxLayers; k++) begin
            if (plan.layers_mask[k] && plan.layer_stream[k] == s) begin
              for (int b = 0; b < plan.stream_qm[s]; b++) stream_expect[s].push_back(l.llr[k][b]);
            end
          end
        end
      end
    end
    for (int s = 0; s < MaxStreams; s++) begin
      llr_low[s]  = plan.llr_base[s];
      llr_high[s] = plan.llr_base[s] + longint'(stream_expect[s].size());
    end
  endfunction

  function automatic void check_llr_images(bit complete);
    for (int s = 0; s < MaxStreams; s++) begin
      for (int i = 0; i < stream_expect[s].size(); i++) begin
        longint unsigned address;
        address = llr_low[s] + longint'(i);
        if (!written_count.exists(address) || written_count[address] == 0) begin
          if (complete) begin
            fail($sformatf("stream %0d byte %0d never written", s, i));
            return;
          end
        end else if (written_data[address] != stream_expect[s][i]) begin
          fail($sformatf(
               "stream %0d byte %0d: %h, expected %h",
               s,
               i,
               written_data[address],
               stream_expect[s][i]
               ));
          return;
        end
      end
    end
  endfunction

  function automatic void clear_llr_regions();
    for (int s = 0; s < MaxStreams; s++) begin
      for (longint unsigned address = llr_low[s]; address < llr_high[s]; address++) begin
        written_count.delete(address);
        written_data.delete(address);
      end
      llr_low[s]  = 0;
      llr_high[s] = 0;
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_until_idle(string what);
    int waited;
    waited = 0;
    while (!(idle && memory_quiet() && gather_queue.size() == 0 && llr_queue.size() == 0 &&
             desc_queue.size() == 0 && record_queue.size() == 0 && !gather_valid &&
             !llr_valid && !desc_req_valid && !record_valid)) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: timed out waiting for idle", what));
        return;
      end
    end
  endtask

  task automatic pulse_flush();
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
  endtask

  // one whole job: gathers and llr writes run side by side
  task automatic run_job(job_plan_t plan, int commands, int transfers, string name);
    int start_pulses;
    int start_reads;
    int waited;
    @(posedge clk);
    job <= job_from_plan(plan);
    @(posedge clk);
    start_reads = ptrs_reads_seen;
    plan_gathers(plan, commands);
    plan_llrs(plan, transfers, $urandom_range(1));
    start_pulses = job_done_pulses;
    waited = 0;
    while (grid_expect.size() != 0 || fill_expect.size() != 0 || job_done_pulses == start_pulses) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf(
             "%s: timed out, %0d REs and %0d fill beats left, job_done %0d",
             name,
             grid_expect.size(),
             fill_expect.size(),
             job_done_pulses - start_pulses
             ));
        return;
      end
    end
    check_llr_images(1);
    wait_until_idle(name);
    if (job_done_pulses != start_pulses + 1)
      fail($sformatf("%s: job_done pulsed %0d times", name, job_done_pulses - start_pulses));
    if (ptrs_read_expect.size() != 0)
      fail($sformatf("%s: %0d pt-rs reads never issued", name, ptrs_read_expect.size()));
    if (!plan.ptrs && ptrs_reads_seen != start_reads)
      fail($sformatf(
           "%s: job without pt-rs issued %0d reads on id 3", name, ptrs_reads_seen - start_reads));
    pulse_flush();
    clear_llr_regions();
    $display("%s: %0d antennas mask %b, PRBs %0d+%0d, layers %b, done at cycle %0d", name,
             $countones(plan.antennas_mask), plan.antennas_mask[3:0], plan.prb_start,
             plan.prb_count, plan.layers_mask[3:0], cycle);
    if (plan.ptrs)
      $display(
          "%s: PT-RS symbols %b, DMRS %b, %0d reads",
          name,
          14'(ptrs_union(
              plan
          )),
          14'(plan.dmrs_mask),
          ptrs_reads_seen - start_reads
      );
  endtask

  task automatic descriptor_and_records(int count);
    for (int i = 0; i < count; i++) begin
      desc_req_t   d;
      record_req_t r;
      d.addr = DescRegion + 256 * longint'($urandom_range(4000));
      desc_queue.push_back(d);
      r.addr = RecordRegion + 64 * longint'($urandom_range(4000));
      for (int w = 0; w < RecordBits / 32; w++) r.data[32*w+:32] = $urandom();
      record_queue.push_back(r);
    end
  endtask

  // requested descriptor addresses, in order
  longint unsigned desc_addresses[$];
  always @(posedge clk) begin
    if (rst_n && desc_req_valid && desc_req_ready)
      desc_addresses.push_back(longint'(desc_req.addr));
  end

  // record contents once their response is back
  record_req_t records_sent[$];
  always @(posedge clk) begin
    if (rst_n && record_valid && record_ready) records_sent.push_back(record);
  end

  task automatic check_records();
    while (records_sent.size() > 0) begin
      record_req_t r;
      r = records_sent.pop_front();
      for (int j = 0; j < RecordBytes; j++) begin
        if (memory_byte(longint'(r.addr) + longint'(j)) != r.data[8*j+:8]) begin
          fail($sformatf("record at %h byte %0d wrong", r.addr, j));
          break;
        end
      end
      records_in_flight.delete(longint'(r.addr));
    end
  endtask

  // Abort with bursts in flight, then a clean job on the same unit. A PT-RS job is aborted
  // with PT-RS reads outstanding, or, with in_emission set, while its REs are on the grid stream.
  task automatic run_aborted_job(job_plan_t plan, int delay, string name, bit in_emission = 0);
    int waited;
    int ready_rate;
    @(posedge clk);
    job <= job_from_plan(plan);
    @(posedge clk);
    plan_gathers(plan, 4);
    plan_llrs(plan, 3000, 1);
    wait_cycles(delay);
    waited = 0;
    // A DFT-s-OFDM job waits for a sequence burst in flight, which may come before any write,
    // and a PT-RS job may finish its only fetch before any write, so both wait for that alone.
    while (plan.ptrs ? (!in_emission && read_queue[ReadIdPtrs].size() == 0) :
           plan.dfts ? (read_queue[ReadIdSeq].size() == 0) : (!reads_open() || !writes_open())) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: never had reads and writes in flight", name));
        break;
      end
    end
    // the consumers stop taking until the flush, so the abort meets a held grid entry
    // and the drain must finish without it being taken
    ready_rate = consumer_ready_rate;
    if (!(plan.ptrs && in_emission)) consumer_ready_rate = 0;
    waited = 0;
    // a DFT-s-OFDM job is aborted in a cycle with a sequence burst outstanding instead
    while (plan.ptrs ? (in_emission ? !(grid_data_valid && grid_data.pass == PassPtrs) :
                        (read_queue[ReadIdPtrs].size() == 0)) :
           plan.dfts ? (read_queue[ReadIdSeq].size() == 0) : (!grid_est_valid && !grid_data_valid))
    begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: no grid entry or sequence burst before the abort", name));
        break;
      end
    end
    consumer_ready_rate = 0;
    abort <= 1'b1;
    checking_grid = 0;
    checking_fill = 0;
    checking_ptrs = 0;
    if (plan.dfts && read_queue[ReadIdSeq].size() == 0)
      fail($sformatf("%s: no sequence burst in flight at the abort", name));
    if (plan.ptrs && !in_emission && read_queue[ReadIdPtrs].size() == 0)
      fail($sformatf("%s: no pt-rs read in flight at the abort", name));
    // a lane that no job enables again keeps a value the bench never saw
    lane_known = '0;
    wait_cycles($urandom_range(40, 5));
    // commands and data still arriving are accepted and dropped
    gather_queue.delete();
    llr_queue.delete();
    waited = 0;
    while (!(idle && memory_quiet() && !gather_valid && !llr_valid)) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: drain timed out", name));
        break;
      end
    end
    if (reads_accepted != reads_completed) fail($sformatf("%s: idle with reads open", name));
    if (writes_accepted != writes_completed) fail($sformatf("%s: idle with writes open", name));
    check_llr_images(0);
    pulse_flush();
    @(posedge clk);
    if (grid_est_valid || grid_data_valid)
      fail($sformatf("%s: grid entry left after the flush", name));
    abort <= 1'b0;
    consumer_ready_rate = ready_rate;
    grid_expect.delete();
    fill_expect.delete();
    ptrs_read_expect.delete();
    ptrs_owed.delete();
    checking_grid = 1;
    checking_fill = 1;
    checking_ptrs = 1;
    clear_llr_regions();
    $display("%s: aborted after %0d cycles, drained at cycle %0d", name, delay, cycle);
  endtask

  // a stalled consumer leaves read beats in the lane buffers after the command has passed the
  // command stages and every burst has returned; the consumer then takes them, or an abort
  // drops them
  task automatic run_held_beat(bit aborted, string name);
    job_plan_t plan;
    int ready_rate;
    int waited;
    int start_pulses;
    plan = random_plan(1);
    plan.prb_count = $urandom_range(8, 2);
    plan.prb_start = $urandom_range(273 - plan.prb_count);
    ready_rate = consumer_ready_rate;
    consumer_ready_rate = 0;
    @(posedge clk);
    job <= job_from_plan(plan);
    @(posedge clk);
    plan_gathers(plan, 1);
    plan_llrs(plan, 40, 1);
    start_pulses = job_done_pulses;
    waited = 0;
    while (gather_queue.size() != 0 || gather_valid || reads_open() || r_active ||
           u_dut.u_gather.a_valid_q || u_dut.u_gather.b_valid_q || u_dut.u_gather.c_valid_q ||
           u_dut.u_gather.d_valid_q || u_dut.u_gather.e_valid_q ||
           (u_dut.u_gather.u_lanes.span_count != '0) || (u_dut.u_gather.u_lanes.left_q != '0) ||
           u_dut.u_gather.u_lanes.burst_valid_q ||
           (u_dut.u_gather.u_lanes.reserved_q != u_dut.u_gather.u_lanes.stored_q)) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: command or reads never finished", name));
        break;
      end
    end
    if (!lanes_hold_beat()) fail($sformatf("%s: no beat held in a lane buffer", name));
    if (u_dut.u_gather.u_lanes.stored_q == '0)
      fail($sformatf("%s: no beat behind the lane heads", name));
    wait_cycles($urandom_range(60, 20));
    if (!lanes_hold_beat()) fail($sformatf("%s: held beat left under a stalled consumer", name));

    if (aborted) begin
      abort <= 1'b1;
      checking_grid = 0;
      lane_known = '0;
      @(posedge clk);
      gather_queue.delete();
      llr_queue.delete();
      waited = 0;
      while (!(idle && memory_quiet() && !gather_valid && !llr_valid)) begin
        @(posedge clk);
        waited++;
        if (waited > TimeoutCycles) begin
          fail($sformatf("%s: drain timed out", name));
          break;
        end
      end
      if (lanes_hold_beat())
        fail($sformatf("%s: beat left in a lane buffer after the abort", name));
      if (reads_accepted != reads_completed) fail($sformatf("%s: idle with reads open", name));
      if (writes_accepted != writes_completed) fail($sformatf("%s: idle with writes open", name));
      check_llr_images(0);
      pulse_flush();
      @(posedge clk);
      abort <= 1'b0;
      consumer_ready_rate = ready_rate;
      grid_expect.delete();
      fill_expect.delete();
      checking_grid = 1;
    end else begin
      consumer_ready_rate = ready_rate;
      waited = 0;
      while (grid_expect.size() != 0 || job_done_pulses == start_pulses) begin
        @(posedge clk);
        waited++;
        if (waited > TimeoutCycles) begin
          fail($sformatf("%s: timed out, %0d REs left", name, grid_expect.size()));
          break;
        end
      end
      check_llr_images(1);
      wait_until_idle(name);
      if (lanes_hold_beat()) fail($sformatf("%s: beat left in a lane buffer", name));
      pulse_flush();
    end
    clear_llr_regions();
    $display("%s: PRBs %0d+%0d, antennas mask %b, done at cycle %0d", name, plan.prb_start,
             plan.prb_count, plan.antennas_mask[3:0], cycle);
  endtask

  // rate with no backpressure
  task automatic measure_rates(string name);
    job_plan_t plan;
    int commands;
    real grid_rate;
    real write_rate;
    plan = random_plan(1);
    plan.antennas_mask = 15;
    plan.prb_start = 0;
    plan.prb_count = 273;
    plan.layers_mask = 15;
    for (int k = 0; k < MaxLayers; k++) plan.layer_stream[k] = 1;
    plan.stream_qm[1] = 8;
    @(posedge clk);
    job <= job_from_plan(plan);
    @(posedge clk);
    grid_seen = 0;
    commands  = 4;
    plan_gathers(plan, commands);
    w_beats = 0;
    llr_empty_rate = 0;
    llr_drop_rate = 0;
    plan_llrs(plan, 4000, 1);
    llr_empty_rate = 5;
    llr_drop_rate  = 10;
    while (grid_expect.size() != 0 || job_done_pulses == 0 || llr_queue.size() != 0) begin
      @(posedge clk);
      if (cycle > TimeoutCycles * 4) begin
        fail("rate job timed out");
        break;
      end
    end
    grid_rate  = real'(grid_seen - RateSkip) / real'(grid_last_cycle - grid_first_cycle + 1);
    write_rate = real'(w_beats - WriteRateSkip) / real'(w_last_cycle - w_first_cycle + 1);
    $display(
        "%s: grid %0d REs in %0d cycles (%f per cycle), %0d W beats in %0d cycles (%f per cycle)",
        name, grid_seen - RateSkip, grid_last_cycle - grid_first_cycle + 1, grid_rate,
        w_beats - WriteRateSkip, w_last_cycle - w_first_cycle + 1, write_rate);
    if (grid_seen - RateSkip != int'(grid_last_cycle - grid_first_cycle + 1))
      fail($sformatf("grid rate %f below one RE position per cycle", grid_rate));
    if (w_beats - WriteRateSkip != int'(w_last_cycle - w_first_cycle + 1))
      fail($sformatf("write rate %f below one beat per cycle", write_rate));
    check_llr_images(1);
    wait_until_idle(name);
    pulse_flush();
    clear_llr_regions();
  endtask

  // Fetch time of one PT-RS symbol of 274 REs on four antennas (two ports, K = 2, their REs in
  // separate beats) at a fixed read round trip, while the data of two symbols streams. The grid
  // must keep one RE position per cycle meanwhile.
  task automatic measure_ptrs_fetch(int round_trip, string name);
    job_plan_t plan;
    gather_cmd_t g;
    longint unsigned setup_cycle;
    longint unsigned full_cycle;
    int start_reads;
    int waited;
    real grid_rate;
    bit rate_kept;
    plan = random_plan(1);
    plan.antennas_mask = 15;
    plan.prb_start = 0;
    plan.prb_count = 273;
    plan.layers_mask = 15;
    plan.layer_stream = '{0, 0, 1, 1};
    plan.ptrs = 1;
    plan.symbol_start = 0;
    plan.symbol_count = 14;
    plan.dmrs_mask = 1 << 2;
    for (int p = 0; p < 2; p++) begin
      plan.port_on[p] = 1;
      plan.port_layer[p] = 2 * p;
      plan.port_k[p] = 2;
      plan.port_l[p] = 1;
      plan.port_rb[p] = 0;
      plan.port_re[p] = 11 * p;
    end
    plan = ptrs_derive(plan);
    // only symbol 4 is fetched, so its fetch starts with the first data command
    plan.port_symbols[0] = 1 << 4;
    plan.port_symbols[1] = 1 << 4;
    latency_min = round_trip;
    latency_max = round_trip;
    @(posedge clk);
    job <= job_from_plan(plan);
    @(posedge clk);
    start_reads = ptrs_reads_seen;
    plan_ptrs_reads(plan);
    for (int l = 0; l < 2; l++) begin
      g = '{
          pass: PassData,
          symbol: symbol_t'(l),
          pair: 0,
          position: 0,
          last_of_pass: 0,
          last_of_job: 0
      };
      plan_gather(plan, g);
    end
    g = '{pass: PassPtrs, symbol: 4, pair: 0, position: 1, last_of_pass: 0, last_of_job: 0};
    plan_ptrs_command(plan, g);
    g = '{pass: PassData, symbol: 4, pair: 0, position: 1, last_of_pass: 1, last_of_job: 1};
    plan_gather(plan, g);
    plan_llrs(plan, 20, 1);
    grid_seen = 0;
    setup_cycle = 0;
    full_cycle = 0;
    waited = 0;
    while (grid_expect.size() != 0 || job_done_pulses == 0) begin
      @(posedge clk);
      // fetch states 1 (setup) and 3 (buffer full) of ckd_dma_ptrs
      if (setup_cycle == 0 && int'(u_dut.u_ptrs.state_q) == 1) setup_cycle = cycle;
      if (full_cycle == 0 && int'(u_dut.u_ptrs.state_q) == 3) begin
        full_cycle = cycle;
        // the rate over the data REs taken while the fetch ran
        grid_rate  = real'(grid_seen - RateSkip) / real'(grid_last_cycle - grid_first_cycle + 1);
        rate_kept  = (grid_seen - RateSkip == int'(grid_last_cycle - grid_first_cycle + 1));
      end
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: timed out, %0d REs left", name, grid_expect.size()));
        break;
      end
    end
    $display(
        "%s: %0d reads at a %0d-cycle round trip fetched in %0d cycles, grid %f REs per cycle meanwhile",
        name, ptrs_reads_seen - start_reads, round_trip, full_cycle - setup_cycle, grid_rate);
    if (ptrs_reads_seen - start_reads != 274 * 4)
      fail($sformatf(
           "%s: %0d pt-rs reads, expected %0d", name, ptrs_reads_seen - start_reads, 274 * 4));
    if (full_cycle == 0 || !rate_kept)
      fail($sformatf(
           "%s: grid rate %f below one RE position per cycle during the fetch", name, grid_rate));
    check_llr_images(1);
    wait_until_idle(name);
    pulse_flush();
    clear_llr_regions();
  endtask

  // reset in mid-traffic, the memory model with it, then traffic from the first cycle
  task automatic run_reset_mid_job(job_plan_t plan, int delay, string name, bit in_fetch = 0);
    desc_req_t d;
    int waited;
    @(posedge clk);
    job <= job_from_plan(plan);
    @(posedge clk);
    plan_gathers(plan, 3);
    plan_llrs(plan, 2000, 1);
    descriptor_and_records(2);
    wait_cycles(delay);
    // a PT-RS job is reset with PT-RS reads outstanding
    waited = 0;
    while (in_fetch && read_queue[ReadIdPtrs].size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        fail($sformatf("%s: no pt-rs read in flight before the reset", name));
        break;
      end
    end
    rst_n <= 1'b0;
    @(posedge clk);
    gather_queue.delete();
    llr_queue.delete();
    desc_queue.delete();
    record_queue.delete();
    grid_expect.delete();
    fill_expect.delete();
    ptrs_read_expect.delete();
    ptrs_owed.delete();
    desc_expect.delete();
    desc_addresses.delete();
    records_sent.delete();
    records_in_flight.delete();
    lane_known = '0;
    clear_llr_regions();
    wait_cycles(3);
    if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) fail("AXI valid in reset");
    if (!idle) fail("not idle in reset");
    d.addr = DescRegion + 256 * longint'($urandom_range(4000));
    // set up between edges, so the drivers act on the edge that releases the reset
    @(negedge clk);
    desc_queue.push_back(d);
    reset_releasing = 1;
    producer_valid_rate = 100;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_releasing = 0;
    producer_valid_rate = 80;
    if (!(desc_req_valid && desc_req_ready))
      fail($sformatf(
           "request in the first cycle after reset not taken: valid %0d ready %0d",
           desc_req_valid,
           desc_req_ready
           ));
    wait_until_idle(name);
    if (desc_expect.size() != 0) fail("descriptor after reset missing");
    $display("%s: reset after %0d cycles, first-cycle request served at cycle %0d", name, delay,
             cycle);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dma: seed %0d", seed);
    job = '0;
    for (int s = 0; s < MaxStreams; s++) begin
      llr_low[s]  = 0;
      llr_high[s] = 0;
    end
    #1 rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    // rate first, with no backpressure and fixed latency
    latency_min = 20;
    latency_max = 20;
    measure_rates("rate");
    measure_ptrs_fetch(64, "pt-rs fetch");
    measure_ptrs_fetch(20, "pt-rs fetch, short round trip");
    measure_ptrs_fetch(150, "pt-rs fetch, long round trip");

    // descriptor fetches and records under backpressure
    ar_ready_rate = 60;
    r_valid_rate = 70;
    aw_ready_rate = 60;
    w_ready_rate = 70;
    b_valid_rate = 60;
    latency_min = 1;
    latency_max = 60;
    consumer_ready_rate = 70;
    producer_valid_rate = 80;
    descriptor_and_records(6);
    wait_until_idle("descriptors");
    check_records();
    if (desc_expect.size() != 0) fail("descriptor beats missing");
    $display("descriptors and records: done at cycle %0d", cycle);

    // random jobs with traffic on every client
    for (int n = 0; n < 8; n++) begin
      job_plan_t plan;
      plan = random_plan(n % 2 == 0);
      if (n == 0) plan.antennas_mask = 1;
      if (n == 1) plan.antennas_mask = 15;
      descriptor_and_records(2);
      run_job(plan, $urandom_range(5, 2), $urandom_range(1500, 20), $sformatf("job %0d", n));
      check_records();
    end

    // sequence reads of DFT-s-OFDM jobs beside the grid
    for (int n = 0; n < 4; n++) begin
      job_plan_t plan;
      plan = dfts_plan(n % 2 == 0);
      if (n == 0) plan.pair = 0;
      if (n == 1) plan.pair = 1;
      run_job(plan, $urandom_range(6, 3), $urandom_range(600, 20), $sformatf("sequence %0d", n));
    end

    // sequences across 4 KB boundaries at every word offset
    for (int n = 0; n < 8; n++) begin
      job_plan_t plan;
      plan = dfts_plan(1);
      plan.prb_count = 270;
      plan.prb_start = 0;
      plan.seq_stride = 4096 + 4 * longint'($urandom_range(100));
      plan.seq_base = SeqRegion + 4096 * longint'($urandom_range(1000) + 1) -
          32 * longint'($urandom_range(20)) + 4 * longint'(n);
      run_job(plan, 3, 50, $sformatf("sequence across 4 KB, word offset %0d", n));
    end

    // every word offset within a beat, four antennas at a time
    for (int n = 0; n < 2; n++) begin
      job_plan_t plan;
      plan = random_plan(1);
      plan.antennas_mask = 15;
      for (int a = 0; a < MaxAntennas; a++) begin
        plan.grid_base[a] = GridRegion + longint'(a) * 64'h0100_0000 +
            32 * longint'($urandom_range(5000)) + 4 * longint'(4 * n + a);
      end
      run_job(plan, 3, 200, $sformatf("word offsets %0d to %0d", 4 * n, 4 * n + 3));
    end

    // a job with no llr bytes at all
    begin
      job_plan_t plan;
      plan = random_plan(1);
      plan.prb_count = 1;
      plan.prb_start = 272;
      run_job(plan, 2, 1, "single PRB at the carrier edge, one empty llr transfer");
    end

    // PT-RS jobs: K 2 and 4, offsets, one to four ports, one to four antennas at any word
    for (int n = 0; n < 8; n++) begin
      job_plan_t plan;
      plan = ptrs_plan(n % 2 == 0, n % 4 + 1);
      plan.antennas_mask = (n < 4) ? ((1 << (n + 1)) - 1) : $urandom_range(15, 1);
      for (int a = 0; a < MaxAntennas; a++) begin
        plan.grid_base[a] = GridRegion + longint'(a) * 64'h0100_0000 +
            32 * longint'($urandom_range(5000)) + 4 * longint'((n + 3 * a) % 8);
      end
      run_job(plan, 0, $urandom_range(800, 20), $sformatf("pt-rs %0d, %0d ports", n, n % 4 + 1));
    end

    // four ports on 273 PRBs: 548 REs in one symbol
    begin
      job_plan_t plan;
      plan = ptrs_plan(1, 4);
      plan.prb_start = 0;
      plan.prb_count = 273;
      for (int p = 0; p < MaxPtrsPorts; p++) begin
        plan.port_k[p]  = 2;
        plan.port_rb[p] = 0;
      end
      plan = ptrs_derive(plan);
      run_job(plan, 0, 300, "pt-rs, four ports on 273 PRBs");
    end

    // ports of two streams on one RE
    begin
      job_plan_t plan;
      plan = ptrs_plan(1, 2);
      plan.layers_mask = 15;
      plan.layer_stream = '{0, 1, 2, 2};
      foreach (plan.port_on[p]) plan.port_on[p] = 0;
      for (int p = 0; p < 2; p++) begin
        plan.port_on[p] = 1;
        plan.port_layer[p] = p;
        plan.port_k[p] = 2;
        plan.port_rb[p] = 1;
        plan.port_re[p] = 5;
      end
      plan = ptrs_derive(plan);
      run_job(plan, 0, 300, "pt-rs, ports of two streams on one RE");
    end

    // a PT-RS symbol without a PT-RS RE: one PRB, K = 2 and k_ref^RB = 1, which validation
    // refuses, so the unit must still end the symbol with its terminator
    begin
      job_plan_t plan;
      plan = ptrs_plan(1, 1);
      plan.prb_count = 1;
      plan.prb_start = $urandom_range(272);
      foreach (plan.port_on[p]) begin
        if (plan.port_on[p]) begin
          plan.port_k[p]  = 2;
          plan.port_rb[p] = 1;
        end
      end
      plan = ptrs_derive(plan);
      run_job(plan, 0, 30, "pt-rs symbol without a PT-RS RE");
    end

    // aborts inside a PT-RS fetch and inside its emission, each followed by a clean job
    for (int n = 0; n < 4; n++) begin
      job_plan_t plan;
      // a plan whose PT-RS symbols leave no fetch to abort is drawn again
      do plan = ptrs_plan(1, $urandom_range(4, 1)); while (ptrs_union(plan) == 0);
      plan.prb_count = 200 + $urandom_range(73);
      plan.prb_start = $urandom_range(273 - plan.prb_count);
      run_aborted_job(plan, $urandom_range(40, 5), $sformatf("pt-rs abort %0d", n), n % 2 == 1);
      plan = ptrs_plan(0, $urandom_range(4, 1));
      run_job(plan, 0, 300, $sformatf("pt-rs after abort %0d", n));
    end

    // aborts with bursts in flight, each followed by a clean job
    for (int n = 0; n < 5; n++) begin
      job_plan_t plan;
      plan = n < 3 ? random_plan(1) : dfts_plan(1);
      // sequences are read ahead of the grid, so their aborts come early
      run_aborted_job(plan, n < 3 ? $urandom_range(600, 30) : $urandom_range(40, 5), $sformatf(
                      "abort %0d", n));
      plan = random_plan(0);
      run_job(plan, 3, 500, $sformatf("after abort %0d", n));
    end

    // read beats held in the lane buffers at the end of their command, taken late or aborted
    run_held_beat(0, "held beat taken");
    run_held_beat(1, "held beat aborted");
    begin
      job_plan_t plan;
      plan = random_plan(0);
      run_job(plan, 3, 500, "after held beat abort");
    end

    // reset in mid-traffic, each followed by a clean job
    for (int n = 0; n < 2; n++) begin
      job_plan_t plan;
      plan = random_plan(1);
      run_reset_mid_job(plan, $urandom_range(800, 50), $sformatf("reset %0d", n));
      plan = random_plan(0);
      run_job(plan, 3, 500, $sformatf("after reset %0d", n));
    end

    // reset inside a PT-RS fetch, then a clean PT-RS job
    begin
      job_plan_t plan;
      do plan = ptrs_plan(1, 2); while (ptrs_union(plan) == 0);
      run_reset_mid_job(plan, $urandom_range(200, 20), "reset in a pt-rs fetch", 1);
      plan = ptrs_plan(0, 3);
      run_job(plan, 0, 300, "pt-rs after reset");
    end

    // error responses, each reported once
    begin
      job_plan_t plan;
      grid_error_rate  = 30;
      desc_error_rate  = 50;
      write_error_rate = 50;
      descriptor_and_records(12);
      plan = random_plan(1);
      // four layers of 256QAM give dozens of llr bursts to hit with errors
      plan.layers_mask = 15;
      for (int k = 0; k < MaxStreams; k++) plan.stream_qm[k] = 8;
      run_job(plan, 3, 800, "errors");
      check_records();
      seq_error_rate = 30;
      plan = dfts_plan(1);
      plan.prb_count = 270;
      plan.prb_start = $urandom_range(3);
      run_job(plan, 4, 200, "sequence read errors");
      ptrs_error_rate = 20;
      plan = ptrs_plan(1, 2);
      run_job(plan, 0, 200, "pt-rs read errors");
      ptrs_error_rate  = 0;
      seq_error_rate   = 0;
      grid_error_rate  = 0;
      desc_error_rate  = 0;
      write_error_rate = 0;
    end

    // stray responses on ids with nothing outstanding
    begin
      job_plan_t plan;
      stray_rate = 2;
      plan = random_plan(0);
      run_job(plan, 2, 300, "stray responses");
      stray_rate = 0;
      wait_until_idle("strays");
    end

    // a write response while nothing at all is outstanding
    wait_until_idle("quiet");
    force_b_valid <= 1'b1;
    @(posedge clk);
    force_b_valid <= 1'b0;
    wait_cycles(4);

    // pulse totals
    wait_cycles(10);
    if (read_error_pulses != grid_error_beats + seq_error_beats + ptrs_error_beats)
      fail($sformatf(
           "read_error pulses %0d, grid error beats %0d, sequence error beats %0d, pt-rs %0d",
           read_error_pulses,
           grid_error_beats,
           seq_error_beats,
           ptrs_error_beats
           ));
    if (write_error_pulses != llr_error_bursts)
      fail($sformatf(
           "write_error pulses %0d, llr error bursts %0d", write_error_pulses, llr_error_bursts));
    if (record_done_pulses != record_bursts)
      fail($sformatf("record_done pulses %0d, records %0d", record_done_pulses, record_bursts));
    if (record_error_pulses != record_error_bursts)
      fail($sformatf(
           "record_error pulses %0d, record errors %0d", record_error_pulses, record_error_bursts));
    if (unexpected_pulses != strays_sent)
      fail($sformatf("unexpected pulses %0d, strays %0d", unexpected_pulses, strays_sent));
    if (desc_expect.size() != 0) fail("descriptor beats missing");
    if (grid_error_beats == 0 || seq_error_beats == 0 || ptrs_error_beats == 0 ||
        llr_error_bursts == 0 ||
        record_error_bursts == 0 ||
        desc_error_beats == 0 || strays_sent == 0)
      fail($sformatf(
           "an error case was never exercised: grid %0d seq %0d pt-rs %0d llr %0d record %0d desc %0d stray %0d",
           grid_error_beats,
           seq_error_beats,
           ptrs_error_beats,
           llr_error_bursts,
           record_error_bursts,
           desc_error_beats,
           strays_sent
           ));
    $display(
        "pulses: read_error %0d, write_error %0d, record_done %0d, record_error %0d, unexpected %0d",
        read_error_pulses, write_error_pulses, record_done_pulses, record_error_pulses,
        unexpected_pulses);

    if (errors == 0) $display("PASS: tb_dma seed %0d", seed);
    else $display("FAIL: tb_dma seed %0d, %0d errors", seed, errors);
    $finish;
  end

endmodule
