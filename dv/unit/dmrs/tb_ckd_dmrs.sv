module tb_ckd_dmrs;
  import ckd_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned PositionCycles = 32;
  localparam int unsigned LayerFields = 7;
  localparam int unsigned PortFields = 6;
  localparam int unsigned IdleTimeout = 2000;
  localparam int unsigned BubbleFreeEntries = 32;
  localparam longint unsigned CycleLimit = 2_000_000;
  localparam int AbortNone = 0;
  localparam int AbortFlush = 1;
  localparam int AbortReset = 2;

  class dmrs_case;
    string name;
    int carrier_start;
    int prb_start;
    int prb_count;
    int type2;
    int slot;
    int scramble;
    int enable;
    int backpressure;
    int abort;
    int abort_after;
    int dfts;
    int fast;
    int layer[MaxLayers][LayerFields];
    int ptrs;
    int ref_backpressure;
    int port_enable[MaxPtrsPorts];
    int port[MaxPtrsPorts][PortFields];
    gather_cmd_t commands[$];
    int counts[$];
    logic [31:0] expected[$];
    logic [31:0] expected_ref[$];
    logic [31:0] expected_seq[$];
    logic [31:0] fill_values[$];
    int fill_lengths[$];
  endclass

  typedef struct {
    logic [BeatBits-1:0] data;
    int symbol;
    int beat;
    bit last;
  } fill_beat_t;

  logic clk;
  logic rst_n;
  logic flush;
  job_t job;
  logic cmd_valid;
  logic cmd_ready;
  gather_cmd_t cmd;
  logic seq_fill_valid;
  logic seq_fill_ready;
  seq_fill_t seq_fill;
  logic pilot_valid;
  logic pilot_ready;
  pilot_t pilot;
  logic ref_valid;
  logic ref_ready;
  ptrs_ref_t ptrs_ref;
  logic idle;

  ckd_dmrs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .job_i            (job),
      .pilot_cmd_valid_i(cmd_valid),
      .pilot_cmd_ready_o(cmd_ready),
      .pilot_cmd_i      (cmd),
      .seq_fill_valid_i (seq_fill_valid),
      .seq_fill_ready_o (seq_fill_ready),
      .seq_fill_i       (seq_fill),
      .pilot_valid_o    (pilot_valid),
      .pilot_ready_i    (pilot_ready),
      .pilot_o          (pilot),
      .ptrs_ref_valid_o (ref_valid),
      .ptrs_ref_ready_i (ref_ready),
      .ptrs_ref_o       (ptrs_ref),
      .idle_o           (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // vector file
  dmrs_case cases[$];

  function automatic void fail_parse(string path, string what);
    $fatal(1, "%s: cannot parse %s", path, what);
  endfunction

  task automatic read_vectors(string path);
    int fd;
    string token;
    dmrs_case item;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "%s: cannot open", path);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token == "case") begin
        item = new();
        if ($fscanf(fd, "%s", item.name) != 1) fail_parse(path, "case");
      end else if (token == "job") begin
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %d %d",
                item.carrier_start,
                item.prb_start,
                item.prb_count,
                item.type2,
                item.slot,
                item.scramble,
                item.enable,
                item.backpressure,
                item.abort,
                item.abort_after
            ) != 10)
          fail_parse(path, "job");
      end else if (token == "layer") begin
        int index;
        int fields[LayerFields];
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d",
                index,
                fields[0],
                fields[1],
                fields[2],
                fields[3],
                fields[4],
                fields[5],
                fields[6]
            ) != 8 || index >= MaxLayers)
          fail_parse(path, "layer");
        foreach (fields[field]) item.layer[index][field] = fields[field];
      end else if (token == "ptrs") begin
        if ($fscanf(fd, "%d", item.ref_backpressure) != 1) fail_parse(path, "ptrs");
        item.ptrs = 1;
      end else if (token == "port") begin
        int index;
        int fields[PortFields];
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d",
                index,
                fields[0],
                fields[1],
                fields[2],
                fields[3],
                fields[4],
                fields[5]
            ) != 7 || index >= MaxPtrsPorts)
          fail_parse(path, "port");
        item.port_enable[index] = 1;
        foreach (fields[field]) item.port[index][field] = fields[field];
      end else if (token == "dfts") begin
        if ($fscanf(fd, "%d", item.fast) != 1) fail_parse(path, "dfts");
        item.dfts = 1;
      end else if (token == "seq") begin
        int symbols;
        int length;
        if ($fscanf(fd, "%d %d", symbols, length) != 2) fail_parse(path, "seq");
        for (int symbol = 0; symbol < symbols; symbol++) begin
          item.fill_lengths.push_back(length);
          for (int index = 0; index < length; index++) begin
            logic [31:0] value;
            if ($fscanf(fd, "%h", value) != 1) fail_parse(path, "sequence value");
            item.fill_values.push_back(value);
          end
        end
      end else if (token == "cmd") begin
        int pass;
        int symbol;
        int pair;
        int position;
        int count;
        gather_cmd_t command;
        if ($fscanf(fd, "%d %d %d %d %d", pass, symbol, pair, position, count) != 5)
          fail_parse(path, "cmd");
        command = '0;
        command.pass = pass_e'(pass);
        command.symbol = symbol_t'(symbol);
        command.pair = pair[0];
        command.position = position_t'(position);
        item.commands.push_back(command);
        item.counts.push_back(count);
        for (int entry = 0; entry < count; entry++) begin
          logic [31:0] word;
          logic [31:0] value;
          if ($fscanf(fd, "%h %h", word, value) != 2) fail_parse(path, "pilot");
          if (command.pass == PassPtrs) begin
            item.expected_ref.push_back(word);
          end else begin
            item.expected.push_back(word);
            item.expected_seq.push_back(value);
          end
        end
      end else if (token == "end") begin
        if (item == null || item.commands.size() == 0) fail_parse(path, "case without commands");
        cases.push_back(item);
        item = null;
      end else begin
        fail_parse(path, token);
      end
    end
    $fclose(fd);
    if (cases.size() == 0) $fatal(1, "%s: no cases", path);
  endtask

  function automatic job_t make_job(dmrs_case item);
    job_t value;
    // fields the unit must ignore are random
    for (int bit_index = 0; bit_index < $bits(job_t); bit_index++) begin
      value[bit_index] = 1'($urandom_range(1));
    end
    value.dfts = item.dfts[0];
    value.carrier_start = CrbWidth'(item.carrier_start);
    value.prb_start = prb_t'(item.prb_start);
    value.prb_count = prb_t'(item.prb_count);
    value.dmrs_type2 = item.type2[0];
    value.slot_number = 5'(item.slot);
    value.cdm_scramble_en = item.scramble[0];
    value.layer_enable = MaxLayers'(item.enable);
    for (int index = 0; index < MaxLayers; index++) begin
      value.layer[index].nid0 = 16'(item.layer[index][0]);
      value.layer[index].nid1 = 16'(item.layer[index][1]);
      value.layer[index].nscid = item.layer[index][2][0];
      value.layer[index].cdm_group = 2'(item.layer[index][3]);
      value.layer[index].delta = 3'(item.layer[index][4]);
      value.layer[index].wf_neg = item.layer[index][5][0];
      value.layer[index].wt_neg = item.layer[index][6][0];
    end
    // without PT-RS the port fields stay random, because job.ptrs must keep them out
    value.ptrs = item.ptrs[0];
    if (item.ptrs != 0) begin
      for (int index = 0; index < MaxPtrsPorts; index++) begin
        value.ptrs_port[index] = '0;
        if (item.port_enable[index] != 0) begin
          value.ptrs_port[index].enable = 1'b1;
          value.ptrs_port[index].layer = 2'(item.port[index][0]);
          value.ptrs_port[index].density4 = item.port[index][1][0];
          value.ptrs_port[index].re_offset = 4'(item.port[index][2]);
          value.ptrs_port[index].rb_offset = 2'(item.port[index][3]);
          value.ptrs_port[index].prbs = prb_t'(item.port[index][4]);
          value.ptrs_port[index].symbols = symbol_mask_t'(item.port[index][5]);
          // the fields the unit does not read stay random
          value.ptrs_port[index].stream = 2'($urandom());
          value.ptrs_port[index].own_layers = MaxLayers'($urandom());
        end
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] pack_pilot(pilot_t value);
    logic [31:0] word;
    word = {2'd0, value.sc, value.symbol, value.second, value.last, 12'd0};
    for (int index = 0; index < MaxLayers; index++) begin
      word[3*index+:3] = {
        value.layer[index].present, value.layer[index].neg_i, value.layer[index].neg_q
      };
    end
    return word;
  endfunction

  function automatic logic [31:0] pack_ref(ptrs_ref_t value);
    return {23'd0, value.last, value.symbol, value.port, value.neg_i, value.neg_q};
  endfunction

  // checker state
  logic [31:0] expected[$];
  logic [31:0] expected_ref[$];
  int ref_backpressure;
  int refs_checked;
  int ref_bubbles;
  int ref_bubble_checked;
  int idle_checked;
  bit ref_started;
  bit ref_bubble_free;
  bit idle_due;
  int ptrs_pending;
  logic [31:0] expected_seq[$];
  int errors;
  int checked;
  int backpressure;
  bit expect_first;
  bit first_seen;
  longint unsigned accept_cycle[$];
  bit accept_idle[$];
  int latency_max_idle;
  int latency_max;
  int latency_checked;
  int case_bubbles;
  bit case_started;
  int case_received;
  bit timing_off;

  // random backpressure
  always @(posedge clk) begin
    pilot_ready <= $urandom_range(99) >= backpressure;
    ref_ready   <= $urandom_range(99) >= ref_backpressure;
  end

  // command acceptance; a PT-RS command has no pilot
  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready && cmd.pass != PassPtrs) begin
      accept_cycle.push_back(cycle);
      accept_idle.push_back(idle);
    end
  end

  // pilot checks
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (pilot_valid && expect_first && !first_seen) begin
        int latency;
        if (accept_cycle.size() == 0) begin
          $display("error: pilot without a command");
          errors++;
        end else begin
          latency = int'(cycle - accept_cycle[0]);
          if (latency > latency_max) latency_max = latency;
          // a sequence command waits for its fill, so only Gold positioning is timed
          if (accept_idle[0] && !timing_off) begin
            latency_checked++;
            if (latency > latency_max_idle) latency_max_idle = latency;
            if (latency > PositionCycles) begin
              $display("error: first pilot %0d cycles after its command, limit %0d", latency,
                       PositionCycles);
              errors++;
            end
          end
          void'(accept_cycle.pop_front());
          void'(accept_idle.pop_front());
        end
        first_seen <= 1'b1;
      end
      if (case_started && !pilot_valid && expected.size() > 0) case_bubbles++;
      if (pilot_valid) case_started <= 1'b1;
      if (pilot_valid && pilot_ready) begin
        logic [31:0] actual;
        actual = pack_pilot(pilot);
        case_received++;
        if (expected.size() == 0) begin
          $display("error: unexpected pilot %08x", actual);
          errors++;
        end else begin
          logic [31:0] want;
          logic [31:0] want_seq;
          want = expected.pop_front();
          want_seq = expected_seq.pop_front();
          checked++;
          if (actual !== want || pilot.seq_value !== want_seq) begin
            if (errors < 20) begin
              $display("error: pilot %08x seq %08x, expected %08x seq %08x (sc %0d symbol %0d)",
                       actual, pilot.seq_value, want, want_seq, want[31:18], want[17:14]);
            end
            errors++;
          end
          if (want_seq != '0) seq_checked++;
        end
        if (pilot.last) begin
          expect_first <= 1'b1;
          first_seen   <= 1'b0;
        end else begin
          expect_first <= 1'b0;
        end
      end
    end
  end

  // references: order, values, one per cycle without backpressure, idle once the terminator
  // is taken and nothing else is offered
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (idle_due && !cmd_valid && expected.size() == 0) begin
        idle_checked++;
        if (!idle) begin
          $display("error: not idle in the cycle after the PT-RS terminator");
          errors++;
        end
      end
      idle_due <= 1'b0;
      if (cmd_valid && cmd_ready && cmd.pass == PassPtrs) ptrs_pending++;
      if (ref_started && !ref_valid && ref_bubble_free) ref_bubbles++;
      if (ref_valid && ref_ready) begin
        logic [31:0] actual;
        actual = pack_ref(ptrs_ref);
        case_received++;
        if (idle) begin
          $display("error: idle while a PT-RS reference is valid");
          errors++;
        end
        if (expected_ref.size() == 0) begin
          $display("error: unexpected PT-RS reference %03x", actual);
          errors++;
        end else begin
          logic [31:0] want;
          want = expected_ref.pop_front();
          refs_checked++;
          if (actual !== want) begin
            if (errors < 20) begin
              $display("error: PT-RS reference %03x, expected %03x (symbol %0d, %0d left)", actual,
                       want, want[7:4], expected_ref.size());
            end
            errors++;
          end
        end
        if (ptrs_ref.last) begin
          ptrs_pending--;
          ref_started <= 1'b0;
          idle_due <= !cmd_valid && ptrs_pending == 0;
          if (ref_bubble_free) ref_bubble_checked++;
        end else begin
          ref_started <= 1'b1;
        end
      end
    end else begin
      ref_started <= 1'b0;
      idle_due <= 1'b0;
      ptrs_pending = 0;
    end
  end

  // sequence fill: beats of eight values, valid every cycle in a fast case
  fill_beat_t fill_queue[$];
  int fill_rate;
  bit fill_fast;
  int fill_checked;
  int fill_beats_taken;
  int seq_checked;
  longint unsigned fill_last_cycle;
  int fill_last_symbol;

  function automatic void queue_fills(dmrs_case item);
    int offset;
    offset = 0;
    foreach (item.fill_lengths[symbol]) begin
      int length;
      int beats;
      length = item.fill_lengths[symbol];
      beats  = (length + 7) / 8;
      for (int beat = 0; beat < beats; beat++) begin
        fill_beat_t entry;
        entry.data = '0;
        for (int word = 0; word < 8; word++) begin
          if (8 * beat + word < length) begin
            entry.data[32*word+:32] = item.fill_values[offset+8*beat+word];
          end
        end
        entry.symbol = fill_symbol_base + symbol;
        entry.beat   = beat;
        entry.last   = beat == beats - 1;
        fill_queue.push_back(entry);
      end
      offset += length;
    end
    fill_symbol_base += item.fill_lengths.size();
  endfunction

  int fill_symbol_base;
  fill_beat_t fill_offered;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      seq_fill_valid <= 1'b0;
    end else begin
      if (seq_fill_valid && seq_fill_ready) begin
        fill_beats_taken++;
        // within a symbol every beat is taken the cycle after the one before it
        if (fill_fast && fill_offered.beat != 0) begin
          fill_checked++;
          if (fill_offered.symbol != fill_last_symbol || cycle != fill_last_cycle + 1) begin
            $display("error: fill beat %0d of symbol %0d taken %0d cycles after the one before",
                     fill_offered.beat, fill_offered.symbol, cycle - fill_last_cycle);
            errors++;
          end
        end
        fill_last_cycle  = cycle;
        fill_last_symbol = fill_offered.symbol;
      end
      if (!seq_fill_valid || seq_fill_ready) begin
        seq_fill_valid <= 1'b0;
        seq_fill <= seq_fill_t'({8{$urandom()}});
        if (fill_queue.size() > 0 && (fill_fast || $urandom_range(99) >= fill_rate)) begin
          fill_offered = fill_queue.pop_front();
          seq_fill_valid <= 1'b1;
          seq_fill.data  <= fill_offered.data;
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (!idle || expected.size() > 0 || expected_ref.size() > 0 || fill_queue.size() > 0 ||
           seq_fill_valid) begin
      @(posedge clk);
      waited++;
      if (waited > IdleTimeout * 40) $fatal(1, "unit not idle after %0d cycles", waited);
    end
  endtask

  task automatic send_commands(dmrs_case item, int first);
    for (int index = first; index < item.commands.size(); index++) begin
      if (item.backpressure != 0) begin
        wait_cycles($urandom_range(2));
        // a filled sequence bank keeps the unit busy until its command comes
        if ($urandom_range(3) == 0 && item.dfts == 0) begin
          while (!idle) @(posedge clk);
        end
      end
      @(negedge clk);
      cmd_valid = 1'b1;
      cmd = item.commands[index];
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      @(negedge clk);
      cmd_valid = 1'b0;
      cmd = gather_cmd_t'($urandom());
    end
  endtask

  task automatic run_case(dmrs_case item);
    bit bubble_free;
    wait_idle();
    @(negedge clk);
    job = make_job(item);
    backpressure = item.backpressure;
    ref_backpressure = item.ref_backpressure;
    ref_bubble_free = item.ref_backpressure == 0;
    case_bubbles = 0;
    case_started = 1'b0;
    case_received = 0;
    foreach (item.expected[index]) expected.push_back(item.expected[index]);
    foreach (item.expected_seq[index]) expected_seq.push_back(item.expected_seq[index]);
    foreach (item.expected_ref[index]) expected_ref.push_back(item.expected_ref[index]);
    fill_fast  = item.fast != 0;
    timing_off = item.dfts != 0;
    fill_rate  = item.backpressure;
    queue_fills(item);
    bubble_free = item.backpressure == 0 && item.dfts == 0;
    foreach (item.counts[index]) begin
      if (item.commands[index].pass != PassPtrs) begin
        bubble_free &= item.counts[index] >= BubbleFreeEntries;
      end
    end

    if (item.abort == AbortNone) begin
      send_commands(item, 0);
      wait_idle();
      if (bubble_free && case_bubbles != 0) begin
        $display("error: %s: %0d empty cycles between pilots without backpressure", item.name,
                 case_bubbles);
        errors++;
      end
    end else begin
      fork
        send_commands(item, 0);
      join_none
      while (case_received < item.abort_after) @(posedge clk);
      disable fork;
      if (item.abort == AbortFlush) begin
        @(negedge clk);
        cmd_valid = 1'b0;
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end else begin
        // reset between clock edges, as an asynchronous reset may arrive
        #2;
        rst_n = 1'b0;
        cmd_valid = 1'b0;
        #1;
        if (pilot_valid || !idle) begin
          $display("error: %s: pilot valid or busy in reset", item.name);
          errors++;
        end
        wait_cycles(2);
        @(negedge clk);
      end
      expected.delete();
      expected_seq.delete();
      expected_ref.delete();
      fill_queue.delete();
      accept_cycle.delete();
      accept_idle.delete();
      expect_first = 1'b1;
      first_seen   = 1'b0;
      if (item.abort == AbortReset) begin
        // the whole job again, its first command in the first cycle after reset
        foreach (item.expected[index]) expected.push_back(item.expected[index]);
        foreach (item.expected_seq[index]) expected_seq.push_back(item.expected_seq[index]);
        foreach (item.expected_ref[index]) expected_ref.push_back(item.expected_ref[index]);
        queue_fills(item);
        rst_n = 1'b1;
        cmd_valid = 1'b1;
        cmd = item.commands[0];
        @(posedge clk);
        if (!cmd_ready) begin
          $display("error: %s: command refused in the first cycle after reset", item.name);
          errors++;
          while (!cmd_ready) @(posedge clk);
        end
        @(negedge clk);
        cmd_valid = 1'b0;
        send_commands(item, 1);
        wait_idle();
      end else if (!idle) begin
        $display("error: %s: not idle after flush", item.name);
        errors++;
      end
    end
    $display("%-24s prb %4d+%-3d crb %4d type %0d commands %0d outputs %0d bubbles %0d", item.name,
             item.prb_start, item.prb_count, item.carrier_start, item.type2 + 1,
             item.commands.size(), case_received, case_bubbles);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<file>");
    read_vectors(path);

    errors = 0;
    checked = 0;
    refs_checked = 0;
    ptrs_pending = 0;
    ref_bubbles = 0;
    ref_bubble_checked = 0;
    idle_checked = 0;
    ref_backpressure = 0;
    backpressure = 0;
    expect_first = 1'b1;
    first_seen = 1'b0;
    latency_max = 0;
    latency_max_idle = 0;
    latency_checked = 0;
    seq_checked = 0;
    fill_checked = 0;
    fill_beats_taken = 0;
    fill_symbol_base = 0;
    fill_last_symbol = -1;
    fill_last_cycle = 0;
    flush = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    job = '0;
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;

    foreach (cases[index]) run_case(cases[index]);
    wait_idle();

    if (seq_checked == 0 || fill_checked == 0) begin
      $display("error: no sequence pilot or fast fill was checked");
      errors++;
    end
    if (latency_checked == 0) begin
      $display("error: no command was timed from idle");
      errors++;
    end
    if (refs_checked == 0 || ref_bubble_checked == 0 || idle_checked == 0) begin
      $display("error: no PT-RS reference, bubble-free symbol or idle after a terminator checked");
      errors++;
    end
    if (ref_bubbles != 0) begin
      $display("error: %0d empty cycles between PT-RS references without backpressure",
               ref_bubbles);
      errors++;
    end
    $display(
        "cases %0d, pilots checked %0d, sequence values %0d, fill beats %0d (%0d timed), errors %0d",
        cases.size(), checked, seq_checked, fill_beats_taken, fill_checked, errors);
    $display("command to first pilot: at most %0d cycles from idle (%0d commands), %0d overall",
             latency_max_idle, latency_checked, latency_max);
    $display("PT-RS references checked %0d, bubble-free symbols %0d, idle checks %0d",
             refs_checked, ref_bubble_checked, idle_checked);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  initial begin
    wait (cycle == CycleLimit);
    $fatal(1, "time-out after %0d cycles", CycleLimit);
  end

endmodule
