module tb_ckd_tdec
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

  localparam int unsigned MaxTransfers = 1 << 17;
  localparam int unsigned TimeoutCycles = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush = 1'b0;
  job_t job;
  logic eq_valid;
  logic eq_ready;
  eq_t  eq_data;
  logic out_valid;
  logic out_ready;
  eq_t  out_data;
  logic idle;

  always #1 clk = !clk;

  // Reset falls at time zero, so the asynchronous clears act before the first
  // edge. A reset that is low from the start has no edge, and the random
  // initial RAM requests would then reach the first edge.
  initial rst_n = 1'b0;

  ckd_tdec #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .job_i      (job),
      .eq_valid_i (eq_valid),
      .eq_ready_o (eq_ready),
      .eq_i       (eq_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data),
      .idle_o     (idle)
  );

  // stimulus of one job
  typedef struct packed {
    logic data;
    logic last_of_symbol;
    logic last_of_job;
    logic [3:0] symbol;
    logic [23:0] sinr;
    logic signed [15:0] i;
    logic signed [15:0] q;
  } transfer_t;

  transfer_t transfers[MaxTransfers];
  int unsigned transfer_count;
  int unsigned job_index;
  int unsigned prbs;
  int unsigned abort_after;
  int unsigned full_rate;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned reset_abort;
  int unsigned gap;
  int stim_fd;
  int out_fd;
  string stim_path;
  string out_path;
  bit failed = 1'b0;

  function automatic report_sums_t sums_of(int unsigned index);
    report_sums_t sums;
    sums = '0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      sums.rsrp[layer] = 48'(index * 977 + layer);
      sums.cfo[layer]  = 32'(index * 31 + layer);
      sums.sinr[layer] = 40'(index * 7 + layer);
    end
    return sums;
  endfunction

  // only layer 0 is passed on, the other layers read as zero
  function automatic report_sums_t layer_zero_sums(int unsigned index);
    report_sums_t all;
    report_sums_t sums;
    all = sums_of(index);
    sums = '0;
    sums.rsrp[0] = all.rsrp[0];
    sums.cfo[0] = all.cfo[0];
    sums.sinr[0] = all.sinr[0];
    return sums;
  endfunction

  function automatic slope_t layer_zero_slope(int unsigned index);
    slope_t slope;
    slope = '0;
    slope.slope[0] = 24'(index * 13);
    return slope;
  endfunction

  function automatic eq_t payload(transfer_t transfer, int unsigned index);
    eq_t value;
    value = '0;
    value.x[0].i = transfer.i;
    value.x[0].q = transfer.q;
    value.sinr[0] = transfer.sinr;
    // other lanes carry junk that must not reach the output
    value.x[1] = 32'hdead_beef;
    value.sinr[2] = 24'h5a5a5a;
    value.symbol = transfer.symbol;
    value.data = transfer.data;
    value.last_of_symbol = transfer.last_of_symbol;
    value.last_of_job = transfer.last_of_job;
    if (transfer.last_of_job) begin
      value.sums = sums_of(index);
      value.slope.slope[0] = 24'(index * 13);
      value.slope.slope[3] = 24'(index * 5 + 1);
    end
    return value;
  endfunction

  // input driver
  int unsigned sent;
  bit sending = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned first_in_cycle;
  longint unsigned last_in_cycle;
  longint unsigned first_out_cycle;
  longint unsigned last_out_cycle;
  int unsigned out_samples;
  int unsigned out_transfers;
  bit job_done;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (eq_valid && eq_ready) begin
      if (transfers[sent].data) begin
        if (first_in_cycle == 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
      end
      sent = sent + 1;
    end
    if (flush || !rst_n) begin
      eq_valid <= 1'b0;
      eq_data  <= '0;
    end else if (!eq_valid || eq_ready) begin
      if (sending && sent < transfer_count &&
          (full_rate != 0 || ($urandom % 100) < valid_percent)) begin
        eq_valid <= 1'b1;
        eq_data  <= payload(transfers[sent], job_index);
      end else begin
        eq_valid <= 1'b0;
        eq_data  <= '0;
      end
    end
  end

  // output monitor
  logic signed [15:0] sample_i;
  logic signed [15:0] sample_q;

  always @(posedge clk) begin
    if (full_rate != 0) begin
      out_ready <= 1'b1;
    end else begin
      out_ready <= ($urandom % 100) < ready_percent;
    end
    if (rst_n && out_valid && out_ready && !flush) begin
      out_transfers = out_transfers + 1;
      if (out_data.data) begin
        if (out_samples == 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        out_samples = out_samples + 1;
      end
      if (abort_after >= transfer_count) begin
        sample_i = out_data.x[0].i;
        sample_q = out_data.x[0].q;
        $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d", job_index, out_data.data,
                  out_data.last_of_symbol, out_data.last_of_job, out_data.symbol, out_data.sinr[0],
                  sample_i, sample_q);
      end
      if (out_data.last_of_job) begin
        job_done = 1'b1;
        if (out_data.sums != layer_zero_sums(
                job_index
            ) || out_data.slope != layer_zero_slope(
                job_index
            )) begin
          $display("ERROR job %0d: sums or slope of layer 0 not passed through", job_index);
          failed = 1'b1;
        end
      end
      if (out_data.x[1] != '0 || out_data.sinr[2] != '0) begin
        $display("ERROR job %0d: layer other than 0 is not zero", job_index);
        failed = 1'b1;
      end
    end
  end

  task automatic read_job(output bit more);
    string keyword;
    int code;
    int data, los, loj, symbol, sinr, i, q;
    more = 1'b0;
    transfer_count = 0;
    code = $fscanf(stim_fd, "%s", keyword);
    if (code != 1) return;
    if (keyword != "job") begin
      $display("ERROR unparsed stimulus keyword %s", keyword);
      failed = 1'b1;
      return;
    end
    code = $fscanf(
        stim_fd,
        "%d %d %d %d %d %d %d %d",
        job_index,
        prbs,
        abort_after,
        full_rate,
        valid_percent,
        ready_percent,
        reset_abort,
        gap
    );
    if (code != 8) begin
      $display("ERROR unparsed job line");
      failed = 1'b1;
      return;
    end
    forever begin
      code = $fscanf(stim_fd, "%s", keyword);
      if (keyword == "end") break;
      code = $fscanf(stim_fd, "%d %d %d %d %d %d %d", data, los, loj, symbol, sinr, i, q);
      if (code != 7) begin
        $display("ERROR unparsed transfer line");
        failed = 1'b1;
        return;
      end
      transfers[transfer_count] = '{
          1'(data),
          1'(los),
          1'(loj),
          4'(symbol),
          24'(sinr),
          16'(i),
          16'(q)
      };
      transfer_count++;
    end
    more = 1'b1;
  endtask

  initial begin
    bit more;
    longint unsigned start;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("ERROR +stim and +out are needed");
      $fatal(1);
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $display("ERROR cannot open %s or %s", stim_path, out_path);
      $fatal(1);
    end
    job = '0;
    job.dfts = 1'b1;
    job.layer_enable = 4'b0001;
    eq_valid = 1'b0;
    eq_data = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    gap = 1;
    forever begin
      bit start_at_once;
      // a job after a zero gap takes the new size and offers data at the next edge
      start_at_once = (gap == 0);
      read_job(more);
      if (!more) break;
      if (!start_at_once) @(posedge clk);
      job.prb_count <= prb_t'(prbs);
      sent = 0;
      out_samples = 0;
      out_transfers = 0;
      first_in_cycle = 0;
      job_done = 1'b0;
      if (!start_at_once) repeat (2) @(posedge clk);
      sending = 1'b1;
      start   = cycle;
      if (abort_after < transfer_count) begin
        // the flush or reset meets the input still offering data
        wait (sent >= abort_after);
        @(negedge clk);
        if (reset_abort != 0) begin
          rst_n = 1'b0;
          @(negedge clk);
          if (eq_ready || out_valid) begin
            $display("ERROR job %0d: handshake active in reset", job_index);
            failed = 1'b1;
          end
          sending = 1'b0;
          rst_n   = 1'b1;
        end else begin
          flush = 1'b1;
          @(negedge clk);
          sending = 1'b0;
          flush   = 1'b0;
        end
        if (!idle) begin
          $display("ERROR job %0d: not idle after the abort", job_index);
          failed = 1'b1;
        end
      end else begin
        while (!job_done && cycle - start < TimeoutCycles) @(posedge clk);
        if (!job_done) begin
          $display("ERROR job %0d: timeout, %0d of %0d transfers sent, %0d samples out", job_index,
                   sent, transfer_count, out_samples);
          failed = 1'b1;
          break;
        end
        sending = 1'b0;
        if (gap != 0) begin
          repeat (2) @(posedge clk);
          if (!idle) begin
            $display("ERROR job %0d: not idle after its last transfer", job_index);
            failed = 1'b1;
          end
        end
        if (full_rate != 0) begin
          $fdisplay(out_fd, "rate %0d %0d %0d %0d %0d", job_index, out_samples,
                    last_out_cycle - first_out_cycle + 1, sent, last_in_cycle - first_in_cycle + 1);
        end
      end
    end
    $fclose(out_fd);
    if (failed) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
