module tb_ckd_cmd;
  import ckd_pkg::*;

  localparam int unsigned GateCloseCycles = 64;
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned CycleSlack = 4;
  localparam int unsigned SolveCloseCycles = 4;
  localparam logic [63:0] DringBase = 64'h0000_1234_0001_0000;
  localparam logic [63:0] CringBase = 64'h0000_0042_0800_0040;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  logic irq;
  job_t job;
  logic flush;
  logic dma_abort;
  dma_status_t dma_status;
  logic gather_valid;
  logic gather_ready;
  gather_cmd_t gather;
  logic pilot_valid;
  logic pilot_ready;
  gather_cmd_t pilot;
  logic desc_req_valid;
  logic desc_req_ready;
  desc_req_t desc_req;
  logic desc_beat_valid;
  logic desc_beat_ready;
  desc_beat_t desc_beat;
  logic record_valid;
  logic record_ready;
  record_req_t record;
  logic report_valid;
  logic report_ready;
  report_t report;
  logic est_done;
  logic solve_done;
  logic [NumUnits-1:0] unit_idle;
  logic [NumUnits-1:0] clk_en;

  ckd_cmd u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .lite_req_i       (lite_req),
      .lite_rsp_o       (lite_rsp),
      .irq_o            (irq),
      .job_o            (job),
      .flush_o          (flush),
      .dma_abort_o      (dma_abort),
      .dma_status_i     (dma_status),
      .gather_valid_o   (gather_valid),
      .gather_ready_i   (gather_ready),
      .gather_o         (gather),
      .pilot_cmd_valid_o(pilot_valid),
      .pilot_cmd_ready_i(pilot_ready),
      .pilot_cmd_o      (pilot),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_ready_o(desc_beat_ready),
      .desc_beat_i      (desc_beat),
      .record_valid_o   (record_valid),
      .record_ready_i   (record_ready),
      .record_o         (record),
      .report_valid_i   (report_valid),
      .report_ready_o   (report_ready),
      .report_i         (report),
      .est_done_i       (est_done),
      .solve_done_i     (solve_done),
      .unit_idle_i      (unit_idle),
      .clk_en_o         (clk_en)
  );

  int unsigned errors = 0;

  `define CHECK(cond, msg) \
    if (!(cond)) begin \
      errors++; \
      $display("ERROR %0d: %s (%s)", cycle, msg, `"cond`"); \
    end

  // firmware side
  logic aw_valid = 1'b0;
  logic [11:0] aw_addr;
  logic w_valid = 1'b0;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  logic b_ready = 1'b0;
  logic ar_valid = 1'b0;
  logic [11:0] ar_addr;
  logic r_ready = 1'b0;

  always_comb begin
    lite_req = '0;
    lite_req.aw_valid = aw_valid;
    lite_req.aw.addr = 32'(aw_addr);
    lite_req.w_valid = w_valid;
    lite_req.w.data = w_data;
    lite_req.w.strb = w_strb;
    lite_req.b_ready = b_ready;
    lite_req.ar_valid = ar_valid;
    lite_req.ar.addr = 32'(ar_addr);
    lite_req.r_ready = r_ready;
  end

  // order 0: AW and W together, 1: AW two cycles ahead, 2: W two cycles ahead
  task automatic write_full(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input int order, output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int step = 0;
    while (!(aw_done && w_done)) begin
      if (!aw_done && step >= ((order == 2) ? 2 : 0)) begin
        aw_valid <= 1'b1;
        aw_addr  <= addr;
      end
      if (!w_done && step >= ((order == 1) ? 2 : 0)) begin
        w_valid <= 1'b1;
        w_data  <= data;
        w_strb  <= strb;
      end
      @(posedge clk);
      if (aw_valid && lite_rsp.aw_ready) begin
        aw_done = 1;
        aw_valid <= 1'b0;
      end
      if (w_valid && lite_rsp.w_ready) begin
        w_done = 1;
        w_valid <= 1'b0;
      end
      step++;
    end
    b_ready <= 1'b1;
    do @(posedge clk); while (!(lite_rsp.b_valid && b_ready));
    resp = lite_rsp.b_resp;
    b_ready <= 1'b0;
  endtask

  task automatic read_full(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    ar_valid <= 1'b1;
    ar_addr  <= addr;
    do @(posedge clk); while (!(ar_valid && lite_rsp.ar_ready));
    ar_valid <= 1'b0;
    r_ready  <= 1'b1;
    do @(posedge clk); while (!(lite_rsp.r_valid && r_ready));
    data = lite_rsp.r_data;
    resp = lite_rsp.r_resp;
    r_ready <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_full(addr, data, 4'hF, int'($urandom_range(0, 2)), resp);
    `CHECK(resp == RespOkay, $sformatf("write 0x%03h refused", addr))
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] expected);
    logic [1:0] resp;
    write_full(addr, data, strb, int'($urandom_range(0, 2)), resp);
    `CHECK(resp == expected, $sformatf("write 0x%03h resp %0d, expected %0d", addr, resp, expected))
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_full(addr, data, resp);
    `CHECK(resp == RespOkay, $sformatf("read 0x%03h refused", addr))
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp = RespOkay);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_full(addr, data, resp);
    `CHECK(data == expected && resp == expected_resp,
           $sformatf("read 0x%03h = 0x%08h/%0d, expected 0x%08h/%0d", addr, data, resp, expected,
                     expected_resp))
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // job behaviour and memory
  typedef struct {
    int commit_delay;
    int read_error_delay;
    bit write_error;
    int drain_cycles;
    report_t report;
  } behaviour_t;

  behaviour_t behaviour[logic [31:0]];
  logic [BeatBits-1:0] memory[logic [63:0]];

  // expected records in ring order
  typedef struct {
    logic [31:0] tag;
    status_e status;
    error_e error;
    ring_index_t ring_index;
    logic [15:0] slot_seq;
    logic end_of_slot;
    logic [MaxStreams-1:0][31:0] llr_bytes;
    report_t report;
  } expect_t;

  expect_t expected[$];
  int unsigned records_seen = 0;
  int unsigned records_total = 0;
  int unsigned jobs_compared = 0;
  int unsigned cring_position = 0;
  int unsigned record_wait = 0;
  int record_extra_latency = 0;
  longint unsigned fetch_cycle[logic [63:0]];
  int unsigned flushes = 0;
  int unsigned drains = 0;

  // descriptor template: 1 layer, type 1, mapping type A with l0 = 2, 14 symbols
  function automatic desc_t valid_desc(input logic [31:0] tag, input logic [15:0] slot_seq,
                                       input int additional, input bit double_symbol,
                                       input int prbs, input bit bank);
    desc_t desc;
    desc = '0;
    desc.tag = tag;
    desc.slot_seq = slot_seq;
    desc.slot_number = 5'(tag % 20);
    desc.end_of_slot = tag[0];
    desc.irq = tag[1];
    desc.carrier_start = 12'd24;
    desc.prb_start = 9'd4;
    desc.prb_count = 9'(prbs);
    desc.symbol_start = 4'd0;
    desc.symbol_count = 4'd14;
    desc.additional_positions = 2'(additional);
    desc.double_symbol = double_symbol;
    desc.cdm_no_data = 2'd2;
    desc.dmrs_scale = 16'h4000;
    desc.num_layers = 3'd1;
    desc.num_antennas = 3'd2;
    desc.cov_group_log2 = 3'd1;
    desc.fir_bank = bank;
    desc.layer[0].qm = 4'd2;
    desc.layer[0].nid0 = 16'(tag);
    desc.grid_base[0] = 64'h0000_0100_0000_0004;
    desc.grid_base[1] = 64'h0000_0100_0100_0008;
    desc.symbol_stride = 32'd13104;
    desc.llr_base[0] = 64'h0000_0200_0000_0000;
    return desc;
  endfunction

  // the rule broken by each invalid kind and its code
  function automatic desc_t invalid_desc(input logic [31:0] tag, input logic [15:0] slot_seq,
                                         input int kind, output error_e code);
    desc_t desc;
    desc = valid_desc(tag, slot_seq, 0, 0, 8, 0);
    case (kind)
      0: begin
        desc.slot_number = 5'd20;
        code = ErrSlotNumber;
      end
      1: begin
        desc.prb_count = 9'd0;
        code = ErrPrbRange;
      end
      2: begin
        desc.num_layers = 3'd0;
        code = ErrLayersAntennas;
      end
      3: begin
        desc.layer[0].qm = 4'd3;
        code = ErrModulation;
      end
      default: begin
        desc.llr_base[0] = 64'h0000_0200_0000_0010;
        code = ErrLlrAlign;
      end
    endcase
    return desc;
  endfunction

  // DMRS symbols per TS 38.211 table 6.4.1.1.3-3/-4 for type A, duration 14, l0 = 2
  function automatic void positions_of(input desc_t desc, output int count, output int first[4]);
    first = '{default: 0};
    if (desc.double_symbol) begin
      count = desc.additional_positions == 0 ? 1 : 2;
      first[0] = 2;
      first[1] = 10;
    end else begin
      case (desc.additional_positions)
        0: begin
          count = 1;
          first[0] = 2;
        end
        1: begin
          count = 2;
          first[0] = 2;
          first[1] = 11;
        end
        2: begin
          count = 3;
          first[0] = 2;
          first[1] = 7;
          first[2] = 11;
        end
        default: begin
          count = 4;
          first[0] = 2;
          first[1] = 5;
          first[2] = 8;
          first[3] = 11;
        end
      endcase
    end
  endfunction

  // PT-RS symbols of an enabled port: not dmrs, and a multiple of L from the latest dmrs
  // symbol before, or from symbol 0 of the template's allocation
  function automatic void ptrs_symbols_of(input desc_t desc, input int port, output bit mask[14]);
    int count;
    int first[4];
    int width;
    bit is_dmrs[14];
    int reference;
    mask = '{default: 0};
    if (!desc.ptrs_port[port].enable) return;
    positions_of(desc, count, first);
    width   = desc.double_symbol ? 2 : 1;
    is_dmrs = '{default: 0};
    for (int p = 0; p < count; p++) begin
      for (int k = 0; k < width; k++) is_dmrs[first[p]+k] = 1;
    end
    reference = 0;
    for (int s = 0; s < 14; s++) begin
      if (is_dmrs[s]) begin
        reference = s;
      end else if ((s - reference) % int'(desc.ptrs_port[port].time_density) == 0) begin
        mask[s] = 1;
      end
    end
  endfunction

  // expected gather commands of a valid template job, and its PT-RS pilot commands
  function automatic void expected_commands(input desc_t desc, output gather_cmd_t commands[$],
                                            output int estimation_count,
                                            output gather_cmd_t ptrs_commands[$]);
    int count;
    int first[4];
    int width;
    bit is_dmrs[14];
    int data_symbols[$];
    int segment[14];
    bit ptrs_mask[MaxPtrsPorts][14];
    bit issued[14];
    gather_cmd_t command;
    commands = {};
    ptrs_commands = {};
    positions_of(desc, count, first);
    width   = desc.double_symbol ? 2 : 1;
    is_dmrs = '{default: 0};
    for (int p = 0; p < count; p++) begin
      for (int k = 0; k < width; k++) is_dmrs[first[p]+k] = 1;
    end
    for (int s = 0; s < 14; s++) if (!is_dmrs[s]) data_symbols.push_back(s);
    for (int pass = 0; pass < 2; pass++) begin
      for (int p = 0; p < count; p++) begin
        command = '0;
        command.pass = pass == 0 ? PassEst1 : PassEst2;
        command.symbol = 4'(first[p]);
        command.pair = desc.double_symbol;
        command.position = 2'(p);
        command.last_of_pass = (p == count - 1);
        command.last_of_job = (pass == 1) && (p == count - 1) && (data_symbols.size() == 0);
        commands.push_back(command);
      end
    end
    estimation_count = commands.size();
    foreach (data_symbols[i]) begin
      int best;
      int best_distance;
      best = 0;
      best_distance = 1000;
      for (int p = 0; p < count; p++) begin
        int distance;
        distance = 2 * data_symbols[i] - (2 * first[p] + width - 1);
        if (distance < 0) distance = -distance;
        if (distance < best_distance) begin
          best = p;
          best_distance = distance;
        end
      end
      segment[data_symbols[i]] = best;
    end
    for (int port = 0; port < MaxPtrsPorts; port++) begin
      ptrs_symbols_of(desc, port, ptrs_mask[port]);
    end
    issued = '{default: 0};
    foreach (data_symbols[i]) begin
      int best;
      int need;
      best = segment[data_symbols[i]];
      // PT-RS commands up to the latest, over the ports, of each port's first PT-RS symbol at
      // or after this one in its segment
      need = -1;
      for (int port = 0; port < MaxPtrsPorts; port++) begin
        for (int t = data_symbols[i]; t < 14; t++) begin
          if (ptrs_mask[port][t] && segment[t] == best) begin
            if (t > need) need = t;
            break;
          end
        end
      end
      for (int t = 0; t <= need; t++) begin
        bit any_port;
        any_port = 0;
        for (int port = 0; port < MaxPtrsPorts; port++) any_port |= ptrs_mask[port][t];
        if (any_port && !issued[t]) begin
          issued[t] = 1;
          command = '0;
          command.pass = PassPtrs;
          command.symbol = 4'(t);
          command.position = 2'(segment[t]);
          commands.push_back(command);
          ptrs_commands.push_back(command);
        end
      end
      command = '0;
      command.pass = PassData;
      command.symbol = 4'(data_symbols[i]);
      command.position = 2'(best);
      command.last_of_pass = (i == data_symbols.size() - 1);
      command.last_of_job = command.last_of_pass;
      commands.push_back(command);
    end
  endfunction

  // data REs of a stream, without the PT-RS REs of its own ports, times its layers' bits
  function automatic logic [31:0] expected_bytes(input desc_t desc, input int stream = 0);
    int count;
    int first[4];
    int width;
    int res;
    int bits;
    bit ptrs_mask[14];
    positions_of(desc, count, first);
    width = desc.double_symbol ? 2 : 1;
    res   = (14 - count * width) * 12 * int'(desc.prb_count);
    for (int port = 0; port < MaxPtrsPorts; port++) begin
      if (desc.ptrs_port[port].enable &&
          int'(desc.layer[desc.ptrs_port[port].layer].stream) == stream) begin
        ptrs_symbols_of(desc, port, ptrs_mask);
        foreach (ptrs_mask[s]) begin
          for (
              int n = int'(desc.ptrs_port[port].rb_offset);
              n < int'(desc.prb_count);
              n += int'(desc.ptrs_port[port].freq_density)
          ) begin
            res -= int'(ptrs_mask[s]);
          end
        end
      end
    end
    bits = 0;
    for (int layer = 0; layer < int'(desc.num_layers); layer++) begin
      if (int'(desc.layer[layer].stream) == stream) bits += int'(desc.layer[layer].qm);
    end
    return 32'(res * bits);
  endfunction

  function automatic report_t random_report();
    report_t value;
    for (int unsigned word = 0; word < $bits(report_t) / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  // firmware view of the descriptor ring
  int unsigned dring_log2 = 4;
  int unsigned dring_prod = 0;
  int unsigned cring_log2 = 4;
  int unsigned cring_cons = 0;
  int unsigned ring_of_tag[logic [31:0]];
  desc_t desc_of_tag[logic [31:0]];

  task automatic place(input desc_t desc, input int commit_delay = 40,
                       input int read_error_delay = -1, input bit write_error = 0);
    logic [63:0] address;
    behaviour_t job_behaviour;
    address = DringBase + 64'(dring_prod) * 256;
    for (int beat = 0; beat < DescBeats; beat++) begin
      memory[(address>>5)+64'(beat)] = desc[beat*BeatBits+:BeatBits];
    end
    job_behaviour.commit_delay = commit_delay;
    job_behaviour.read_error_delay = read_error_delay;
    job_behaviour.write_error = write_error;
    job_behaviour.drain_cycles = 12;
    job_behaviour.report = random_report();
    behaviour[desc.tag] = job_behaviour;
    ring_of_tag[desc.tag] = dring_prod;
    desc_of_tag[desc.tag] = desc;
    dring_prod = (dring_prod + 1) % (1 << dring_log2);
  endtask

  function automatic expect_t expect_of(input desc_t desc, input status_e status,
                                        input error_e code = ErrNone);
    expect_t entry;
    entry.tag = desc.tag;
    entry.status = status;
    entry.error = status == StatusInvalid ? code : ErrNone;
    entry.ring_index = 16'(ring_of_tag[desc.tag]);
    entry.slot_seq = desc.slot_seq;
    entry.end_of_slot = desc.end_of_slot;
    entry.llr_bytes = '0;
    entry.report = '0;
    if (status == StatusOk) begin
      for (int stream = 0; stream < MaxStreams; stream++) begin
        entry.llr_bytes[stream] = expected_bytes(desc, stream);
      end
      for (int layer = 0; layer < int'(desc.num_layers); layer++) begin
        entry.report.layer[layer] = behaviour[desc.tag].report.layer[layer];
      end
    end
    return entry;
  endfunction

  task automatic submit();
    write_reg(RegDringProd, 32'(dring_prod));
  endtask

  // ckd_dma stand-in
  typedef struct {
    logic [63:0] address;
    longint unsigned ready_at;
  } read_t;

  read_t reads[$];
  int beat_index = 0;
  logic [63:0] desc_error_address = '1;
  int desc_error_beat = 0;
  bit record_error_armed = 0;
  bit record_pending = 0;
  longint unsigned record_at = 0;
  logic [63:0] record_address;
  bit record_fails = 0;
  int ready_percent = 70;
  bit fetch_race = 0;
  bit error_scheduled = 0;
  // a descriptor fetch of this address is held until the address is cleared
  logic [63:0] hold_address = '1;
  bit hold_seen = 0;

  bit job_running = 0;
  bit job_committing = 0;
  int commit_count = 0;
  int job_age = 0;
  int drain_left = 0;
  bit report_sent = 0;
  bit write_error_pending = 0;
  bit commit_on_abort = 0;
  bit read_error_on_abort = 0;
  bit hold_commit = 0;
  bit unexpected_pulse = 0;
  behaviour_t running;
  gather_cmd_t gathers[$];
  gather_cmd_t pilots[$];
  bit units_busy = 0;
  bit solvers_idle = 0;
  bit estimated = 0;
  int dmrs_busy = 0;
  bit tdec_clocked_dfts = 0;
  bit tdec_clocked_cp = 0;
  int unsigned dmrs_enabled_in_job = 0;
  int unsigned job_cycles_in_run = 0;

  logic job_done_q;
  logic read_error_q;
  logic write_error_q;
  logic record_done_q;
  logic record_error_q;

  always_comb begin
    dma_status = '0;
    dma_status.job_done = job_done_q || (commit_on_abort && u_dut.abort_valid);
    dma_status.read_error = read_error_q || (read_error_on_abort && u_dut.abort_valid);
    dma_status.write_error = write_error_q;
    dma_status.record_done = record_done_q;
    dma_status.record_error = record_error_q;
    dma_status.unexpected_response = unexpected_pulse;
    dma_status.idle = (reads.size() == 0) && !desc_beat_valid && !record_pending && !job_running &&
        (drain_left == 0);
  end

  always_comb begin
    unit_idle = '1;
    unit_idle[UnitCmd] = 1'b0;
    if (units_busy) begin
      unit_idle[NumUnits-1:UnitLs] = '0;
      unit_idle[UnitTdec] = 1'b1;
    end
    unit_idle[UnitDmrs] = (dmrs_busy == 0);
    if (solvers_idle) begin
      unit_idle[UnitTint] = 1'b1;
      unit_idle[UnitCov]  = 1'b1;
      unit_idle[UnitWgt]  = 1'b1;
    end
    // ckd_wgt has nothing to do before the last channel estimate
    if (!estimated) unit_idle[UnitWgt] = 1'b1;
  end

  function automatic bit chance();
    return $urandom_range(0, 99) < ready_percent;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_req_ready <= 1'b0;
      desc_beat_valid <= 1'b0;
      record_ready <= 1'b0;
      gather_ready <= 1'b0;
      pilot_ready <= 1'b0;
      report_valid <= 1'b0;
      job_done_q <= 1'b0;
      read_error_q <= 1'b0;
      write_error_q <= 1'b0;
      record_done_q <= 1'b0;
      record_error_q <= 1'b0;
      reads.delete();
      beat_index = 0;
      record_pending = 0;
      job_running = 0;
      job_committing = 0;
      drain_left = 0;
      units_busy = 0;
      dmrs_busy = 0;
    end else begin
      desc_req_ready <= chance();
      record_ready <= chance();
      gather_ready <= chance();
      pilot_ready <= chance();
      job_done_q <= 1'b0;
      read_error_q <= 1'b0;
      write_error_q <= 1'b0;
      record_done_q <= 1'b0;
      record_error_q <= 1'b0;

      // descriptor reads
      if (desc_req_valid && desc_req_ready) begin
        read_t read;
        `CHECK(desc_req.addr[7:0] == 0, "descriptor address not 256-byte aligned")
        `CHECK(clk_en[UnitDma], "descriptor request while ckd_dma is gated")
        read.address  = desc_req.addr;
        read.ready_at = cycle + 64'($urandom_range(3, 12));
        reads.push_back(read);
        if (desc_req.addr == hold_address) begin
          hold_seen = 1;
        end
      end
      if (desc_beat_valid && desc_beat_ready) begin
        beat_index++;
        if (beat_index == DescBeats) begin
          beat_index = 0;
          void'(reads.pop_front());
        end
      end
      if ((!desc_beat_valid || desc_beat_ready) && reads.size() != 0 &&
          reads[0].ready_at <= cycle && reads[0].address != hold_address) begin
        logic [63:0] word;
        word = (reads[0].address >> 5) + 64'(beat_index);
        desc_beat_valid <= 1'b1;
        desc_beat.data  <= memory.exists(word) ? memory[word] : '0;
        desc_beat.last  <= (beat_index == DescBeats - 1);
        error_scheduled = (reads[0].address == desc_error_address) &&
            (beat_index == desc_error_beat);
        desc_beat.error <= error_scheduled;
      end else if (desc_beat_ready) begin
        desc_beat_valid <= 1'b0;
      end
      // race mode: a waiting fetch is taken only with no read in flight or with the error beat
      if (fetch_race) begin
        desc_req_ready <= (reads.size() == 0) || error_scheduled;
      end
      error_scheduled = 0;

      // record writes
      if (record_valid && !record_ready) begin
        record_wait++;
      end
      if (record_valid && record_ready) begin
        `CHECK(!record_pending, "second record before the first response")
        `CHECK(clk_en[UnitDma], "record request while ckd_dma is gated")
        `CHECK(!job_running && drain_left == 0, "record before every write response")
        record_pending = 1;
        record_at = cycle + 64'($urandom_range(2, 10)) + 64'(record_extra_latency);
        record_address = record.addr;
        record_fails = record_error_armed;
        record_error_armed = 0;
        check_record(record);
        record_wait = 0;
      end
      if (record_pending && record_at <= cycle) begin
        record_pending = 0;
        if (record_fails) begin
          // ckd_dma may flag the response as done as well as failed
          record_error_q <= 1'b1;
          record_done_q  <= 1'($urandom_range(0, 1));
        end else begin
          record_done_q <= 1'b1;
        end
      end

      // gathers and pilots
      if (gather_valid && gather_ready) begin
        `CHECK(clk_en[UnitDma], "gather while ckd_dma is gated")
        if (!job_running) begin
          job_running = 1;
          units_busy = 1;
          job_age = 0;
          report_sent = 0;
          running = behaviour[job.tag];
          write_error_pending = running.write_error;
        end
        gathers.push_back(gather);
        if (gather.last_of_job) begin
          job_committing = 1;
          commit_count   = running.commit_delay;
        end
      end
      if (dmrs_busy > 0) begin
        dmrs_busy--;
      end
      if (pilot_valid && pilot_ready) begin
        // a PT-RS command keeps ckd_dmrs busy for a short while only, so its gate can close
        // between two of them
        dmrs_busy = (pilot.pass == PassPtrs) ? $urandom_range(1, 6) : 20;
        `CHECK(clk_en[UnitDmrs], "pilot command while ckd_dmrs is gated")
        `CHECK(pilot.pass != PassData, "pilot command for a data symbol")
        pilots.push_back(pilot);
      end

      // job progress, commit and report
      if (job_running) begin
        job_age++;
        if (job_age == running.read_error_delay) begin
          read_error_q <= 1'b1;
        end
        if (job_committing && commit_count > 0) begin
          commit_count--;
        end else if (job_committing && !report_sent && !report_valid) begin
          report_valid <= 1'b1;
          report <= running.report;
        end
        if (report_valid && report_ready) begin
          report_valid <= 1'b0;
          report_sent = 1;
          if (write_error_pending) begin
            write_error_q <= 1'b1;
            write_error_pending = 0;
          end
        end else if (report_sent && !write_error_q && !hold_commit && !job_done_q && !dma_abort)
        begin
          job_done_q <= 1'b1;
        end
      end
      if (dma_status.job_done) begin
        `CHECK(job_running, $sformatf("commit with no job running, job %0d state %0d", job.tag,
                                      u_dut.u_seq.state_q))
        job_running = 0;
        job_committing = 0;
      end

      // abort drain
      if (dma_abort) begin
        if (job_running || report_valid) begin
          job_running = 0;
          job_committing = 0;
          report_valid <= 1'b0;
          drain_left = running.drain_cycles;
        end else if (drain_left > 0) begin
          drain_left--;
        end
      end else begin
        drain_left = 0;
      end

      if (units_busy) begin
        if (job.dfts) tdec_clocked_dfts |= clk_en[UnitTdec];
        else tdec_clocked_cp |= clk_en[UnitTdec];
        job_cycles_in_run++;
        if (clk_en[UnitDmrs]) dmrs_enabled_in_job++;
      end
      if (flush) begin
        `CHECK(clk_en[UnitDmrs] && clk_en[UnitLs] && clk_en[UnitLlr], "unit gated during flush")
        units_busy = 0;
        dmrs_busy  = 0;
        flushes++;
        check_commands();
      end
    end
  end

  // channel and weight stream stand-in
  int est_done_in = -1;
  int solve_done_in = -1;
  int solvers_idle_in = -1;
  int unsigned solved_cycles = 0;
  int unsigned solved_windows = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_done   <= 1'b0;
      solve_done <= 1'b0;
      est_done_in = -1;
      solve_done_in = -1;
      solvers_idle_in = -1;
      solvers_idle = 0;
      solved_cycles = 0;
      estimated = 0;
    end else begin
      est_done   <= 1'b0;
      solve_done <= 1'b0;

      if (est_done) estimated = 1;

      // solve gates closed until the job ends
      if (flush || dma_abort) begin
        estimated = 0;
        est_done_in = -1;
        solve_done_in = -1;
        solvers_idle_in = -1;
        solvers_idle = 0;
        solved_cycles = 0;
      end else if (solvers_idle) begin
        if (solved_cycles >= SolveCloseCycles) begin
          `CHECK(clk_en[UnitWgt:UnitTint] == '0,
                 $sformatf("ckd_wgt, ckd_cov or ckd_tint clocked after the last solve: %b", clk_en))
        end
        if (solved_cycles == SolveCloseCycles) solved_windows++;
        solved_cycles++;
      end

      // last_of_est transfer, then the last segment header
      if (est_done_in == 0) begin
        est_done <= 1'b1;
        solve_done_in = $urandom_range(4, 30);
      end
      if (solve_done_in == 0) begin
        solve_done <= 1'b1;
        solvers_idle_in = $urandom_range(0, 8);
      end
      if (solvers_idle_in == 0) solvers_idle = 1;
      if (est_done_in >= 0) est_done_in--;
      if (solve_done_in >= 0) solve_done_in--;
      if (solvers_idle_in >= 0) solvers_idle_in--;
      if (gather_valid && gather_ready && gather.pass == PassEst2 && gather.last_of_pass) begin
        est_done_in = $urandom_range(2, 20);
      end
    end
  end

  // every flush ends a job that issued commands; only a complete job is compared in full
  gather_cmd_t last_commands[$];
  gather_cmd_t last_ptrs_commands[$];
  int last_estimation;
  int unsigned ptrs_jobs_compared = 0;

  function automatic void check_commands();
    desc_t desc;
    bit complete;
    if (!desc_of_tag.exists(job.tag)) begin
      `CHECK(0, "flush for an unknown job")
      return;
    end
    desc = desc_of_tag[job.tag];
    expected_commands(desc, last_commands, last_estimation, last_ptrs_commands);
    complete = (gathers.size() != 0) && gathers[gathers.size()-1].last_of_job;
    if (complete) begin
      jobs_compared++;
      `CHECK(gathers.size() == last_commands.size(),
             $sformatf("job %0d: %0d gathers, expected %0d", job.tag, gathers.size(),
                       last_commands.size()))
    end
    `CHECK(gathers.size() <= last_commands.size(), "more gathers than the job has")
    foreach (gathers[i]) begin
      if (i < last_commands.size()) begin
        `CHECK(gathers[i] == last_commands[i], $sformatf("job %0d gather %0d: %p, expected %p",
                                                         job.tag, i, gathers[i], last_commands[i]))
      end
    end
    if (complete) begin
      `CHECK(pilots.size() == last_estimation + last_ptrs_commands.size(),
             $sformatf("job %0d: %0d pilot commands, expected %0d", job.tag, pilots.size(),
                       last_estimation + last_ptrs_commands.size()))
      if (last_ptrs_commands.size() != 0) ptrs_jobs_compared++;
    end
    `CHECK(pilots.size() <= last_estimation + last_ptrs_commands.size(),
           "more pilot commands than the job has")
    foreach (pilots[i]) begin
      if (i < last_estimation) begin
        `CHECK(pilots[i] == last_commands[i], $sformatf("job %0d pilot command %0d", job.tag, i))
      end else if (i < last_estimation + last_ptrs_commands.size()) begin
        `CHECK(pilots[i] == last_ptrs_commands[i-last_estimation],
               $sformatf("job %0d PT-RS pilot command %0d: %p, expected %p", job.tag, i, pilots[i],
                         last_ptrs_commands[i-last_estimation]))
      end
    end
    gathers.delete();
    pilots.delete();
  endfunction

  function automatic void check_record(input record_req_t request);
    record_t value;
    expect_t entry;
    value = request.data;
    if (expected.size() == 0) begin
      `CHECK(0, $sformatf("unexpected record, tag %0d", value.tag))
      return;
    end
    entry = expected.pop_front();
    records_seen++;
    records_total++;
    `CHECK(request.addr == CringBase + 64'(cring_position) * 64, $sformatf(
           "record address 0x%0h", request.addr))
    `CHECK(value.tag == entry.tag, $sformatf("record tag %0d, expected %0d", value.tag, entry.tag))
    `CHECK(value.status == entry.status, $sformatf(
           "tag %0d status %0d, expected %0d", value.tag, value.status, entry.status))
    `CHECK(value.error == entry.error, $sformatf(
           "tag %0d error %0d, expected %0d", value.tag, value.error, entry.error))
    `CHECK(value.ring_index == entry.ring_index, $sformatf(
           "tag %0d ring index %0d", value.tag, value.ring_index))
    `CHECK(value.slot_seq == entry.slot_seq && value.end_of_slot == entry.end_of_slot,
           "record slot fields")
    `CHECK(value.llr_bytes == entry.llr_bytes, $sformatf(
           "tag %0d llr bytes %0d, expected %0d", value.tag, value.llr_bytes[0], entry.llr_bytes[0]
           ))
    `CHECK(value.report == entry.report, $sformatf("tag %0d report", value.tag))
    if (fetch_cycle.exists(64'(entry.ring_index))) begin
      longint unsigned measured;
      measured = (cycle - longint'(record_wait)) - fetch_cycle[64'(entry.ring_index)];
      `CHECK(
          value.job_cycles + CycleSlack >= measured && value.job_cycles <= measured + CycleSlack,
          $sformatf("tag %0d job cycles %0d, measured %0d", value.tag, value.job_cycles, measured))
    end
  endfunction

  // completion ring position the bench expects next, advanced on record_done
  always @(posedge clk) begin
    if (rst_n && record_done_q && !record_error_q) begin
      cring_position <= (cring_position + 1) % (1 << cring_log2);
    end
  end

  // fetch issue cycle per ring index and record request cycle, for job_cycles
  bit request_seen = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_req_valid && !request_seen) begin
        fetch_cycle[(desc_req.addr-DringBase)>>8] = cycle;
        request_seen = 1;
      end
      if (desc_req_valid && desc_req_ready) begin
        request_seen = 0;
      end
    end else begin
      request_seen = 0;
    end
  end

  // ckd_dmrs gate of a CP-OFDM job: open while estimation pilots are outstanding or a pilot
  // command is offered, from the first PT-RS pilot command taken to the last, and while the
  // unit is busy; closed otherwise
  int pilot_totals[logic [31:0]][2];
  int unsigned dmrs_gate_checks = 0;
  int unsigned dmrs_gate_closed = 0;
  int unsigned dmrs_gate_between = 0;

  always @(negedge clk) begin
    if (rst_n && u_dut.u_seq.run_window && !flush && !job.dfts && desc_of_tag.exists(job.tag)) begin
      gather_cmd_t commands[$];
      gather_cmd_t ptrs_commands[$];
      int estimation;
      int ptrs_taken;
      bit open;
      if (!pilot_totals.exists(job.tag)) begin
        expected_commands(desc_of_tag[job.tag], commands, estimation, ptrs_commands);
        pilot_totals[job.tag] = '{estimation, ptrs_commands.size()};
      end
      ptrs_taken = pilots.size() - pilot_totals[job.tag][0];
      open = pilot_valid || (ptrs_taken < 0) ||
          (ptrs_taken > 0 && ptrs_taken < pilot_totals[job.tag][1]) || (dmrs_busy > 0);
      `CHECK(clk_en[UnitDmrs] == open,
             $sformatf("job %0d: ckd_dmrs gate %0d with %0d of %0d+%0d pilot commands taken",
                       job.tag, clk_en[UnitDmrs], pilots.size(), pilot_totals[job.tag][0],
                       pilot_totals[job.tag][1]))
      dmrs_gate_checks++;
      if (!open && ptrs_taken == 0 && pilot_totals[job.tag][1] != 0) dmrs_gate_closed++;
      if (open && !pilot_valid && dmrs_busy == 0 && ptrs_taken > 0) dmrs_gate_between++;
    end
  end

  // port rules checked every cycle
  int unsigned dma_enabled = 0;
  int unsigned dma_base = 0;
  int unsigned gate_open_idle = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (clk_en[UnitDma]) dma_enabled++;
      for (int unit = 1; unit < NumUnits; unit++) begin
        if (!unit_idle[unit] && unit != UnitDma) begin
          `CHECK(clk_en[unit], $sformatf("unit %0d busy while gated", unit))
        end
      end
      `CHECK(clk_en[UnitCmd], "ckd_cmd gated")
      if (dma_abort) drains++;
    end
  end

  // scenario helpers
  task automatic reset_block();
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    expected.delete();
    records_seen = 0;
    records_target = 0;
    cring_position = 0;
    dring_prod = 0;
    cring_cons = 0;
    fetch_cycle.delete();
    gathers.delete();
    pilots.delete();
  endtask

  task automatic configure(input int dlog2, input int clog2);
    dring_log2 = dlog2;
    cring_log2 = clog2;
    dring_prod = 0;
    cring_cons = 0;
    cring_position = 0;
    write_reg(RegDringBaseLo, DringBase[31:0]);
    write_reg(RegDringBaseHi, DringBase[63:32]);
    write_reg(RegDringLog2, 32'(dlog2));
    write_reg(RegCringBaseLo, CringBase[31:0]);
    write_reg(RegCringBaseHi, CringBase[63:32]);
    write_reg(RegCringLog2, 32'(clog2));
    write_reg(RegIrqEnable, 32'hF);
    write_reg(RegCtrl, 32'h1);
  endtask

  // firmware consumes records as they come
  int unsigned records_target = 0;

  task automatic drain_records(input int count, input int limit = 3000);
    logic [31:0] prod;
    records_target += count;
    for (int step = 0; step < limit && records_seen < records_target; step++) begin
      wait_cycles(8);
      read_reg(RegCringProd, prod);
      if (prod != 32'(cring_cons)) begin
        cring_cons = int'(prod);
        write_reg(RegCringCons, prod);
      end
    end
    wait_cycles(20);
    `CHECK(records_seen == records_target, $sformatf("%0d records, expected %0d", records_seen,
                                                     records_target))
  endtask

  task automatic wait_idle(input int limit = 5000);
    logic [31:0] status;
    for (int step = 0; step < limit; step++) begin
      read_reg(RegStatus, status);
      if (status[StatusIdleBit]) return;
    end
    `CHECK(0, "block never idle")
  endtask

  task automatic check_gates_close();
    int open_cycles;
    open_cycles = 0;
    while (clk_en[NumUnits-1:UnitDma] != '0 && open_cycles <= GateCloseCycles) begin
      @(posedge clk);
      open_cycles++;
    end
    `CHECK(open_cycles <= GateCloseCycles, $sformatf("gates still open: %b", clk_en))
  endtask

  // scenarios
  task automatic test_reset_values();
    logic [ 1:0] resp;
    logic [31:0] data;
    $display("-- reset values and an access in the first cycle after reset");
    rst_n <= 1'b0;
    expected.delete();
    records_seen   = 0;
    records_target = 0;
    cring_position = 0;
    gathers.delete();
    pilots.delete();
    ar_valid <= 1'b1;
    ar_addr  <= RegId;
    aw_valid <= 1'b1;
    aw_addr  <= RegSlotReady;
    w_valid  <= 1'b1;
    w_data   <= 32'h1234;
    w_strb   <= 4'hF;
    wait_cycles(3);
    `CHECK(!lite_rsp.ar_ready && !lite_rsp.aw_ready && !lite_rsp.w_ready, "ready during reset")
    `CHECK(!desc_req_valid && !record_valid, "valid during reset")
    rst_n   <= 1'b1;
    r_ready <= 1'b1;
    b_ready <= 1'b1;
    begin
      bit r_done;
      bit b_done;
      r_done = 0;
      b_done = 0;
      while (!(r_done && b_done)) begin
        @(posedge clk);
        if (ar_valid && lite_rsp.ar_ready) ar_valid <= 1'b0;
        if (aw_valid && lite_rsp.aw_ready) aw_valid <= 1'b0;
        if (w_valid && lite_rsp.w_ready) w_valid <= 1'b0;
        if (lite_rsp.r_valid && r_ready) begin
          `CHECK(lite_rsp.r_data == IdValue && lite_rsp.r_resp == RespOkay,
                 "ID in the first access")
          r_ready <= 1'b0;
          r_done = 1;
        end
        if (lite_rsp.b_valid && b_ready) begin
          `CHECK(lite_rsp.b_resp == RespOkay, "write in the first access")
          b_ready <= 1'b0;
          b_done = 1;
        end
      end
    end
    read_expect(RegSlotReady, 32'h1234);
    write_reg(RegSlotReady, 0);

    read_expect(RegId, IdValue);
    read_expect(RegCtrl, 0);
    read_expect(RegStatus, 32'h1);
    read_expect(RegIrqStatus, 0);
    read_expect(RegIrqEnable, 0);
    read_expect(RegAbort, 0);
    read_expect(RegDringBaseLo, 0);
    read_expect(RegDringBaseHi, 0);
    read_expect(RegDringLog2, 0);
    read_expect(RegDringProd, 0);
    read_expect(RegDringCons, 0);
    read_expect(RegCringBaseLo, 0);
    read_expect(RegCringBaseHi, 0);
    read_expect(RegCringLog2, 0);
    read_expect(RegCringProd, 0);
    read_expect(RegCringCons, 0);
    read_expect(RegCounterCtrl, 0);
    read_expect(RegCoefBase, 0);
    read_expect(12'h7FC, 0);
    `CHECK(!irq, "interrupt after reset")
    `CHECK(clk_en[NumUnits-1:UnitDma] == '0, "gate open after reset")
    read_full(RegCounterBase, data, resp);
    `CHECK(resp == RespOkay && data > 0 && data < 400, $sformatf("cmd counter %0d", data))
    read_expect(RegCounterBase + 4, 0);
  endtask

  task automatic test_access_rules();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("-- register access rules");
    write_expect(RegSlotReady, 32'hFFFF_ABCD, 4'h7, RespSlvErr);
    read_expect(RegSlotReady, 0);
    write_expect(RegSlotReady, 32'hFFFF_ABCD, 4'hF, RespOkay);
    read_expect(RegSlotReady, 32'hABCD);
    write_expect(12'h034, 1, 4'hF, RespSlvErr);
    read_expect(12'h034, 0, RespSlvErr);
    read_expect(12'h0EC, 0, RespSlvErr);
    read_expect(12'h800, 0, RespSlvErr);
    write_expect(RegId, 0, 4'hF, RespSlvErr);
    write_expect(RegDringCons, 1, 4'hF, RespSlvErr);
    write_expect(RegCringProd, 1, 4'hF, RespSlvErr);
    write_expect(RegCounterBase, 1, 4'hF, RespSlvErr);
    read_expect(RegId, IdValue);

    // base low bits, log2 and index masking
    write_expect(RegDringBaseLo, 32'hFFFF_FFFF, 4'hF, RespOkay);
    read_expect(RegDringBaseLo, 32'hFFFF_FF00);
    write_expect(RegCringBaseLo, 32'hFFFF_FFFF, 4'hF, RespOkay);
    read_expect(RegCringBaseLo, 32'hFFFF_FFC0);
    write_expect(RegDringLog2, 32'hFFFF_FFF3, 4'hF, RespOkay);
    read_expect(RegDringLog2, 3);
    write_expect(RegDringProd, 32'hFFFF_FFFF, 4'hF, RespOkay);
    read_expect(RegDringProd, 7);
    write_expect(RegDringLog2, 5, 4'hF, RespOkay);
    read_expect(RegDringProd, 0);
    write_expect(RegCringLog2, 2, 4'hF, RespOkay);
    write_expect(RegCringCons, 32'h1234_5677, 4'hF, RespOkay);
    read_expect(RegCringCons, 3);
    write_expect(RegCringLog2, 2, 4'hF, RespOkay);
    read_expect(RegCringCons, 0);

    // ring configuration only while disabled
    write_reg(RegCtrl, 1);
    read_expect(RegCtrl, 1);
    write_expect(RegDringBaseLo, 0, 4'hF, RespSlvErr);
    write_expect(RegDringLog2, 2, 4'hF, RespSlvErr);
    write_expect(RegCringBaseHi, 5, 4'hF, RespSlvErr);
    read_expect(RegDringLog2, 5);
    write_reg(RegCtrl, 0);

    // coefficient words
    write_expect(RegCoefBase + 12'h21C, 32'h1234, 4'hF, RespOkay);
    read_expect(RegCoefBase + 12'h21C, 0);
    write_expect(RegCoefBase + 12'h218, 32'hFFFF_8001, 4'hF, RespOkay);
    read_expect(RegCoefBase + 12'h218, 32'h8001);
    write_expect(RegCoefBase + 12'h218, 32'h0, 4'h3, RespSlvErr);
    read_expect(RegCoefBase + 12'h218, 32'h8001);

    // W1C on IRQ_STATUS with nothing set, write-only registers read zero
    write_reg(RegIrqStatus, 32'hF);
    read_expect(RegIrqStatus, 0);
    read_expect(RegCounterCtrl, 0);

    // a read and a write of one register in the same cycle: the read sees the old value
    fork
      write_reg(RegIrqEnable, 32'h5);
      begin
        read_full(RegIrqEnable, data, resp);
      end
    join
    `CHECK(data == 0 || data == 5, "concurrent read value")
    aw_valid <= 1'b1;
    aw_addr  <= RegSlotReady;
    w_valid  <= 1'b1;
    w_data   <= 32'h0000_0777;
    w_strb   <= 4'hF;
    @(posedge clk);
    aw_valid <= 1'b0;
    w_valid  <= 1'b0;
    // the read is accepted in the cycle after AW and W are taken, where the write could execute
    ar_valid <= 1'b1;
    ar_addr  <= RegSlotReady;
    @(posedge clk);
    `CHECK(u_dut.u_regs.read_fire, "read not accepted in the expected cycle")
    ar_valid <= 1'b0;
    r_ready  <= 1'b1;
    b_ready  <= 1'b1;
    do @(posedge clk); while (!lite_rsp.r_valid);
    `CHECK(lite_rsp.r_data == 32'hABCD, $sformatf("same-cycle read returned 0x%0h",
                                                  lite_rsp.r_data))
    r_ready <= 1'b0;
    wait_cycles(2);
    b_ready <= 1'b0;
    read_expect(RegSlotReady, 32'h777);
    read_expect(RegIrqEnable, 5);
    write_reg(RegIrqEnable, 0);
    write_reg(RegSlotReady, 0);
  endtask

  task automatic test_basic_and_wrap();
    desc_t desc;
    int tag;
    logic [31:0] status;
    $display("-- jobs, ring wrap, interrupts, counters");
    reset_block();
    wait_cycles(2);
    configure(2, 2);
    write_reg(RegCounterCtrl, 1);
    dma_base = dma_enabled;
    tag = 100;
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 3; k++) begin
        desc = valid_desc(32'(tag), 0, (tag % 4), (tag % 5 == 0) && (tag % 4 < 2), 1 + (tag % 7),
                          tag[0]);
        // one pi/2-BPSK DFT-s-OFDM job, which alone clocks ckd_tdec
        if (tag == 105) begin
          desc.dfts = 1'b1;
          desc.layer[0].qm = 4'd1;
        end
        place(desc);
        expected.push_back(expect_of(desc, StatusOk));
        tag++;
      end
      submit();
      drain_records(3);
    end
    read_expect(RegDringCons, 32'(dring_prod));
    read_expect(RegCringProd, 0);
    read_reg(RegIrqStatus, status);
    `CHECK(status[2:0] == 3'b011, $sformatf("irq status %b", status))
    `CHECK(irq, "interrupt not raised")
    write_reg(RegIrqEnable, 32'h4);
    wait_cycles(3);
    `CHECK(!irq, "interrupt with its causes disabled")
    write_reg(RegIrqEnable, 32'h2);
    wait_cycles(3);
    `CHECK(irq, "interrupt not raised by SLOT_DONE alone")
    write_reg(RegIrqEnable, 32'hF);
    write_reg(RegIrqStatus, 32'h3);
    wait_cycles(3);
    `CHECK(!irq, "interrupt not cleared")
    wait_idle();
    check_gates_close();
    read_reg(RegCounterBase + 4 * UnitDma, status);
    `CHECK(status + 8 >= dma_enabled - dma_base && status <= dma_enabled - dma_base + 8,
           $sformatf("dma counter %0d, bench counted %0d", status, dma_enabled - dma_base))
  endtask

  task automatic test_counters();
    logic [31:0] first;
    logic [31:0] second;
    int unsigned enabled_before;
    $display("-- counters");
    write_reg(RegCounterCtrl, 1);
    enabled_before = dma_enabled;
    read_reg(RegCounterBase, first);
    wait_cycles(100);
    read_reg(RegCounterBase, second);
    `CHECK(second - first >= 100 && second - first < 120, $sformatf("time base %0d",
                                                                    second - first))
    read_reg(RegCounterBase + 4 * UnitDma, first);
    `CHECK(first <= dma_enabled - enabled_before + 2, "dma counter above its enabled cycles")
    write_reg(RegCounterCtrl, 0);
    read_reg(RegCounterBase, second);
    `CHECK(second > 100, "COUNTER_CTRL 0 cleared the counters")
  endtask

  task automatic test_queue_full_and_slot();
    desc_t desc;
    logic [31:0] status;
    $display("-- queue full and SLOT_READY");
    reset_block();
    wait_cycles(2);
    write_reg(RegSlotReady, 32'hFFF0);
    configure(5, 5);
    for (int k = 0; k < 20; k++) begin
      // slot sequence numbers step across the 16-bit wrap
      desc = valid_desc(32'(200 + k), 16'(32'hFFF0 + k), 0, 0, 2, 0);
      place(desc, 10);
      expected.push_back(expect_of(desc, StatusOk));
    end
    submit();
    wait_cycles(600);
    read_reg(RegStatus, status);
    `CHECK(status[StatusQueueLsb+:StatusQueueWidth] == 16,
           $sformatf("queue %0d, expected 16", status[StatusQueueLsb+:StatusQueueWidth]))
    read_expect(RegDringCons, 17);
    `CHECK(expected.size() == 19, $sformatf("%0d records before SLOT_READY", 20 - expected.size()))
    write_reg(RegSlotReady, 32'hFFF4);
    drain_records(5);
    wait_cycles(300);
    `CHECK(expected.size() == 15, "jobs past SLOT_READY ran")
    // 0xFFF0 + 5 = 0xFFF5 is ahead of 0xFFF4; set SLOT_READY past the wrap
    write_reg(RegSlotReady, 32'h0003);
    drain_records(15);
    read_expect(RegDringCons, 20);
    wait_idle();
    check_gates_close();
  endtask

  task automatic test_far_slot();
    desc_t desc;
    $display("-- slot sequence 32768 away is not ahead");
    desc = valid_desc(32'd300, 16'h8003, 0, 0, 3, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    desc = valid_desc(32'd301, 16'h0004, 0, 0, 3, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    submit();
    drain_records(1);
    wait_cycles(300);
    `CHECK(expected.size() == 1, "slot 4 ran while SLOT_READY is 3")
    write_reg(RegSlotReady, 32'h0004);
    drain_records(1);
  endtask

  task automatic test_cring_full();
    desc_t desc;
    logic [31:0] prod;
    $display("-- completion ring full");
    reset_block();
    wait_cycles(2);
    configure(4, 2);
    for (int k = 0; k < 5; k++) begin
      desc = valid_desc(32'(400 + k), 0, 1, 0, 2, 0);
      place(desc, 5);
      expected.push_back(expect_of(desc, StatusOk));
    end
    submit();
    wait_cycles(2000);
    read_reg(RegCringProd, prod);
    `CHECK(prod == 3, $sformatf("CRING_PROD %0d with a ring of 4", prod))
    `CHECK(records_seen == 3, "records beyond ring room")
    drain_records(5);
    wait_idle();
  endtask

  task automatic test_invalid_in_order();
    desc_t desc;
    error_e code;
    int gathers_before;
    $display("-- invalid jobs complete in order");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    for (int k = 0; k < 9; k++) begin
      if (k % 2 == 1) begin
        desc = invalid_desc(32'(500 + k), 0, k / 2, code);
        place(desc, 5);
        expected.push_back(expect_of(desc, StatusInvalid, code));
      end else begin
        desc = valid_desc(32'(500 + k), 0, k % 3, 0, 5, 0);
        place(desc, 30);
        expected.push_back(expect_of(desc, StatusOk));
      end
    end
    gathers_before = flushes;
    submit();
    drain_records(9);
    `CHECK(flushes - gathers_before == 5, $sformatf("%0d flushes for 5 valid jobs",
                                                    flushes - gathers_before))
    begin
      logic [31:0] irq_status;
      read_reg(RegIrqStatus, irq_status);
      `CHECK(irq_status[IrqJobErrorBit], "JOB_ERROR not raised")
    end
    wait_idle();
  endtask

  task automatic test_abort();
    desc_t desc;
    logic [31:0] status;
    $display("-- abort of queued and running jobs");
    reset_block();
    wait_cycles(2);
    configure(4, 4);

    // queued: job 1 waits behind SLOT_READY, job 2 is aborted before it starts
    write_reg(RegSlotReady, 0);
    desc = valid_desc(32'd600, 1, 0, 0, 2, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    desc = valid_desc(32'd601, 1, 0, 0, 2, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusAborted));
    submit();
    wait_cycles(200);
    write_reg(RegAbort, 1);
    read_reg(RegStatus, status);
    `CHECK(!status[StatusAbortMissBit] && !status[StatusAbortLateBit], "queued abort flagged")
    write_reg(RegAbort, 9);
    read_reg(RegStatus, status);
    `CHECK(status[StatusAbortMissBit], "ABORT_MISS not set")
    write_reg(RegStatus, 32'h3E);
    flushes = 0;
    write_reg(RegSlotReady, 1);
    drain_records(2);
    `CHECK(flushes == 1, "aborted queued job reached the datapath")

    // the head job, decoded and waiting for SLOT_READY
    desc = valid_desc(32'd610, 2, 0, 0, 2, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusAborted));
    submit();
    wait_cycles(100);
    `CHECK(u_dut.u_seq.state_q == 3, "head job not waiting")
    write_reg(RegAbort, 32'(ring_of_tag[32'd610]));
    write_reg(RegSlotReady, 2);
    drain_records(1);
    `CHECK(flushes == 1, "aborted head job reached the datapath")

    $display("   running before commit %0d", cycle);
    // running, before commit: the job never commits on its own
    hold_commit = 1;
    desc = valid_desc(32'd602, 1, 1, 0, 4, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusAborted));
    submit();
    wait_cycles(300);
    `CHECK(job_running, "job not running")
    drains = 0;
    write_reg(RegAbort, 32'(ring_of_tag[32'd602]));
    drain_records(1);
    hold_commit = 0;
    `CHECK(drains > 0, "no drain")
    read_reg(RegStatus, status);
    `CHECK(!status[StatusAbortLateBit] && !status[StatusAbortMissBit], "running abort flagged")

    $display("   commit cycle %0d", cycle);
    // running, abort in the commit cycle
    hold_commit = 1;
    desc = valid_desc(32'd603, 1, 0, 0, 4, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    submit();
    wait_cycles(300);
    `CHECK(job_running && report_sent, "job not waiting for its commit")
    commit_on_abort = 1;
    write_reg(RegAbort, 32'(ring_of_tag[32'd603]));
    commit_on_abort = 0;
    hold_commit = 0;
    drain_records(1);
    read_reg(RegStatus, status);
    `CHECK(status[StatusAbortLateBit], "ABORT_LATE not set at the commit cycle")
    write_reg(RegStatus, 32'h3E);

    $display("   after commit %0d", cycle);
    // after commit, while the record is pending
    desc = valid_desc(32'd604, 1, 0, 0, 4, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    record_extra_latency = 60;
    submit();
    while (!(record_valid)) @(posedge clk);
    write_reg(RegAbort, 32'(ring_of_tag[32'd604]));
    drain_records(1);
    record_extra_latency = 0;
    read_reg(RegStatus, status);
    `CHECK(status[StatusAbortLateBit], "ABORT_LATE not set after commit")
    write_reg(RegStatus, 32'h3E);

    $display("   same cycle read error %0d", cycle);
    // abort and read error in the same cycle
    hold_commit = 1;
    desc = valid_desc(32'd605, 1, 0, 0, 4, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusBusError));
    submit();
    wait_cycles(300);
    read_error_on_abort = 1;
    write_reg(RegAbort, 32'(ring_of_tag[32'd605]));
    read_error_on_abort = 0;
    hold_commit = 0;
    drain_records(1);

    // read error alone, then an LLR write error
    desc = valid_desc(32'd606, 1, 1, 0, 4, 0);
    place(desc, 200, 30);
    expected.push_back(expect_of(desc, StatusBusError));
    desc = valid_desc(32'd607, 1, 0, 0, 4, 0);
    place(desc, 10, -1, 1);
    expected.push_back(expect_of(desc, StatusBusError));
    desc = valid_desc(32'd608, 1, 0, 0, 4, 0);
    place(desc, 10);
    expected.push_back(expect_of(desc, StatusOk));
    submit();
    drain_records(3);

    // a pulse held by a gated ckd_dma is stale and ignored
    wait_idle();
    check_gates_close();
    @(posedge clk);
    unexpected_pulse = 1;
    wait_cycles(4);
    unexpected_pulse = 0;
    read_reg(RegStatus, status);
    `CHECK(!status[StatusUnexpectedBit], "UNEXPECTED set by a gated ckd_dma")

    // unexpected response while ckd_dma runs
    desc = valid_desc(32'd609, 1, 0, 0, 4, 0);
    place(desc, 30);
    expected.push_back(expect_of(desc, StatusOk));
    submit();
    while (!job_running) @(posedge clk);
    unexpected_pulse = 1;
    @(posedge clk);
    unexpected_pulse = 0;
    drain_records(1);
    read_reg(RegStatus, status);
    `CHECK(status[StatusUnexpectedBit], "UNEXPECTED not set")
    wait_idle();
    check_gates_close();
  endtask

  function automatic bit held_outstanding();
    foreach (reads[k]) begin
      if (reads[k].address == hold_address) return 1;
    end
    return 0;
  endfunction

  task automatic test_abort_in_fetch();
    desc_t desc;
    error_e code;
    logic [31:0] status;
    $display("-- abort of a job whose own descriptor fetch is in flight");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    write_reg(RegSlotReady, 0);
    desc = valid_desc(32'd1200, 0, 0, 0, 2, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    hold_address = DringBase + 64'(dring_prod) * 256;
    hold_seen = 0;
    // an invalid descriptor, so the abort is seen to win over validation
    desc = invalid_desc(32'd1201, 0, 1, code);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusAborted));
    desc = valid_desc(32'd1202, 0, 0, 0, 2, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    flushes = 0;
    submit();
    while (!hold_seen) @(posedge clk);
    wait_cycles(2);
    `CHECK(held_outstanding(), "held fetch not outstanding")
    write_reg(RegAbort, 32'(ring_of_tag[32'd1201]));
    read_reg(RegStatus, status);
    `CHECK(!status[StatusAbortMissBit] && !status[StatusAbortLateBit],
           "abort of a job in its fetch flagged")
    `CHECK(held_outstanding(), "fetch ended before the abort")
    wait_cycles(20);
    hold_address = '1;
    drain_records(3);
    `CHECK(flushes == 2, "job aborted in its fetch reached the datapath")
    wait_idle();
    check_gates_close();
  endtask

  task automatic test_disable();
    desc_t desc;
    logic [31:0] value;
    $display("-- disable with jobs queued");
    reset_block();
    wait_cycles(2);
    configure(3, 4);
    write_reg(RegSlotReady, 0);
    hold_commit = 1;
    desc = valid_desc(32'd700, 0, 0, 0, 4, 0);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    for (int k = 1; k < 6; k++) begin
      desc = valid_desc(32'(700 + k), 16'(k), 0, 0, 4, 0);
      place(desc, 5);
    end
    submit();
    wait_cycles(400);
    read_expect(RegDringCons, 6);
    write_reg(RegCtrl, 0);
    read_reg(RegStatus, value);
    `CHECK(!value[StatusIdleBit], "idle with a job running")
    write_expect(RegDringLog2, 3, 4'hF, RespSlvErr);
    write_expect(RegCringBaseLo, CringBase[31:0], 4'hF, RespSlvErr);
    hold_commit = 0;
    drain_records(1);
    wait_idle();
    read_expect(RegDringCons, 1);
    read_reg(RegStatus, value);
    `CHECK(value[StatusQueueLsb+:StatusQueueWidth] == 0, "queue not empty after disable")
    // enable again: the discarded jobs come back in order
    write_reg(RegSlotReady, 16);
    for (int k = 1; k < 6; k++) begin
      expected.push_back(expect_of(desc_of_tag[32'(700+k)], StatusOk));
    end
    write_reg(RegCtrl, 1);
    drain_records(5);
    wait_idle();
    check_gates_close();
  endtask

  task automatic test_disable_in_flight();
    desc_t desc;
    $display("-- disable and enable with descriptor fetches in flight");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    write_reg(RegSlotReady, 0);
    for (int k = 0; k < 8; k++) begin
      desc = valid_desc(32'(1200 + k), 1, k % 3, 0, 1 + k, 0);
      place(desc, 5);
      expected.push_back(expect_of(desc, StatusOk));
    end
    submit();
    wait_cycles(6);
    write_reg(RegCtrl, 0);
    write_reg(RegCtrl, 1);
    wait_cycles(300);
    read_expect(RegDringCons, 8);
    write_reg(RegSlotReady, 1);
    drain_records(8);
    wait_idle();
  endtask

  task automatic test_fatal_descriptor();
    desc_t desc;
    logic [31:0] value;
    $display("-- fatal descriptor error");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    write_reg(RegSlotReady, 0);
    hold_commit = 1;
    desc = valid_desc(32'd800, 0, 0, 0, 4, 0);
    place(desc, 5);
    desc = valid_desc(32'd801, 0, 0, 0, 4, 0);
    place(desc, 5);
    submit();
    wait_cycles(300);
    `CHECK(job_running, "first job not running")
    desc_error_address = DringBase + 64'(dring_prod) * 256;
    desc_error_beat = 3;
    desc = valid_desc(32'd802, 0, 0, 0, 4, 0);
    place(desc, 5);
    submit();
    wait_cycles(100);
    read_reg(RegStatus, value);
    `CHECK(value[StatusFatalBit], "FATAL not set")
    read_reg(RegIrqStatus, value);
    `CHECK(value[IrqFatalBit], "IRQ FATAL not set")
    hold_commit = 0;
    wait_idle();
    `CHECK(records_seen == 0, "record written after a fatal error")
    read_expect(RegDringCons, 0);
    read_reg(RegStatus, value);
    `CHECK(value[StatusQueueLsb+:StatusQueueWidth] == 0, "queue not empty after a fatal error")
    read_expect(RegCtrl, 1);
    write_reg(RegCtrl, 0);
    write_reg(RegCtrl, 1);
    read_expect(RegCtrl, 0);
    desc_error_address = '1;
    write_reg(RegStatus, 32'h2);
    read_reg(RegStatus, value);
    `CHECK(!value[StatusFatalBit], "FATAL not cleared")
    check_gates_close();
  endtask

  // a fetch request shown after none was waiting is a new one; none may follow an error beat
  bit request_waiting = 0;
  bit error_beat_seen = 0;
  int unsigned race_reached = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      request_waiting = 0;
      error_beat_seen = 0;
    end else begin
      if (desc_req_valid && !request_waiting) begin
        `CHECK(!error_beat_seen, "descriptor fetch issued after a fetch error")
      end
      request_waiting = desc_req_valid && !desc_req_ready;
      if (desc_beat_valid && desc_beat.error && !error_beat_seen) begin
        error_beat_seen = 1;
        if (desc_req_valid && desc_req_ready) race_reached++;
      end
    end
  end

  // The error beat comes in the cycle in which ckd_dma takes the waiting fetch, with more
  // descriptors in the ring, so the ring could issue the next fetch in the error cycle itself.
  task automatic test_fatal_fetch_race();
    desc_t desc;
    logic [31:0] value;
    $display("-- fetch error in the cycle a waiting fetch is taken");
    race_reached = 0;
    for (int beat = 0; beat < DescBeats; beat++) begin
      reset_block();
      wait_cycles(2);
      configure(4, 4);
      write_reg(RegSlotReady, 0);
      hold_commit = 1;
      desc = valid_desc(32'(1300 + 8 * beat), 0, 0, 0, 4, 0);
      place(desc, 5);
      submit();
      wait_cycles(300);
      `CHECK(job_running, "first job not running")
      fetch_race = 1;
      desc_error_address = DringBase + 64'(dring_prod) * 256;
      desc_error_beat = beat;
      for (int k = 1; k < 5; k++) begin
        desc = valid_desc(32'(1300 + 8 * beat + k), 0, 0, 0, 4, 0);
        place(desc, 5);
      end
      submit();
      wait_cycles(100);
      `CHECK(error_beat_seen, "no fetch error beat")
      read_reg(RegStatus, value);
      `CHECK(value[StatusFatalBit], "FATAL not set")
      hold_commit = 0;
      wait_idle();
      `CHECK(records_seen == 0, "record written after a fatal error")
      read_expect(RegDringCons, 0);
      fetch_race = 0;
      desc_error_address = '1;
      write_reg(RegCtrl, 0);
      write_reg(RegStatus, 32'h2);
      error_beat_seen = 0;
    end
    `CHECK(race_reached == DescBeats, $sformatf("race reached in %0d of %0d runs", race_reached,
                                                DescBeats))
  endtask

  task automatic test_fatal_record();
    desc_t desc;
    logic [31:0] value;
    $display("-- fatal record error");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    for (int k = 0; k < 2; k++) begin
      desc = valid_desc(32'(900 + k), 0, 0, 0, 2, 0);
      place(desc, 5);
      expected.push_back(expect_of(desc, StatusOk));
    end
    submit();
    drain_records(2);
    record_error_armed = 1;
    for (int k = 2; k < 5; k++) begin
      desc = valid_desc(32'(900 + k), 0, 0, 0, 2, 0);
      place(desc, 5);
    end
    expected.push_back(expect_of(desc_of_tag[32'd902], StatusOk));
    submit();
    wait_cycles(800);
    wait_idle();
    read_reg(RegStatus, value);
    `CHECK(value[StatusFatalBit], "FATAL not set by a record error")
    read_expect(RegDringCons, 2);
    read_expect(RegCringProd, 2);
  endtask

  task automatic test_coefficients();
    desc_t desc;
    logic [31:0] value;
    $display("-- coefficient writes while busy");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    for (int set = 0; set < FirSets; set++) begin
      for (int tap = 0; tap < FirTaps; tap++) begin
        write_reg(RegCoefBase + 12'(CoefBankStride + CoefSetStride * set + 4 * tap),
                  32'(16'(set * 16 + tap + 1)));
      end
    end
    hold_commit = 1;
    desc = valid_desc(32'd1000, 0, 0, 0, 2, 1);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    submit();
    wait_cycles(200);
    `CHECK(job_running, "job not running")
    for (int set = 0; set < FirSets; set++) begin
      for (int tap = 0; tap < FirTaps; tap++) begin
        `CHECK(job.fir_coef[set][tap] == 16'(set * 16 + tap + 1), "job coefficients")
      end
    end
    write_expect(RegCoefBase + 12'(CoefBankStride + 4), 32'h7777, 4'hF, RespSlvErr);
    read_expect(RegCoefBase + 12'(CoefBankStride + 4), 32'h2);
    read_reg(RegStatus, value);
    `CHECK(value[StatusCoefBusyBit], "COEF_BUSY not set")
    write_expect(RegCoefBase + 12'h4, 32'h7777, 4'hF, RespOkay);
    read_expect(RegCoefBase + 12'h4, 32'h7777);
    hold_commit = 0;
    drain_records(1);
    write_expect(RegCoefBase + 12'(CoefBankStride + 4), 32'h6666, 4'hF, RespOkay);
    read_expect(RegCoefBase + 12'(CoefBankStride + 4), 32'h6666);
    write_reg(RegStatus, 32'h20);
    read_reg(RegStatus, value);
    `CHECK(!value[StatusCoefBusyBit], "COEF_BUSY not cleared")
  endtask

  // template job with PT-RS ports: one on layer 0, or two on layers 0 and 1 of one stream or
  // of two streams
  function automatic desc_t ptrs_desc(
      input logic [31:0] tag, input int additional, input bit double_symbol, input int layers,
      input bit two_streams, input int first_time, input int second_time, input int density);
    desc_t desc;
    desc = valid_desc(tag, 0, additional, double_symbol, 6, 0);
    desc.num_layers = 3'(layers);
    desc.layer[1].qm = 4'd2;
    desc.layer[1].stream = two_streams ? 2'd1 : 2'd0;
    desc.llr_base[1] = 64'h0000_0300_0000_0000;
    desc.ptrs_port[0].enable = 1'b1;
    desc.ptrs_port[0].layer = 2'd0;
    desc.ptrs_port[0].freq_density = 3'(density);
    desc.ptrs_port[0].time_density = 3'(first_time);
    desc.ptrs_port[0].re_offset = 4'd0;
    desc.ptrs_port[0].rb_offset = 3'(tag % 2);
    desc.ptrs_take[0].take = 1'b1;
    if (layers > 1) begin
      desc.ptrs_port[2].enable = 1'b1;
      desc.ptrs_port[2].layer = 2'd1;
      desc.ptrs_port[2].freq_density = 3'd2;
      desc.ptrs_port[2].time_density = 3'(second_time);
      desc.ptrs_port[2].re_offset = two_streams ? 4'd0 : 4'd4;
      desc.ptrs_port[2].rb_offset = 3'd1;
      desc.ptrs_take[1].take = 1'b1;
      desc.ptrs_take[1].port = 2'd2;
    end
    return desc;
  endfunction

  task automatic test_ptrs_order();
    desc_t descs[$];
    int tag;
    int layouts[5][2] = '{'{0, 0}, '{1, 0}, '{3, 0}, '{0, 1}, '{1, 1}};
    int pairs[4][2] = '{'{4, 1}, '{1, 4}, '{2, 4}, '{4, 2}};
    int unsigned compared_before;
    int ready_before;
    $display("-- PT-RS command order and the ckd_dmrs gate");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    compared_before = ptrs_jobs_compared;
    ready_before = ready_percent;
    ready_percent = 20;
    tag = 2000;
    foreach (layouts[n]) begin
      foreach (pairs[m]) begin
        descs.push_back(
            ptrs_desc(
            32'(tag), layouts[n][0], 1'(layouts[n][1]), 1, 0, pairs[m][0], 0, (m % 2 == 0) ? 2 : 4
            ));
        tag++;
        descs.push_back(
            ptrs_desc(
            32'(tag), layouts[n][0], 1'(layouts[n][1]), 2, 1'(m % 2), pairs[m][0], pairs[m][1], 2));
        tag++;
      end
    end
    while (descs.size() != 0) begin
      int batch;
      batch = 0;
      while (descs.size() != 0 && batch < 6) begin
        desc_t desc;
        desc = descs.pop_front();
        place(desc, $urandom_range(10, 60));
        expected.push_back(expect_of(desc, StatusOk));
        batch++;
      end
      submit();
      drain_records(batch);
    end
    `CHECK(ptrs_jobs_compared - compared_before == 40,
           $sformatf("%0d PT-RS jobs compared in full, expected 40",
                     ptrs_jobs_compared - compared_before))
    ready_percent = ready_before;
    wait_idle();
    check_gates_close();
  endtask

  task automatic test_reset_mid_traffic();
    desc_t desc;
    $display("-- reset in mid-traffic, then a job and an access in the first cycle");
    reset_block();
    wait_cycles(2);
    configure(4, 4);
    hold_commit = 1;
    for (int k = 0; k < 4; k++) begin
      desc = valid_desc(32'(1100 + k), 0, 1, 0, 3, 0);
      place(desc, 5);
    end
    submit();
    wait_cycles(200);
    `CHECK(job_running, "job not running before the reset")
    hold_commit = 0;
    test_reset_values();
    `CHECK(!dma_abort && !flush && !gather_valid && !pilot_valid, "job state left after reset")
    configure(4, 4);
    desc = valid_desc(32'd1104, 0, 2, 0, 3, 1);
    place(desc, 5);
    expected.push_back(expect_of(desc, StatusOk));
    submit();
    drain_records(1);
    wait_idle();
    check_gates_close();
  endtask

  initial begin
    if ($test$plusargs("seed")) begin
      int seed;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
      ready_percent = $urandom_range(40, 95);
      $display("seed %0d, ready %0d%%", seed, ready_percent);
    end
    test_reset_values();
    test_access_rules();
    test_basic_and_wrap();
    test_counters();
    test_queue_full_and_slot();
    test_far_slot();
    test_cring_full();
    test_invalid_in_order();
    test_abort();
    test_abort_in_fetch();
    test_disable();
    test_disable_in_flight();
    test_fatal_descriptor();
    test_fatal_fetch_race();
    test_fatal_record();
    test_coefficients();
    test_ptrs_order();
    test_reset_mid_traffic();
    `CHECK(expected.size() == 0, $sformatf("%0d records never written", expected.size()))
    `CHECK(solved_windows != 0, "no job reached its solve gate check")
    `CHECK(dmrs_enabled_in_job < job_cycles_in_run, "ckd_dmrs clocked through every job")
    `CHECK(tdec_clocked_dfts && !tdec_clocked_cp, "ckd_tdec gate does not follow the waveform")
    `CHECK(dmrs_gate_closed != 0, "ckd_dmrs gate never closed between estimation and PT-RS")
    `CHECK(dmrs_gate_between != 0, "ckd_dmrs never idle between two PT-RS commands")
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: %0d records, %0d command sequences and %0d solve gate windows checked",
             records_total, jobs_compared, solved_windows);
    $display("%0d PT-RS command sequences and %0d ckd_dmrs gate cycles checked",
             ptrs_jobs_compared, dmrs_gate_checks);
    $finish;
  end

  initial begin
    #(longint'(TimeoutCycles) * 10);
    $fatal(1, "FAIL: time-out");
  end

endmodule
