module tb_ckd_tint;
  import ckd_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam longint unsigned CycleLimit = 2_000_000;
  localparam int unsigned JobFields = 9;
  localparam int unsigned CordicDepths = 9;
  localparam int unsigned CutLimit = 20000;

  class tint_job;
    int field[JobFields];
    chan_t chan[$];
    chan_req_t request[$];
  endclass

  logic clk;
  logic rst_n;
  logic flush;
  logic cut_flush;
  logic cut_hold;
  job_t job;
  logic chan_valid;
  logic chan_ready;
  chan_t chan;
  logic request_valid;
  logic request_ready;
  chan_req_t request;
  logic response_valid;
  logic response_ready;
  chan_rsp_t response;
  logic idle;

  ckd_tint #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush || cut_flush),
      .job_i           (job),
      .chan_valid_i    (chan_valid && !cut_hold),
      .chan_ready_o    (chan_ready),
      .chan_i          (chan),
      .chan_req_valid_i(request_valid),
      .chan_req_ready_o(request_ready),
      .chan_req_i      (request),
      .chan_rsp_valid_o(response_valid),
      .chan_rsp_ready_i(response_ready),
      .chan_rsp_o      (response),
      .idle_o          (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Depth 0 is an operand at the input of the CFO cordic, depth d one in its valid stage
  // d - 1. The flush is raised between clock edges, so it acts on the edge that would have
  // moved the operand on, and the channel stream is held from then on.
  int cut_depth;
  bit cut_seen;

  function automatic bit cordic_at_depth(int depth);
    if (depth == 0) return dut.u_cfo.u_cordic.en_i && dut.u_cfo.u_cordic.valid_i;
    return dut.u_cfo.u_cordic.g_pipeline.valid_q[depth-1];
  endfunction

  always @(negedge clk) begin
    cut_flush <= 1'b0;
    if (cut_depth >= 0 && !cut_seen && cordic_at_depth(cut_depth)) begin
      cut_flush <= 1'b1;
      cut_hold  <= 1'b1;
      cut_seen  <= 1'b1;
    end
  end

  tint_job jobs[$];
  int out_file;
  longint unsigned cycles;
  int responses;
  int resets;
  int aborts;

  function automatic void load(string path);
    int file;
    string line;
    string kind;
    tint_job entry;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "J") begin
        entry = new();
        if ($sscanf(
                line,
                "J %d %d %d %d %d %d %d %d %d",
                entry.field[0],
                entry.field[1],
                entry.field[2],
                entry.field[3],
                entry.field[4],
                entry.field[5],
                entry.field[6],
                entry.field[7],
                entry.field[8]
            ) != JobFields)
          $fatal(1, "unparsed job line: %s", line);
        jobs.push_back(entry);
      end else if (kind == "C") begin
        chan_t value;
        if ($sscanf(line, "C %h", value) != 1) $fatal(1, "unparsed channel line: %s", line);
        entry.chan.push_back(value);
      end else if (kind == "R") begin
        chan_req_t value;
        if ($sscanf(line, "R %h", value) != 1) $fatal(1, "unparsed request line: %s", line);
        entry.request.push_back(value);
      end else begin
        $fatal(1, "unknown stimulus line: %s", line);
      end
    end
    $fclose(file);
  endfunction

  // responses, random ready
  int ready_percent;

  always @(posedge clk) begin
    if (rst_n && response_valid && response_ready) begin
      $fwrite(out_file, "%x\n", response);
      responses++;
    end
    response_ready <= $urandom_range(99) < ready_percent;
  end

  task automatic send_chan(tint_job current, bit immediate);
    foreach (current.chan[i]) begin
      chan_valid <= 1'b0;
      // a zero rate sends one transfer every 12 cycles, the rate of the channel stream
      if (current.field[7] == 0 && i > 0) begin
        repeat (11) @(posedge clk);
      end
      while (!(immediate && i == 0) && current.field[7] != 0 && $urandom_range(
          99
      ) >= current.field[7])
      @(posedge clk);
      chan_valid <= 1'b1;
      chan <= current.chan[i];
      @(posedge clk);
      while (!chan_ready) @(posedge clk);
    end
    chan_valid <= 1'b0;
    chan <= chan_t'($urandom());
  endtask

  // the job's channel stream, cut by a flush with a cordic operand at the given depth
  task automatic cut_at_depth(tint_job current, int depth);
    cut_seen  = 0;
    cut_depth = depth;
    fork
      send_chan(current, 1'b0);
    join_none
    for (int waited = 0; waited < CutLimit && !cut_seen; waited++) @(posedge clk);
    disable fork;
    cut_depth = -1;
    chan_valid <= 1'b0;
    if (!cut_seen) $fatal(1, "FAIL: no cordic operand reached depth %0d", depth);
    @(posedge clk);
    cut_hold <= 1'b0;
    if (!idle) $fatal(1, "not idle after a flush at cordic depth %0d", depth);
  endtask

  task automatic send_requests(tint_job current);
    foreach (current.request[i]) begin
      request_valid <= 1'b0;
      while ($urandom_range(99) >= current.field[8]) @(posedge clk);
      request_valid <= 1'b1;
      request <= current.request[i];
      @(posedge clk);
      while (!request_ready) @(posedge clk);
    end
    request_valid <= 1'b0;
  endtask

  initial begin
    string stim_path;
    string out_path;
    int expected_responses;
    bit flushed;
    bit in_reset;
    bit immediate;
    bit swept;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    load(stim_path);
    out_file = $fopen(out_path, "w");
    if (out_file == 0) $fatal(1, "cannot open %s", out_path);

    // reset is asserted before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    flush = 1'b0;
    cut_flush = 1'b0;
    cut_hold = 1'b0;
    cut_depth = -1;
    cut_seen = 0;
    swept = 0;
    job = '0;
    chan_valid = 1'b0;
    request_valid = 1'b0;
    ready_percent = 100;
    repeat (3) @(posedge clk);

    expected_responses = 0;
    flushed = 1'b1;
    in_reset = 1'b1;
    foreach (jobs[j]) begin
      tint_job current;
      current = jobs[j];
      job <= '0;
      @(posedge clk);
      job.prb_count <= prb_t'(current.field[0]);
      job.num_positions <= 3'(current.field[1]);
      job.layer_enable <= 4'(current.field[2]);
      job.antenna_enable <= 4'(current.field[3]);
      job.cfo_scale <= 16'(current.field[4]);
      job.prb_start <= prb_t'(current.field[5]);
      ready_percent = $urandom_range(100, 20);
      repeat (2) @(posedge clk);
      // the job's first transfer is offered in the first cycle after a reset
      immediate = in_reset;
      if (in_reset) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
      end
      if (current.field[6] != 0 && $urandom_range(1) == 1) begin
        // reset in mid-traffic, released at the start of the next job
        fork
          send_chan(current, immediate);
          begin
            repeat ($urandom_range(current.chan.size())) @(posedge clk);
            rst_n <= 1'b0;
          end
        join_any
        disable fork;
        rst_n <= 1'b0;
        resets++;
        chan_valid <= 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge clk);
        if (chan_ready) $fatal(1, "ready during reset");
        in_reset = 1'b1;
        flushed  = 1'b1;
      end else if (current.field[6] != 0) begin
        send_chan(current, immediate);
        if ($urandom_range(1) == 1) begin
          repeat ($urandom_range(20)) @(posedge clk);
        end else begin
          // flush while the cordic of the CFO stage holds samples
          for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
            if (dut.u_cfo.cordic_flight_q != '0) break;
            @(posedge clk);
          end
          repeat ($urandom_range(3)) @(posedge clk);
        end
        flush <= 1'b1;
        aborts++;
        @(posedge clk);
        flush <= 1'b0;
        @(posedge clk);
        if (!idle) $fatal(1, "not idle after flush");
        flushed = 1'b1;
      end else begin
        // The first job with two positions is first cut by a flush at each depth of the
        // CFO cordic, and the last flush starts the recorded run.
        if (!swept && !immediate && current.field[1] >= 2) begin
          for (int depth = 0; depth < CordicDepths; depth++) cut_at_depth(current, depth);
          $display("job %0d restarted after a flush at each cordic depth", j);
          swept   = 1;
          flushed = 1;
        end
        // without a flush at the end of the previous job, the unit still serves that job
        // until the first channel transfer, so requests wait for the channel stream
        fork
          send_chan(current, immediate);
          begin
            if (flushed) begin
              repeat ($urandom_range(30)) @(posedge clk);
            end else begin
              @(posedge clk iff (chan_valid && chan_ready));
            end
            send_requests(current);
          end
        join
        expected_responses += current.request.size();
        while (responses < expected_responses) @(posedge clk);
        if (current.field[7] == 0) begin
          $display("service %0d cycles after the last of %0d channel words at one per 12 cycles",
                   sweep_cycles, sweep_words);
        end
        @(posedge clk);
        if (!idle) $fatal(1, "not idle after the last response");
        flushed = $urandom_range(1);
        if (flushed) begin
          flush <= 1'b1;
          @(posedge clk);
          flush <= 1'b0;
        end
      end
    end
    if (in_reset) begin
      rst_n <= 1'b1;
      @(posedge clk);
    end
    if (!swept) $fatal(1, "FAIL: no job with two positions for the cordic depth sweep");
    $fclose(out_file);
    $display("PASS: %0d jobs (%0d flushed and %0d reset in mid-traffic), %0d responses, %0d cycles",
             jobs.size(), aborts, resets, responses, cycles);
    $finish;
  end

  // cycles from the end of estimation until requests are served
  longint unsigned est_cycle;
  longint unsigned sweep_cycles;
  int sweep_words;
  bit sweeping;

  always @(posedge clk) begin
    if (rst_n && chan_valid && chan_ready && chan.last_of_est) begin
      est_cycle = cycles;
      sweeping  = 1'b1;
    end else if (sweeping && request_ready) begin
      sweeping     = 1'b0;
      sweep_cycles = cycles - est_cycle;
      sweep_words  = int'(job.prb_count) * int'(job.num_positions);
    end
  end

  // no transfer is accepted while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && (chan_ready || request_ready || response_valid)) begin
      $fatal(1, "FAIL: handshake active during reset");
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $fatal(1, "FAIL: time-out after %0d cycles with %0d responses", cycles, responses);
    end
  end

endmodule
