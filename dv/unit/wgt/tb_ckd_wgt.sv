module tb_ckd_wgt;
  import ckd_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned JobTimeout = 200000;
  localparam int unsigned MaxInterval = 32;
  localparam int unsigned IdleWait = 200;
  localparam int unsigned RecipDepths = 6;

  typedef struct {
    cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] h;
    phase16_t [MaxLayers-1:0] cfo;
  } chan_entry_t;

  logic clk;
  logic rst_n;
  logic flush;
  job_t job;
  logic chan_rsp_valid;
  logic chan_rsp_ready;
  chan_rsp_t chan_rsp;
  logic cov_rsp_valid;
  logic cov_rsp_ready;
  cov_rsp_t cov_rsp;
  logic chan_req_valid;
  logic chan_req_ready;
  chan_req_t chan_req;
  logic cov_req_valid;
  logic cov_req_ready;
  cov_req_t cov_req;
  logic weights_valid;
  logic weights_ready;
  weights_t weights;
  logic [1:0] bank_busy;
  logic idle;

  ckd_wgt #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .chan_rsp_valid_i(chan_rsp_valid),
      .chan_rsp_ready_o(chan_rsp_ready),
      .chan_rsp_i      (chan_rsp),
      .cov_rsp_valid_i (cov_rsp_valid),
      .cov_rsp_ready_o (cov_rsp_ready),
      .cov_rsp_i       (cov_rsp),
      .chan_req_valid_o(chan_req_valid),
      .chan_req_ready_i(chan_req_ready),
      .chan_req_o      (chan_req),
      .cov_req_valid_o (cov_req_valid),
      .cov_req_ready_i (cov_req_ready),
      .cov_req_o       (cov_req),
      .weights_valid_o (weights_valid),
      .weights_ready_i (weights_ready),
      .weights_o       (weights),
      .bank_busy_i     (bank_busy),
      .idle_o          (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // job tables
  chan_entry_t chan_table[int];
  cov_rsp_t cov_table[int];
  slope_t job_slope;
  logic [MaxLayers-1:0][47:0] job_rsrp;
  logic [MaxLayers-1:0][31:0] job_cfo;
  int full_rate;
  int percent;
  int out_file;
  int errors;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // request and response models
  chan_req_t chan_queue[$];
  cov_req_t cov_queue[$];
  int chan_delay;
  int cov_delay;

  function automatic bit chance();
    return full_rate != 0 || ($urandom_range(99) < percent);
  endfunction

  always @(posedge clk) begin
    chan_req_ready <= chance();
    cov_req_ready  <= chance();
    weights_ready  <= chance();
  end

  // responses in request order after a random delay, held until taken
  always @(posedge clk) begin
    if (chan_req_valid && chan_req_ready) begin
      chan_queue.push_back(chan_req);
    end
    if (flush || !rst_n) begin
      chan_queue.delete();
      chan_rsp_valid <= 1'b0;
    end else if (chan_rsp_valid && chan_rsp_ready) begin
      chan_rsp_valid <= 1'b0;
      void'(chan_queue.pop_front());
      chan_delay <= full_rate != 0 ? 0 : $urandom_range(6);
    end else if (!chan_rsp_valid && chan_queue.size() > 0) begin
      if (chan_delay > 0) begin
        chan_delay <= chan_delay - 1;
      end else begin
        chan_req_t request;
        int key;
        request = chan_queue[0];
        key = int'(request.segment) * 512 + int'(request.prb);
        if (!chan_table.exists(key)) begin
          $error("tb: channel request for position %0d prb %0d not in the stimulus",
                 request.segment, request.prb);
          errors++;
          void'(chan_queue.pop_front());
        end else begin
          chan_rsp.h <= chan_table[key].h;
          chan_rsp.cfo <= chan_table[key].cfo;
          chan_rsp.first <= request.first;
          chan_rsp.slope <= request.first ? job_slope : slope_t'($urandom());
          chan_rsp.sums.rsrp <= job_rsrp;
          chan_rsp.sums.cfo <= job_cfo;
          chan_rsp.sums.sinr <= '0;
          chan_rsp_valid <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cov_req_valid && cov_req_ready) begin
      cov_queue.push_back(cov_req);
    end
    if (flush || !rst_n) begin
      cov_queue.delete();
      cov_rsp_valid <= 1'b0;
    end else if (cov_rsp_valid && cov_rsp_ready) begin
      cov_rsp_valid <= 1'b0;
      void'(cov_queue.pop_front());
      cov_delay <= full_rate != 0 ? 0 : $urandom_range(6);
    end else if (!cov_rsp_valid && cov_queue.size() > 0) begin
      if (cov_delay > 0) begin
        cov_delay <= cov_delay - 1;
      end else if (!cov_table.exists(int'(cov_queue[0].group))) begin
        $error("tb: covariance request for group %0d not in the stimulus", cov_queue[0].group);
        errors++;
        void'(cov_queue.pop_front());
      end else begin
        cov_rsp <= cov_table[int'(cov_queue[0].group)];
        cov_rsp_valid <= 1'b1;
      end
    end
  end

  // weight bank model: busy from the first prb of a segment until its data has gone
  int bank_release[2];
  bit bank_open[2];
  longint unsigned last_prb_cycle;
  int max_interval;
  int prb_transfers;
  bit job_done;
  bit recording;

  always @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (bank_release[b] > 0) begin
        bank_release[b] <= bank_release[b] - 1;
        if (bank_release[b] == 1) begin
          bank_busy[b] <= 1'b0;
        end
      end
    end
    if (weights_valid && weights_ready) begin
      automatic int b = int'(weights.bank);
      if (!weights.header) begin
        if (!bank_open[b]) begin
          if (bank_busy[b]) begin
            $error("tb: first prb of a segment written into busy bank %0d", b);
            errors++;
          end
          bank_open[b] <= 1'b1;
          bank_busy[b] <= 1'b1;
          bank_release[b] <= 0;
        end else if (full_rate != 0 && cycle - last_prb_cycle > longint'(max_interval)) begin
          max_interval <= int'(cycle - last_prb_cycle);
        end
        last_prb_cycle <= cycle;
        prb_transfers++;
        if (recording) begin
          write_prb();
        end
      end else begin
        bank_open[b] <= 1'b0;
        bank_release[b] <= full_rate != 0 ? 1 : $urandom_range(300, 1);
        if (recording) begin
          write_header();
        end
        if (weights.last) begin
          job_done <= 1'b1;
        end
      end
    end
  end

  task automatic write_prb();
    $fwrite(out_file, "prb %0d %0d", weights.bank, weights.prb);
    for (int l = 0; l < MaxLayers; l++) begin
      shortint cfo;
      cfo = weights.cfo[l];
      $fwrite(out_file, " %0d %0d %0d %0d %0d", weights.w_exp[l], weights.inv_beta[l],
              weights.inv_beta_exp[l], weights.sinr[l], cfo);
      for (int a = 0; a < MaxAntennas; a++) begin
        shortint re;
        shortint im;
        re = weights.w[l][a].i;
        im = weights.w[l][a].q;
        $fwrite(out_file, " %0d %0d", re, im);
      end
    end
    $fwrite(out_file, "\n");
  endtask

  task automatic write_header();
    $fwrite(out_file, "header %0d %0d %0d %0d %0d", weights.bank, weights.last,
            weights.inv_beta[0], weights.inv_beta_exp[0], weights.sinr[0]);
    for (int l = 0; l < MaxLayers; l++) begin
      int slope;
      slope = weights.slope.slope[l];
      $fwrite(out_file, " %0d", slope);
    end
    $fwrite(out_file, " %0d", weights.position_time2);
    for (int l = 0; l < MaxLayers; l++) begin
      $fwrite(out_file, " %0d", weights.sums.rsrp[l]);
    end
    for (int l = 0; l < MaxLayers; l++) begin
      int cfo_sum;
      cfo_sum = weights.sums.cfo[l];
      $fwrite(out_file, " %0d", cfo_sum);
    end
    for (int l = 0; l < MaxLayers; l++) begin
      $fwrite(out_file, " %0d", weights.sums.sinr[l]);
    end
    $fwrite(out_file, "\n");
  endtask

  // flush, then check that nothing of the unit's job state is left
  task automatic restart_job();
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    #1;
    if (!idle) begin
      $error("tb: unit not idle after a flush");
      errors++;
    end
    job_done = 0;
    max_interval = 0;
    prb_transfers = 0;
  endtask

  // job tables of the job before, for the switch in mid-solve
  chan_entry_t previous_chan[int];
  cov_rsp_t previous_cov[int];
  job_t previous_job;
  slope_t previous_slope;
  logic [MaxLayers-1:0][47:0] previous_rsrp;
  logic [MaxLayers-1:0][31:0] previous_cfo;
  int previous_full_rate;

  task automatic keep_previous();
    previous_chan = chan_table;
    previous_cov = cov_table;
    previous_job = job;
    previous_slope = job_slope;
    previous_rsrp = job_rsrp;
    previous_cfo = job_cfo;
    previous_full_rate = full_rate;
  endtask

  // The job before is run again and flushed in mid-solve, and the flush cycle
  // already carries the new job, so no idle cycle with the old layer enables
  // lies between them. The layers that the new job disables must hold their
  // pair operands from here on (assertion pair_operand_held).
  task automatic switch_in_mid_solve(int jobs);
    chan_entry_t next_chan[int];
    cov_rsp_t next_cov[int];
    job_t next_job;
    slope_t next_slope;
    logic [MaxLayers-1:0][47:0] next_rsrp;
    logic [MaxLayers-1:0][31:0] next_cfo;
    int next_full_rate;
    int wait_cycles;
    next_chan = chan_table;
    next_cov = cov_table;
    next_job = job;
    next_slope = job_slope;
    next_rsrp = job_rsrp;
    next_cfo = job_cfo;
    next_full_rate = full_rate;
    chan_table = previous_chan;
    cov_table = previous_cov;
    job = previous_job;
    job_slope = previous_slope;
    job_rsrp = previous_rsrp;
    job_cfo = previous_cfo;
    full_rate = previous_full_rate;
    recording = 0;
    restart_job();
    wait_cycles = 0;
    while (prb_transfers == 0 && wait_cycles < JobTimeout) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (prb_transfers == 0) begin
      $error("tb: job before %0d sent no prb to be cut", jobs);
      errors++;
    end
    repeat ($urandom_range(31)) @(posedge clk);
    if ((previous_job.layer_enable & ~next_job.layer_enable) == '0) begin
      $error("tb: job %0d disables no layer of the job before", jobs);
      errors++;
    end
    $display("tb: job before %0d flushed after %0d prb transfers, layers %b to %b", jobs,
             prb_transfers, previous_job.layer_enable, next_job.layer_enable);
    @(posedge clk);
    flush <= 1'b1;
    job   <= next_job;
    chan_table = next_chan;
    cov_table = next_cov;
    job_slope = next_slope;
    job_rsrp = next_rsrp;
    job_cfo = next_cfo;
    full_rate = next_full_rate;
    @(posedge clk);
    flush <= 1'b0;
    #1;
    if (!idle) begin
      $error("tb: unit not idle after a flush");
      errors++;
    end
    release_banks();
  endtask

  // Depth 0 is an operand at the input of a reciprocal, depth d one in its valid stage
  // d - 1. Leaf 0 is the reciprocal of the LDL pivots, 1 that of the output stage in a
  // solve and 2 the same one in the segment mean.
  function automatic bit recip_at_depth(int leaf, int depth);
    logic enable;
    logic valid;
    logic [RecipDepths-2:0] stages;
    if (leaf == 0) begin
      enable = dut.u_ldl.u_recip.en_i;
      valid  = dut.u_ldl.u_recip.valid_i;
      stages = dut.u_ldl.u_recip.valid_q;
    end else begin
      if ((leaf == 2) != dut.u_out.mean_run) return 0;
      enable = dut.u_out.u_recip.en_i;
      valid  = dut.u_out.u_recip.valid_i;
      stages = dut.u_out.u_recip.valid_q;
    end
    return (depth == 0) ? (enable && valid) : stages[depth-1];
  endfunction

  // The job is started again after a flush with an operand at each depth of each
  // reciprocal in turn, and the last flush starts the recorded run, so a result left
  // in a reciprocal would meet the first solves of that run.
  task automatic cut_at_depths(int jobs);
    int leaves;
    bit reached;
    leaves = job.dfts ? 3 : 2;
    recording = 0;
    restart_job();
    for (int leaf = 0; leaf < leaves; leaf++) begin
      for (int depth = 0; depth < RecipDepths; depth++) begin
        reached = 0;
        for (int waited = 0; waited < JobTimeout && !reached; waited++) begin
          @(negedge clk);
          reached = recip_at_depth(leaf, depth);
        end
        if (!reached) begin
          $error("tb: job %0d has no operand at depth %0d of reciprocal %0d", jobs, depth, leaf);
          errors++;
        end
        flush = 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        #1;
        recording = (leaf == leaves - 1) && (depth == RecipDepths - 1);
        if (!idle) begin
          $error("tb: unit not idle after a flush");
          errors++;
        end
        job_done = 0;
        max_interval = 0;
        prb_transfers = 0;
        release_banks();
      end
    end
    $display("tb: job %0d restarted after a flush at each depth of %0d reciprocals", jobs, leaves);
  endtask

  // every bank is released before the next job
  task automatic release_banks();
    repeat (2) @(posedge clk);
    bank_busy <= '0;
    bank_release <= '{0, 0};
    bank_open <= '{0, 0};
  endtask

  // stimulus
  task automatic read_job(int file, output bit have_job);
    string word;
    int count;
    int value;
    int fields[8];
    int time2[4];
    have_job = 0;
    chan_table.delete();
    cov_table.delete();
    forever begin
      count = $fscanf(file, "%s", word);
      if (count != 1) begin
        $fatal(1, "tb: stimulus ended without end");
      end
      if (word == "end") begin
        return;
      end else if (word == "run") begin
        have_job = 1;
        return;
      end else if (word == "job") begin
        for (int n = 0; n < 8; n++) void'($fscanf(file, "%d", fields[n]));
        for (int n = 0; n < 4; n++) void'($fscanf(file, "%d", time2[n]));
        job = '0;
        job.antenna_enable = fields[0][MaxAntennas-1:0];
        job.layer_enable = fields[1][MaxLayers-1:0];
        job.num_antennas = 3'($countones(fields[0]));
        job.num_layers = 3'($countones(fields[1]));
        job.prb_count = prb_t'(fields[2]);
        job.prb_start = prb_t'($urandom_range(CarrierPrbs - fields[2]));
        job.dmrs_scale = 16'(fields[3]);
        job.cov_group_log2 = 3'(fields[4]);
        job.num_positions = 3'(4);
        for (int p = 0; p < 4; p++) begin
          job.position_time2[p] = 5'(time2[p]);
        end
        // a data symbol per used position, in position order, and two unused positions
        for (int p = 0; p < 4; p++) begin
          job.symbol_map[2*p].dmrs = 1'b1;
          job.symbol_map[2*p].position = position_t'(p);
          if (fields[5][p]) begin
            job.symbol_map[2*p+1].data = 1'b1;
            job.symbol_map[2*p+1].position = position_t'(p);
          end
        end
        full_rate = fields[6];
        job.dfts  = fields[7][0];
        percent   = $urandom_range(90, 40);
      end else if (word == "slope") begin
        for (int l = 0; l < MaxLayers; l++) begin
          void'($fscanf(file, "%d", value));
          job_slope.slope[l] = phase24_t'(value);
        end
      end else if (word == "sums") begin
        longint big;
        for (int l = 0; l < MaxLayers; l++) begin
          void'($fscanf(file, "%d", big));
          job_rsrp[l] = 48'(big);
        end
        for (int l = 0; l < MaxLayers; l++) begin
          void'($fscanf(file, "%d", value));
          job_cfo[l] = 32'(value);
        end
      end else if (word == "cov") begin
        cov_rsp_t entry;
        int group;
        longint re;
        longint im;
        void'($fscanf(file, "%d", group));
        for (int a = 0; a < MaxAntennas; a++) begin
          void'($fscanf(file, "%d", re));
          entry.diag[a] = 32'(re);
        end
        for (int n = 0; n < 6; n++) begin
          void'($fscanf(file, "%d %d", re, im));
          entry.offdiag[n] = {32'(im), 32'(re)};
        end
        cov_table[group] = entry;
      end else if (word == "chan") begin
        chan_entry_t entry;
        int position;
        int prb;
        int re;
        int im;
        void'($fscanf(file, "%d %d", position, prb));
        for (int l = 0; l < MaxLayers; l++) begin
          for (int a = 0; a < MaxAntennas; a++) begin
            void'($fscanf(file, "%d %d", re, im));
            entry.h[l][a].i = 16'(re);
            entry.h[l][a].q = 16'(im);
          end
        end
        for (int l = 0; l < MaxLayers; l++) begin
          void'($fscanf(file, "%d", value));
          entry.cfo[l] = 16'(value);
        end
        chan_table[position*512+prb] = entry;
      end else begin
        $fatal(1, "tb: unknown stimulus line %s", word);
      end
    end
  endtask

  initial begin
    string stim_path;
    string out_path;
    int stim_file;
    bit have_job;
    int jobs;
    int wait_cycles;
    errors = 0;
    jobs   = 0;
    cycle  = 0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "tb: +stim and +out are needed");
    end
    stim_file = $fopen(stim_path, "r");
    out_file  = $fopen(out_path, "w");
    if (stim_file == 0 || out_file == 0) begin
      $fatal(1, "tb: cannot open the stimulus or the output");
    end
    rst_n = 1'b0;
    flush = 1'b0;
    job = '0;
    chan_rsp_valid = 1'b0;
    cov_rsp_valid = 1'b0;
    chan_req_ready = 1'b0;
    cov_req_ready = 1'b0;
    weights_ready = 1'b0;
    bank_busy = '0;
    bank_open = '{0, 0};
    bank_release = '{0, 0};
    full_rate = 0;
    percent = 50;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    forever begin
      keep_previous();
      read_job(stim_file, have_job);
      if (!have_job) begin
        break;
      end
      jobs++;
      if (jobs == 3) begin
        switch_in_mid_solve(jobs);
      end
      // the third job is first cut by a flush and the fourth by a reset, in mid-traffic
      if (jobs == 3 || jobs == 4) begin
        recording = 0;
        restart_job();
        repeat ($urandom_range(600, 60)) @(posedge clk);
        if (jobs == 3) begin
          $display("tb: job %0d flushed after %0d prb transfers", jobs, prb_transfers);
          // flush before the bank model is cleared, so that no transfer of the
          // cut job marks a bank busy again
          restart_job();
        end else begin
          $display("tb: job %0d reset after %0d prb transfers", jobs, prb_transfers);
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
        end
        release_banks();
      end
      recording = 1;
      if (jobs == 2 || jobs == 6) begin
        cut_at_depths(jobs);
      end else begin
        restart_job();
      end
      wait_cycles = 0;
      while (!job_done && wait_cycles < JobTimeout) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (!job_done) begin
        $error("tb: job %0d timed out after %0d prb transfers", jobs, prb_transfers);
        errors++;
        break;
      end
      if (full_rate != 0) begin
        $display("tb: job %0d, %0d prb transfers, longest interval %0d cycles", jobs,
                 prb_transfers, max_interval);
        if (max_interval > MaxInterval || max_interval == 0) begin
          $error("tb: initiation interval %0d above %0d cycles", max_interval, MaxInterval);
          errors++;
        end
      end
      wait_cycles = 0;
      while (!idle && wait_cycles < IdleWait) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (!idle) begin
        $error("tb: unit not idle after job %0d", jobs);
        errors++;
      end
      release_banks();
    end
    $fclose(out_file);
    if (errors == 0 && jobs > 0) begin
      $display("PASS %0d jobs", jobs);
    end else begin
      $display("FAIL %0d errors in %0d jobs", errors, jobs);
    end
    $finish;
  end

endmodule
