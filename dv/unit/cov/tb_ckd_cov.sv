module tb_ckd_cov
  import ckd_pkg::*;
#(
    parameter int unsigned MaxPrbs = CfgDefault.MaxPrbs
);

  localparam cfg_t Cfg = '{
      NumAntennas: CfgDefault.NumAntennas,
      NumLayers: CfgDefault.NumLayers,
      MaxPrbs: MaxPrbs,
      AddrWidth: CfgDefault.AddrWidth,
      IdWidth: CfgDefault.IdWidth,
      QueueDepth: CfgDefault.QueueDepth,
      MaxReads: CfgDefault.MaxReads,
      MaxWrites: CfgDefault.MaxWrites
  };
  localparam longint unsigned CycleLimit = 2_000_000;
  localparam int unsigned JobFields = 14;
  localparam int unsigned RecipDepths = 6;
  localparam int unsigned CutLimit = 20000;

  class cov_job;
    longint field[JobFields];
    resid_est_t entry[$];
    cov_req_t request[$];
  endclass

  logic clk;
  logic rst_n;
  logic flush;
  logic cut_flush;
  logic cut_hold;
  job_t job;
  logic resid_valid;
  logic resid_ready;
  resid_est_t resid;
  logic request_valid;
  logic request_ready;
  cov_req_t request;
  logic response_valid;
  logic response_ready;
  cov_rsp_t response;
  logic idle;

  ckd_cov #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush || cut_flush),
      .job_i            (job),
      .resid_est_valid_i(resid_valid && !cut_hold),
      .resid_est_ready_o(resid_ready),
      .resid_est_i      (resid),
      .cov_req_valid_i  (request_valid),
      .cov_req_ready_o  (request_ready),
      .cov_req_i        (request),
      .cov_rsp_valid_o  (response_valid),
      .cov_rsp_ready_i  (response_ready),
      .cov_rsp_o        (response),
      .idle_o           (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Depth 0 is a sample count at the input of the reciprocal, depth d one in its valid
  // stage d - 1. The flush is raised between clock edges, so it acts on the edge that
  // would have moved the operand on, and the residual stream is held from then on.
  int cut_depth;
  bit cut_seen;

  function automatic bit recip_at_depth(int depth);
    if (depth == 0) return dut.u_recip.en_i && dut.u_recip.valid_i;
    return dut.u_recip.valid_q[depth-1];
  endfunction

  always @(negedge clk) begin
    cut_flush <= 1'b0;
    if (cut_depth >= 0 && !cut_seen && recip_at_depth(cut_depth)) begin
      cut_flush <= 1'b1;
      cut_hold  <= 1'b1;
      cut_seen  <= 1'b1;
    end
  end

  cov_job jobs[$];
  int out_file;
  longint unsigned cycles;
  int responses;
  int resets;
  int aborts;

  function automatic void load(string path);
    int file;
    string line;
    string kind;
    cov_job current;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "J") begin
        current = new();
        if ($sscanf(
                line,
                "J %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                current.field[0],
                current.field[1],
                current.field[2],
                current.field[3],
                current.field[4],
                current.field[5],
                current.field[6],
                current.field[7],
                current.field[8],
                current.field[9],
                current.field[10],
                current.field[11],
                current.field[12],
                current.field[13]
            ) != JobFields)
          $fatal(1, "unparsed job line: %s", line);
        jobs.push_back(current);
      end else if (kind == "E") begin
        resid_est_t value;
        if ($sscanf(line, "E %h", value) != 1) $fatal(1, "unparsed residual line: %s", line);
        current.entry.push_back(value);
      end else if (kind == "R") begin
        cov_req_t value;
        if ($sscanf(line, "R %h", value) != 1) $fatal(1, "unparsed request line: %s", line);
        current.request.push_back(value);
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

  task automatic send_entries(cov_job current, bit immediate);
    foreach (current.entry[i]) begin
      resid_valid <= 1'b0;
      while (!(immediate && i == 0) && $urandom_range(99) >= current.field[12]) @(posedge clk);
      resid_valid <= 1'b1;
      resid <= current.entry[i];
      @(posedge clk);
      while (!resid_ready) @(posedge clk);
    end
    resid_valid <= 1'b0;
    resid <= resid_est_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // the job's residual stream, cut by a flush with a reciprocal operand at the given depth
  task automatic cut_at_depth(cov_job current, int depth);
    cut_seen  = 0;
    cut_depth = depth;
    fork
      send_entries(current, 1'b0);
    join_none
    for (int waited = 0; waited < CutLimit && !cut_seen; waited++) @(posedge clk);
    disable fork;
    cut_depth = -1;
    resid_valid <= 1'b0;
    if (!cut_seen) $fatal(1, "FAIL: no reciprocal operand reached depth %0d", depth);
    @(posedge clk);
    cut_hold <= 1'b0;
    if (!idle) $fatal(1, "not idle after a flush at reciprocal depth %0d", depth);
  endtask

  task automatic send_requests(cov_job current);
    foreach (current.request[i]) begin
      request_valid <= 1'b0;
      while ($urandom_range(99) >= current.field[13]) @(posedge clk);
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
    resid_valid = 1'b0;
    request_valid = 1'b0;
    ready_percent = 100;
    repeat (3) @(posedge clk);

    expected_responses = 0;
    flushed = 1'b1;
    in_reset = 1'b1;
    foreach (jobs[j]) begin
      cov_job current;
      current = jobs[j];
      job <= '0;
      @(posedge clk);
      job.prb_start <= prb_t'(current.field[0]);
      job.prb_count <= prb_t'(current.field[1]);
      job.dmrs_type2 <= current.field[2] != 0;
      job.cdm_no_data <= 2'(current.field[3]);
      job.double_symbol <= current.field[4] != 0;
      job.num_positions <= 3'(current.field[5]);
      job.cov_group_log2 <= 3'(current.field[6]);
      job.diag_load <= 32'(current.field[7]);
      job.layer_enable <= 4'(current.field[8]);
      job.antenna_enable <= 4'(current.field[9]);
      job.dfts <= current.field[10] != 0;
      ready_percent = $urandom_range(100, 20);
      repeat (2) @(posedge clk);
      // the job's first transfer is offered in the first cycle after a reset
      immediate = in_reset;
      if (in_reset) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
      end
      if (current.field[11] != 0 && $urandom_range(1) == 1) begin
        // reset in mid-traffic, released at the start of the next job
        fork
          send_entries(current, immediate);
          begin
            repeat ($urandom_range(current.entry.size())) @(posedge clk);
            rst_n <= 1'b0;
          end
        join_any
        disable fork;
        rst_n <= 1'b0;
        resets++;
        resid_valid <= 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge clk);
        if (resid_ready) $fatal(1, "ready during reset");
        in_reset = 1'b1;
        flushed  = 1'b1;
      end else if (current.field[11] != 0) begin
        send_entries(current, immediate);
        repeat ($urandom_range(20)) @(posedge clk);
        flush <= 1'b1;
        aborts++;
        @(posedge clk);
        flush <= 1'b0;
        @(posedge clk);
        if (!idle) $fatal(1, "not idle after flush");
        flushed = 1'b1;
      end else begin
        // The first job that starts with no reset is first cut by a flush at each depth of
        // the reciprocal, and the last flush starts the recorded run.
        if (!swept && !immediate) begin
          for (int depth = 0; depth < RecipDepths; depth++) cut_at_depth(current, depth);
          $display("job %0d restarted after a flush at each reciprocal depth", j);
          swept   = 1;
          flushed = 1;
        end
        // without a flush at the end of the previous job, the unit still serves that job
        // until the first residual, so requests wait for the residual stream
        fork
          send_entries(current, immediate);
          begin
            if (flushed) begin
              repeat ($urandom_range(30)) @(posedge clk);
            end else begin
              @(posedge clk iff (resid_valid && resid_ready));
            end
            send_requests(current);
          end
        join
        expected_responses += current.request.size();
        while (responses < expected_responses) @(posedge clk);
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
    if (!swept) $fatal(1, "FAIL: no job for the reciprocal depth sweep");
    $fclose(out_file);
    $display("PASS: %0d jobs (%0d flushed and %0d reset in mid-traffic), %0d responses, %0d cycles",
             jobs.size(), aborts, resets, responses, cycles);
    $finish;
  end

  // no transfer is accepted while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && (resid_ready || request_ready || response_valid)) begin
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
