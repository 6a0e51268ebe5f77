module tb_ckd_fint;
  import ckd_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned JobFields = 20;
  localparam int unsigned CoefWords = FirSets * FirTaps;
  localparam int unsigned DrainTimeout = 20000;
  localparam longint unsigned CycleLimit = 5_000_000;
  // cycles by which the last estimate may trail an ideal unit without filter latency
  localparam int unsigned LatencyLimit = 48;
  // cycles from the end of a job until the unit reports idle
  localparam int unsigned IdleCycles = 8;

  // job line fields
  localparam int unsigned FieldIndex = 0;
  localparam int unsigned FieldType2 = 1;
  localparam int unsigned FieldDouble = 2;
  localparam int unsigned FieldCdm = 3;
  localparam int unsigned FieldPrbStart = 4;
  localparam int unsigned FieldPrbCount = 5;
  localparam int unsigned FieldPositions = 6;
  localparam int unsigned FieldLayers = 7;
  localparam int unsigned FieldAntennas = 8;
  localparam int unsigned FieldLsCount = 9;
  localparam int unsigned FieldResidCount = 10;
  localparam int unsigned FieldChanCount = 11;
  localparam int unsigned FieldStop = 12;
  localparam int unsigned FieldStopAfter = 13;
  localparam int unsigned FieldFullRate = 14;
  localparam int unsigned FieldIdeal = 15;
  localparam int unsigned FieldDelta = 16;

  class fint_job;
    int field[JobFields];
    coef_bank_t coef;
    ls_t ls[$];
    int ls_time[$];
    int ls_need[$];
    resid_t resid[$];
    int resid_time[$];
    int resid_need[$];
    int pass1_count;
    int ls_valid_percent;
    int resid_valid_percent;
    int slope_ready_percent;
    int chan_ready_percent;
    int est_ready_percent;
  endclass

  logic clk;
  logic rst_n;
  logic flush;
  job_t job;
  logic ls_valid;
  logic ls_ready;
  ls_t ls;
  logic resid_valid;
  logic resid_ready;
  resid_t resid;
  logic slope_valid;
  logic slope_ready;
  slope_t slope;
  logic est_valid;
  logic est_ready;
  resid_est_t est;
  logic chan_valid;
  logic chan_ready;
  chan_t chan;
  logic idle;

  ckd_fint #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .job_i            (job),
      .ls_valid_i       (ls_valid),
      .ls_ready_o       (ls_ready),
      .ls_i             (ls),
      .resid_valid_i    (resid_valid),
      .resid_ready_o    (resid_ready),
      .resid_i          (resid),
      .slope_valid_o    (slope_valid),
      .slope_ready_i    (slope_ready),
      .slope_o          (slope),
      .resid_est_valid_o(est_valid),
      .resid_est_ready_i(est_ready),
      .resid_est_o      (est),
      .chan_valid_o     (chan_valid),
      .chan_ready_i     (chan_ready),
      .chan_o           (chan),
      .idle_o           (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  fint_job jobs[$];
  fint_job current;
  int job_index;
  bit running;
  int ls_sent;
  int resid_sent;
  int slope_count;
  int chan_count;
  int est_count;
  longint unsigned pass1_start;
  longint unsigned pass2_start;
  bit pass2_open;
  int resid_stalls;
  longint unsigned last_est_cycle;
  longint ls_lag_max;
  int held_max;
  int out_file;
  longint unsigned cycles;

  function automatic logic [31:0] hex_word(string text);
    logic [31:0] value;
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  // stimulus file
  function automatic void load(string path);
    int file;
    string line;
    string kind;
    fint_job entry_job;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "J") begin
        entry_job = new();
        if ($sscanf(
                line,
                "J %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                entry_job.field[0],
                entry_job.field[1],
                entry_job.field[2],
                entry_job.field[3],
                entry_job.field[4],
                entry_job.field[5],
                entry_job.field[6],
                entry_job.field[7],
                entry_job.field[8],
                entry_job.field[9],
                entry_job.field[10],
                entry_job.field[11],
                entry_job.field[12],
                entry_job.field[13],
                entry_job.field[14],
                entry_job.field[15],
                entry_job.field[16],
                entry_job.field[17],
                entry_job.field[18],
                entry_job.field[19]
            ) != JobFields)
          $fatal(1, "unparsed job line: %s", line);
        entry_job.pass1_count = 0;
        jobs.push_back(entry_job);
      end else if (kind == "K") begin
        int offset;
        offset = 2;
        for (int unsigned w = 0; w < CoefWords; w++) begin
          logic [15:0] value;
          if ($sscanf(line.substr(offset, offset + 3), "%h", value) != 1)
            $fatal(1, "unparsed coefficient line: %s", line);
          entry_job.coef[w/FirTaps][w%FirTaps] = value;
          offset += 5;
        end
      end else if (kind == "L") begin
        int pass_value, position, index, prb, first, last, last_of_pass, time_value, need;
        int  offset;
        ls_t item;
        if ($sscanf(
                line,
                "L %d %d %d %d %d %d %d %d %d",
                pass_value,
                position,
                index,
                prb,
                first,
                last,
                last_of_pass,
                time_value,
                need
            ) != 9)
          $fatal(1, "unparsed LS line: %s", line);
        item = '0;
        item.pass = pass_value == 0 ? PassEst1 : PassEst2;
        item.position = position_t'(position);
        item.index = PilotIndexWidth'(index);
        item.prb = prb_t'(prb);
        item.first = first[0];
        item.last = last[0];
        item.last_of_pass = last_of_pass[0];
        offset = line.len() - 1 - 9 * MaxLayers * MaxAntennas;
        for (int l = 0; l < MaxLayers; l++) begin
          for (int a = 0; a < MaxAntennas; a++) begin
            item.h[l][a] = hex_word(line.substr(offset + 1, offset + 8));
            offset += 9;
          end
        end
        entry_job.ls.push_back(item);
        entry_job.ls_time.push_back(time_value);
        entry_job.ls_need.push_back(need);
        if (pass_value == 0) entry_job.pass1_count++;
      end else if (kind == "R") begin
        int time_value, need, position, second, last, last_of_pass, sc, symbol;
        logic [31:0] y[MaxAntennas];
        logic [11:0] pilot_bits;
        logic [31:0] seq_value;
        resid_t item;
        if ($sscanf(
                line,
                "R %d %d %d %d %d %d %d %d %h %h %h %h %h %h",
                time_value,
                need,
                position,
                second,
                last,
                last_of_pass,
                sc,
                symbol,
                y[0],
                y[1],
                y[2],
                y[3],
                pilot_bits,
                seq_value
            ) != 14)
          $fatal(1, "unparsed residual line: %s", line);
        item = '0;
        foreach (y[a]) item.y[a] = y[a];
        for (int l = 0; l < MaxLayers; l++) begin
          item.pilot[l].present = pilot_bits[3*l+2];
          item.pilot[l].neg_i   = pilot_bits[3*l+1];
          item.pilot[l].neg_q   = pilot_bits[3*l];
        end
        item.seq_value = seq_value;
        item.sc = sc_t'(sc);
        item.symbol = symbol_t'(symbol);
        item.second = second[0];
        item.position = position_t'(position);
        item.last = last[0];
        item.last_of_pass = last_of_pass[0];
        entry_job.resid.push_back(item);
        entry_job.resid_time.push_back(time_value);
        entry_job.resid_need.push_back(need);
      end else if (kind != "Z") begin
        $fatal(1, "unparsed line: %s", line);
      end
    end
    $fclose(file);
  endfunction

  function automatic string cplx_hex(cplx16_t value);
    return $sformatf("%08x", value);
  endfunction

  function automatic string lanes_hex(cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] h);
    string text;
    text = "";
    for (int l = 0; l < MaxLayers; l++) begin
      for (int a = 0; a < MaxAntennas; a++) begin
        text = {text, " ", cplx_hex(h[l][a])};
      end
    end
    return text;
  endfunction

  function automatic string slope_hex(slope_t value);
    string text;
    text = "";
    for (int l = 0; l < MaxLayers; l++) begin
      logic [23:0] word;
      word = value.slope[l];
      text = {text, (l == 0) ? "" : " ", $sformatf("%06x", word)};
    end
    return text;
  endfunction

  function automatic string resid_fields(resid_t value);
    logic [11:0] bits;
    for (int l = 0; l < MaxLayers; l++) begin
      bits[3*l+:3] = {value.pilot[l].present, value.pilot[l].neg_i, value.pilot[l].neg_q};
    end
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d %s %s %s %s %03x %s",
        value.position,
        value.second,
        value.last,
        value.last_of_pass,
        value.sc,
        value.symbol,
        cplx_hex(
            value.y[0]
        ),
        cplx_hex(
            value.y[1]
        ),
        cplx_hex(
            value.y[2]
        ),
        cplx_hex(
            value.y[3]
        ),
        bits,
        cplx_hex(
            value.seq_value
        )
    );
  endfunction

  // an item is offered once the other stream has caught up and, at full rate,
  // once its grid time has come
  function automatic bit ls_eligible(int index);
    longint unsigned start;
    if (index >= current.ls.size()) return 1'b0;
    if (index >= current.pass1_count && !pass2_open) return 1'b0;
    if (resid_sent < current.ls_need[index]) return 1'b0;
    if (current.field[FieldFullRate] != 0) begin
      start = (index < current.pass1_count) ? pass1_start : pass2_start;
      if (cycles < start + longint'(current.ls_time[index])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit resid_eligible(int index);
    if (index >= current.resid.size()) return 1'b0;
    if (!pass2_open) return 1'b0;
    if (ls_sent < current.resid_need[index]) return 1'b0;
    if (current.field[FieldFullRate] != 0 &&
        cycles < pass2_start + longint'(current.resid_time[index])) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // drivers and monitors
  always @(posedge clk) begin
    int ls_next;
    int resid_next;
    cycles <= cycles + 1;
    if (cycles > CycleLimit) $fatal(1, "cycle limit reached");
    if (rst_n && running) begin
      ls_next = ls_sent + int'(ls_valid && ls_ready);
      resid_next = resid_sent + int'(resid_valid && resid_ready);
      if (!ls_valid || ls_ready) begin
        if (ls_eligible(ls_next) && $urandom_range(99) < current.ls_valid_percent) begin
          ls_valid <= 1'b1;
          ls <= current.ls[ls_next];
        end else begin
          ls_valid <= 1'b0;
        end
      end
      if (!resid_valid || resid_ready) begin
        if (resid_eligible(resid_next) && $urandom_range(99) < current.resid_valid_percent) begin
          resid_valid <= 1'b1;
          resid <= current.resid[resid_next];
        end else begin
          resid_valid <= 1'b0;
        end
      end
      if (resid_valid && !resid_ready) resid_stalls <= resid_stalls + 1;
      if (resid_sent - est_count > held_max) held_max <= resid_sent - est_count;
      if (ls_valid && ls_ready) begin
        longint lag;
        lag = longint'(cycles) - longint'((ls_sent < current.pass1_count) ? pass1_start : pass2_start)
            - longint'(current.ls_time[ls_sent]);
        if (lag > ls_lag_max) ls_lag_max <= lag;
      end
      ls_sent <= ls_next;
      resid_sent <= resid_next;
      slope_ready <= $urandom_range(99) < current.slope_ready_percent;
      chan_ready <= $urandom_range(99) < current.chan_ready_percent;
      est_ready <= $urandom_range(99) < current.est_ready_percent;
    end

    if (rst_n && slope_valid && slope_ready) begin
      $fwrite(out_file, "S %0d %s\n", job_index, slope_hex(slope));
      slope_count <= slope_count + 1;
      if (!pass2_open) begin
        pass2_open  <= 1'b1;
        pass2_start <= cycles + 1;
      end
    end

    if (rst_n && chan_valid && chan_ready) begin
      $fwrite(out_file, "C %0d %0d %0d %0d %0d%s %s\n", job_index, chan.prb, chan.position,
              chan.last, chan.last_of_est, lanes_hex(chan.h), slope_hex(chan.slope));
      chan_count <= chan_count + 1;
    end

    if (rst_n && est_valid && est_ready) begin
      $fwrite(out_file, "E %0d %s%s\n", job_index, resid_fields(est.re), lanes_hex(est.h));
      est_count <= est_count + 1;
      last_est_cycle <= cycles;
    end

    if (rst_n && (slope_valid || chan_valid || est_valid) && idle) begin
      $fatal(1, "job %0d: idle while an output is valid", job_index);
    end
    if (rst_n && idle && dut.u_slope.u_cordic.busy_o) begin
      $fatal(1, "job %0d: idle while a slope angle is in flight", job_index);
    end
  end

  task automatic run_job(fint_job item);
    int waited;
    int total_ls;
    int stop_after;
    @(posedge clk);
    job <= '0;
    @(posedge clk);
    job.dmrs_type2 <= item.field[FieldType2][0];
    job.double_symbol <= item.field[FieldDouble][0];
    job.cdm_no_data <= 2'(item.field[FieldCdm]);
    job.prb_start <= prb_t'(item.field[FieldPrbStart]);
    job.prb_count <= prb_t'(item.field[FieldPrbCount]);
    job.num_positions <= 3'(item.field[FieldPositions]);
    job.layer_enable <= 4'(item.field[FieldLayers]);
    job.antenna_enable <= 4'((1 << item.field[FieldAntennas]) - 1);
    job.num_layers <= 3'($countones(item.field[FieldLayers]));
    job.num_antennas <= 3'(item.field[FieldAntennas]);
    job.fir_coef <= item.coef;
    for (int l = 0; l < MaxLayers; l++) begin
      job.layer[l].delta <= 3'(item.field[FieldDelta+l]);
    end
    if (item.field[FieldFullRate] != 0) begin
      item.ls_valid_percent = 100;
      item.resid_valid_percent = 100;
      item.slope_ready_percent = 100;
      item.chan_ready_percent = 100;
      item.est_ready_percent = 100;
    end else begin
      item.ls_valid_percent = $urandom_range(100, 30);
      item.resid_valid_percent = $urandom_range(100, 30);
      item.slope_ready_percent = $urandom_range(100, 10);
      item.chan_ready_percent = $urandom_range(100, 10);
      item.est_ready_percent = $urandom_range(100, 20);
    end
    repeat (3) @(posedge clk);
    current = item;
    job_index <= item.field[FieldIndex];
    ls_sent <= 0;
    resid_sent <= 0;
    slope_count <= 0;
    chan_count <= 0;
    est_count <= 0;
    resid_stalls <= 0;
    ls_lag_max <= 0;
    held_max <= 0;
    pass2_open <= 1'b0;
    pass1_start <= cycles + 1;
    running <= 1'b1;
    @(posedge clk);
    total_ls = item.field[FieldLsCount];
    if (total_ls != item.ls.size()) begin
      $fatal(1, "job %0d: %0d LS lines where the job line says %0d", item.field[FieldIndex],
             item.ls.size(), total_ls);
    end
    if (item.field[FieldStop] != 0) begin
      // stop in mid-stream with a flush or a reset, or flush while the slope angle is formed
      if (item.field[FieldStop] == 3) begin
        waited = 0;
        while (!dut.u_slope.u_cordic.busy_o) begin
          @(posedge clk);
          waited++;
          if (waited > DrainTimeout) begin
            $fatal(1, "job %0d: no slope angle to flush", item.field[FieldIndex]);
          end
        end
        repeat ($urandom_range(2)) @(posedge clk);
      end else begin
        stop_after = item.field[FieldStopAfter];
        wait (ls_sent >= stop_after);
        repeat ($urandom_range(12)) @(posedge clk);
      end
      running <= 1'b0;
      @(posedge clk);
      if (item.field[FieldStop] == 2) rst_n <= 1'b0;
      else flush <= 1'b1;
      ls_valid <= 1'b0;
      resid_valid <= 1'b0;
      @(posedge clk);
      if (item.field[FieldStop] == 3) begin
        if (!dut.u_slope.u_cordic.busy_o) begin
          $fatal(1, "job %0d: the flush missed the slope angle", item.field[FieldIndex]);
        end
        $display("job %0d: flushed with a slope angle in flight", item.field[FieldIndex]);
      end
      flush <= 1'b0;
      @(posedge clk);
      if (item.field[FieldStop] != 2 && dut.u_slope.u_cordic.busy_o) begin
        $fatal(1, "job %0d: the slope angle outlived the flush", item.field[FieldIndex]);
      end
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
    end else begin
      waited = 0;
      while (!(ls_sent == total_ls && resid_sent == item.resid.size() && slope_count == 1 &&
               chan_count == item.field[FieldChanCount] &&
               est_count == item.field[FieldResidCount] && idle)) begin
        @(posedge clk);
        waited++;
        if (waited > DrainTimeout + 8 * (total_ls + item.resid.size())) begin
          $fatal(
              1,
              "job %0d: %0d/%0d LS, %0d/%0d residuals in, %0d slope, %0d/%0d channel, %0d/%0d estimates out",
              item.field[FieldIndex], ls_sent, total_ls, resid_sent, item.resid.size(), slope_count,
              chan_count, item.field[FieldChanCount], est_count, item.field[FieldResidCount]);
        end
      end
      running <= 1'b0;
      slope_ready <= 1'b0;
      chan_ready <= 1'b0;
      est_ready <= 1'b0;
      // the delay buffer absorbs the filter latency, so residuals never wait
      if (item.field[FieldFullRate] != 0) begin
        longint unsigned latency;
        latency = last_est_cycle - pass2_start - longint'(item.field[FieldIdeal]);
        $display(
            "job %0d at full rate: %0d residuals, %0d stall cycles, up to %0d residuals held, LS up to %0d cycles late, last estimate %0d cycles behind an ideal unit",
            item.field[FieldIndex], item.resid.size(), resid_stalls, held_max, ls_lag_max, latency);
        if (resid_stalls != 0) begin
          $fatal(1, "job %0d: residual stream stalled for %0d cycles at full rate",
                 item.field[FieldIndex], resid_stalls);
        end
        if (latency > longint'(LatencyLimit)) begin
          $fatal(1, "job %0d: last estimate %0d cycles behind an ideal unit, limit %0d",
                 item.field[FieldIndex], latency, LatencyLimit);
        end
      end
    end
    repeat (2) @(posedge clk);
    waited = 0;
    while (!idle) begin
      @(posedge clk);
      waited++;
      if (waited > IdleCycles) begin
        $fatal(1, "job %0d: unit not idle after its job", item.field[FieldIndex]);
      end
    end
  endtask

  initial begin
    string stim_path;
    string out_path;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "missing +out");
    load(stim_path);
    if (jobs.size() == 0) $fatal(1, "no jobs in %s", stim_path);
    out_file = $fopen(out_path, "w");
    if (out_file == 0) $fatal(1, "cannot open %s", out_path);
    cycles = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    job = '0;
    running = 1'b0;
    ls_valid = 1'b0;
    resid_valid = 1'b0;
    slope_ready = 1'b0;
    chan_ready = 1'b0;
    est_ready = 1'b0;
    ls = '0;
    resid = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    foreach (jobs[i]) run_job(jobs[i]);
    $fclose(out_file);
    $display("PASS simulation of %0d jobs in %0d cycles", jobs.size(), cycles);
    $finish;
  end

endmodule
