module tb_ckd_ls;
  import ckd_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned JobFields = 16;
  localparam int unsigned DrainTimeout = 20000;
  localparam longint unsigned CycleLimit = 5_000_000;

  class ls_job;
    int field[JobFields];
    phase24_t slope[MaxLayers];
    int group[MaxLayers];
    grid_t grid[$];
    pilot_t pilot[$];
    int pass1_entries;
    int grid_valid_percent;
    int pilot_valid_percent;
    int ls_ready_percent;
    int resid_ready_percent;
  endclass

  logic clk;
  logic rst_n;
  logic flush;
  job_t job;
  logic grid_valid;
  logic grid_ready;
  grid_t grid;
  logic pilot_valid;
  logic pilot_ready;
  pilot_t pilot;
  logic slope_valid;
  logic slope_ready;
  slope_t slope;
  logic ls_valid;
  logic ls_ready;
  ls_t ls;
  logic resid_valid;
  logic resid_ready;
  resid_t resid;
  logic idle;

  ckd_ls #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .job_i        (job),
      .grid_valid_i (grid_valid),
      .grid_ready_o (grid_ready),
      .grid_i       (grid),
      .pilot_valid_i(pilot_valid),
      .pilot_ready_o(pilot_ready),
      .pilot_i      (pilot),
      .slope_valid_i(slope_valid),
      .slope_ready_o(slope_ready),
      .slope_i      (slope),
      .ls_valid_o   (ls_valid),
      .ls_ready_i   (ls_ready),
      .ls_o         (ls),
      .resid_valid_o(resid_valid),
      .resid_ready_i(resid_ready),
      .resid_o      (resid),
      .idle_o       (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  ls_job jobs[$];
  ls_job current;
  int job_index;
  int limit;
  int grid_sent;
  int pilot_sent;
  bit running;
  bit slope_sent;
  int slope_delay;
  int ls_count;
  int resid_count;
  int pass1_accepts;
  longint unsigned pass1_first;
  longint unsigned pass1_last;
  int out_file;
  longint unsigned cycles;

  // stimulus file
  function automatic void load(string path);
    int file;
    string line;
    string kind;
    ls_job entry_job;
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
                "J %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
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
                entry_job.field[15]
            ) != JobFields)
          $fatal(1, "unparsed job line: %s", line);
        entry_job.pass1_entries = 0;
        jobs.push_back(entry_job);
      end else if (kind == "S") begin
        logic [23:0] s[MaxLayers];
        if ($sscanf(line, "S %h %h %h %h", s[0], s[1], s[2], s[3]) != MaxLayers)
          $fatal(1, "unparsed slope line: %s", line);
        foreach (s[l]) entry_job.slope[l] = s[l];
      end else if (kind == "G") begin
        int g[MaxLayers];
        if ($sscanf(line, "G %d %d %d %d", g[0], g[1], g[2], g[3]) != MaxLayers)
          $fatal(1, "unparsed group line: %s", line);
        foreach (g[l]) entry_job.group[l] = g[l];
      end else if (kind == "E") begin
        int pass_value, position, second, last, last_of_pass, sc, symbol;
        logic [31:0] y[MaxAntennas];
        logic [11:0] pilot_bits;
        logic [31:0] seq_value;
        grid_t g;
        pilot_t p;
        if ($sscanf(
                line,
                "E %d %d %d %d %d %d %d %h %h %h %h %h %h",
                pass_value,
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
            ) != 13)
          $fatal(1, "unparsed entry line: %s", line);
        g = '0;
        p = '0;
        foreach (y[a]) g.re[a] = y[a];
        g.sc = sc_t'(sc);
        g.symbol = symbol_t'(symbol);
        g.second = second[0];
        g.position = position_t'(position);
        g.pass = pass_value == 0 ? PassEst1 : PassEst2;
        g.last = last[0];
        g.last_of_pass = last_of_pass[0];
        for (int l = 0; l < MaxLayers; l++) begin
          p.layer[l].present = pilot_bits[3*l+2];
          p.layer[l].neg_i   = pilot_bits[3*l+1];
          p.layer[l].neg_q   = pilot_bits[3*l];
        end
        p.seq_value = seq_value;
        p.sc = sc_t'(sc);
        p.symbol = symbol_t'(symbol);
        p.second = second[0];
        p.last = last[0];
        entry_job.grid.push_back(g);
        entry_job.pilot.push_back(p);
        if (pass_value == 0) entry_job.pass1_entries++;
      end else if (kind != "Z") begin
        $fatal(1, "unparsed line: %s", line);
      end
    end
    $fclose(file);
  endfunction

  function automatic string cplx_hex(cplx16_t value);
    return $sformatf("%08x", value);
  endfunction

  // drivers and monitors
  always @(posedge clk) begin
    int grid_next;
    int pilot_next;
    cycles <= cycles + 1;
    if (cycles > CycleLimit) $fatal(1, "cycle limit reached");
    if (rst_n && running) begin
      grid_next  = grid_sent + int'(grid_valid && grid_ready);
      pilot_next = pilot_sent + int'(pilot_valid && pilot_ready);
      if (!grid_valid || grid_ready) begin
        if (grid_next < limit && $urandom_range(99) < current.grid_valid_percent) begin
          grid_valid <= 1'b1;
          grid <= current.grid[grid_next];
        end else begin
          grid_valid <= 1'b0;
        end
      end
      if (!pilot_valid || pilot_ready) begin
        if (pilot_next < limit && $urandom_range(99) < current.pilot_valid_percent) begin
          pilot_valid <= 1'b1;
          pilot <= current.pilot[pilot_next];
        end else begin
          pilot_valid <= 1'b0;
        end
      end
      grid_sent  <= grid_next;
      pilot_sent <= pilot_next;
      if (grid_valid && grid_ready && grid.pass == PassEst1) begin
        if (pass1_accepts == 0) pass1_first <= cycles;
        pass1_last <= cycles;
        pass1_accepts <= pass1_accepts + 1;
      end

      // the slope follows pass 1 after a random delay
      if (slope_valid && slope_ready) begin
        slope_valid <= 1'b0;
        slope_sent  <= 1'b1;
      end else if (!slope_valid && !slope_sent && grid_next >= current.pass1_entries
                   && pilot_next >= current.pass1_entries && limit > current.pass1_entries) begin
        if (slope_delay == 0) begin
          slope_valid <= 1'b1;
          for (int l = 0; l < MaxLayers; l++) slope.slope[l] <= current.slope[l];
        end else begin
          slope_delay <= slope_delay - 1;
        end
      end

      ls_ready <= $urandom_range(99) < current.ls_ready_percent;
      resid_ready <= $urandom_range(99) < current.resid_ready_percent;
    end

    if (rst_n && ls_valid && ls_ready) begin
      string lanes;
      lanes = "";
      for (int l = 0; l < MaxLayers; l++) begin
        for (int a = 0; a < MaxAntennas; a++) begin
          lanes = {lanes, " ", cplx_hex(ls.h[l][a])};
        end
      end
      $fwrite(out_file, "L %0d %0d %0d %0d %0d %0d %0d %0d%s\n", job_index, ls.pass, ls.position,
              ls.index, ls.prb, ls.first, ls.last, ls.last_of_pass, lanes);
      ls_count <= ls_count + 1;
    end

    if (rst_n && resid_valid && resid_ready) begin
      logic [11:0] bits;
      for (int l = 0; l < MaxLayers; l++) begin
        bits[3*l+:3] = {resid.pilot[l].present, resid.pilot[l].neg_i, resid.pilot[l].neg_q};
      end
      $fwrite(out_file, "R %0d %0d %0d %0d %0d %0d %0d %s %s %s %s %03x %s\n", job_index,
              resid.position, resid.second, resid.last, resid.last_of_pass, resid.sc, resid.symbol,
              cplx_hex(resid.y[0]), cplx_hex(resid.y[1]), cplx_hex(resid.y[2]), cplx_hex(resid.y[3]
              ), bits, cplx_hex(resid.seq_value));
      resid_count <= resid_count + 1;
    end
  end

  task automatic run_job(ls_job item);
    int waited;
    @(posedge clk);
    job <= '0;
    @(posedge clk);
    job.dmrs_type2 <= item.field[1][0];
    job.double_symbol <= item.field[2][0];
    job.dfts <= item.field[3][0];
    job.cdm_no_data <= 2'(item.field[4]);
    job.prb_start <= prb_t'(item.field[5]);
    job.prb_count <= prb_t'(item.field[6]);
    job.num_positions <= 3'(item.field[7]);
    job.layer_enable <= 4'(item.field[8]);
    for (int l = 0; l < MaxLayers; l++) begin
      job.layer[l].cdm_group <= 2'(item.group[l]);
      job.layer[l].delta <= 3'(item.field[1] != 0 ? 2 * item.group[l] : item.group[l]);
    end
    job.antenna_enable <= 4'(item.field[9]);
    job.num_layers <= 3'($countones(item.field[8]));
    job.num_antennas <= 3'($countones(item.field[9]));
    if (item.field[15] != 0) begin
      item.grid_valid_percent = 100;
      item.pilot_valid_percent = 100;
      item.ls_ready_percent = 100;
      item.resid_ready_percent = 100;
    end else begin
      item.grid_valid_percent = $urandom_range(100, 30);
      item.pilot_valid_percent = $urandom_range(100, 30);
      item.ls_ready_percent = $urandom_range(100, 20);
      item.resid_ready_percent = $urandom_range(100, 20);
    end
    repeat (3) @(posedge clk);
    current = item;
    job_index <= item.field[0];
    limit <= (item.field[13] != 0) ? item.field[13] : item.field[10];
    grid_sent <= 0;
    pilot_sent <= 0;
    slope_sent <= 1'b0;
    slope_delay <= $urandom_range(20);
    ls_count <= 0;
    resid_count <= 0;
    pass1_accepts <= 0;
    running <= 1'b1;
    @(posedge clk);
    wait (grid_sent == limit && pilot_sent == limit);
    if (item.field[13] != 0) begin
      // stop in mid-stream with a flush or a reset
      repeat ($urandom_range(12)) @(posedge clk);
      if (item.field[14] == 1) flush <= 1'b1;
      else rst_n <= 1'b0;
      running <= 1'b0;
      grid_valid <= 1'b0;
      pilot_valid <= 1'b0;
      slope_valid <= 1'b0;
      @(posedge clk);
      flush <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
    end else begin
      waited = 0;
      while (!(ls_count == item.field[11] && resid_count == item.field[12] && idle)) begin
        @(posedge clk);
        waited++;
        if (waited > DrainTimeout) begin
          $fatal(1, "job %0d: %0d of %0d LS and %0d of %0d residual transfers after drain",
                 item.field[0], ls_count, item.field[11], resid_count, item.field[12]);
        end
      end
      running <= 1'b0;
      ls_ready <= 1'b0;
      resid_ready <= 1'b0;
      // one RE position per cycle when nothing stalls
      if (item.field[15] != 0 && pass1_last - pass1_first + 1 != longint'(item.pass1_entries)) begin
        $fatal(1, "job %0d: %0d pass 1 entries took %0d cycles", item.field[0], item.pass1_entries,
               pass1_last - pass1_first + 1);
      end
      if (item.field[15] != 0 && pass1_accepts != item.pass1_entries) begin
        $fatal(1, "job %0d: %0d of %0d pass 1 entries seen", item.field[0], pass1_accepts,
               item.pass1_entries);
      end
    end
    repeat (2) @(posedge clk);
    if (!idle) $fatal(1, "job %0d: unit not idle after its job", item.field[0]);
    if (slope_ready !== 1'b1) $fatal(1, "job %0d: slope still held after the job", item.field[0]);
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
    grid_valid = 1'b0;
    pilot_valid = 1'b0;
    slope_valid = 1'b0;
    ls_ready = 1'b0;
    resid_ready = 1'b0;
    grid = '0;
    pilot = '0;
    slope = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    foreach (jobs[i]) run_job(jobs[i]);
    $fclose(out_file);
    $display("PASS simulation of %0d jobs in %0d cycles", jobs.size(), cycles);
    $finish;
  end

endmodule
