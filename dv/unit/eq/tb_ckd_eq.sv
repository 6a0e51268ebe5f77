module tb_ckd_eq;
  import ckd_pkg::*;

  localparam int unsigned JobFields = 21;
  localparam int unsigned WeightFields = 2 + MaxLayers * (5 + 2 * MaxAntennas);
  localparam int unsigned HeaderFields = 2 + MaxLayers * 4 + 3;
  localparam int unsigned GridFields = 10 + 2 * MaxAntennas;
  localparam int unsigned PortFields = 11;
  localparam int unsigned DrainCycles = 40;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned FullRateSlack = 20;
  localparam int unsigned InterpolationStall = 7;
  localparam int unsigned MeasureStall = 13;
  localparam int unsigned FlushDelay = 16;
  localparam int unsigned PortStall = 11;

  logic clk;
  logic rst_n;
  logic flush;
  job_t job;
  logic grid_valid;
  logic grid_ready;
  grid_t grid;
  logic weights_valid;
  logic weights_ready;
  weights_t weights;
  logic llr_valid;
  logic llr_ready;
  eq_t llr;
  logic ptrs_ref_valid;
  logic ptrs_ref_ready;
  ptrs_ref_t ptrs_ref;
  logic tdec_valid;
  logic tdec_ready;
  eq_t tdec;
  logic out_valid;
  logic out_ready;
  eq_t out_data;
  logic [1:0] bank_busy;
  logic idle;

  ckd_eq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .job_i          (job),
      .grid_valid_i   (grid_valid),
      .grid_ready_o   (grid_ready),
      .grid_i         (grid),
      .ptrs_ref_valid_i(ptrs_ref_valid),
      .ptrs_ref_ready_o(ptrs_ref_ready),
      .ptrs_ref_i     (ptrs_ref),
      .weights_valid_i(weights_valid),
      .weights_ready_o(weights_ready),
      .weights_i      (weights),
      .llr_valid_o    (llr_valid),
      .llr_ready_i    (llr_ready),
      .llr_o          (llr),
      .tdec_valid_o   (tdec_valid),
      .tdec_ready_i   (tdec_ready),
      .tdec_o         (tdec),
      .bank_busy_o    (bank_busy),
      .idle_o         (idle)
  );

  // DFT-s-OFDM jobs leave through the transform decoder port
  assign out_valid = job.dfts ? tdec_valid : llr_valid;
  assign out_ready = job.dfts ? tdec_ready : llr_ready;
  assign out_data  = job.dfts ? tdec : llr;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // one job of the stimulus file
  int field[JobFields];
  weights_t weight_list[$];
  logic weight_waits[$];
  grid_t grid_list[$];
  ptrs_ref_t ref_list[$];
  bit logging;
  int file;
  int out_file;
  string line;
  int errors;

  function automatic bit next_line(output string text);
    while (!$feof(
        file
    )) begin
      if ($fgets(text, file) == 0) return 0;
      if (text.len() > 1) return 1;
    end
    return 0;
  endfunction

  task automatic parse_job(output bit found);
    string kind;
    logic [31:0] v[64];
    int count;
    bit after_header;
    found = 0;
    weight_list.delete();
    weight_waits.delete();
    grid_list.delete();
    ref_list.delete();
    if (!next_line(line)) $fatal(1, "stimulus ends without X");
    void'($sscanf(line, "%s", kind));
    if (kind == "X") return;
    if (kind != "J") $fatal(1, "expected a job line: %s", line);
    count = $sscanf(
        line,
        "J %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        field[0],
        field[1],
        field[2],
        field[3],
        field[4],
        field[5],
        field[6],
        field[7],
        field[8],
        field[9],
        field[10],
        field[11],
        field[12],
        field[13],
        field[14],
        field[15],
        field[16],
        field[17],
        field[18],
        field[19],
        field[20]
    );
    if (count != JobFields) $fatal(1, "unparsed job line: %s", line);
    found = 1;
    job = '0;
    job.prb_start = prb_t'(field[0]);
    job.prb_count = prb_t'(field[1]);
    job.layer_enable = 4'(field[2]);
    job.antenna_enable = 4'(field[3]);
    job.dmrs_type2 = field[4][0];
    job.cdm_no_data = 2'(field[5]);
    job.dfts = field[15][0];
    job.ptrs = field[16][0];
    job.ptrs_take = 4'(field[17]);
    for (int layer = 0; layer < MaxLayers; layer++) begin
      job.ptrs_take_port[layer] = ptrs_port_t'(field[18] >> (2 * layer));
    end
    for (int symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (!next_line(line)) $fatal(1, "missing symbol line");
      if ($sscanf(line, "M %h %h %h %h %h", v[0], v[1], v[2], v[3], v[4]) != 5)
        $fatal(1, "unparsed symbol line: %s", line);
      job.symbol_map[v[0]].dmrs = v[1][0];
      job.symbol_map[v[0]].data = v[2][0];
      job.symbol_map[v[0]].second = v[3][0];
      job.symbol_map[v[0]].position = position_t'(v[4]);
    end
    for (int port = 0; port < MaxPtrsPorts; port++) begin
      if (!next_line(line)) $fatal(1, "missing port line");
      if ($sscanf(
              line,
              "P %h %h %h %h %h %h %h %h %h %h",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9]
          ) != PortFields - 1)
        $fatal(1, "unparsed port line: %s", line);
      job.ptrs_port[v[0]].enable = v[1][0];
      job.ptrs_port[v[0]].layer = 2'(v[2]);
      job.ptrs_port[v[0]].stream = 2'(v[3]);
      job.ptrs_port[v[0]].own_layers = 4'(v[4]);
      job.ptrs_port[v[0]].density4 = v[5][0];
      job.ptrs_port[v[0]].re_offset = 4'(v[6]);
      job.ptrs_port[v[0]].rb_offset = 2'(v[7]);
      job.ptrs_port[v[0]].prbs = prb_t'(v[8]);
      job.ptrs_port[v[0]].symbols = symbol_mask_t'(v[9]);
      job.ptrs_symbols |= symbol_mask_t'(v[9]);
    end
    after_header = 1;
    for (int index = 0; index < field[6]; index++) begin
      weights_t w;
      string text;
      int offset;
      if (!next_line(line)) $fatal(1, "missing weights line");
      void'($sscanf(line, "%s", kind));
      w = '0;
      text = line.substr(2, line.len() - 1);
      if (kind == "W") begin
        count  = 0;
        offset = 0;
        for (int token = 0; token < WeightFields; token++) begin
          if ($sscanf(text, "%h", v[token]) != 1) break;
          count++;
          while (offset < text.len() && text[offset] != " ") offset++;
          while (offset < text.len() && text[offset] == " ") offset++;
          text   = text.substr(offset, text.len() - 1);
          offset = 0;
        end
        if (count != WeightFields) $fatal(1, "unparsed weights line: %s", line);
        w.bank = v[0][0];
        w.prb  = prb_t'(v[1]);
        for (int layer = 0; layer < MaxLayers; layer++) begin
          int base;
          base = 2 + layer * (5 + 2 * MaxAntennas);
          w.w_exp[layer] = 6'(v[base]);
          w.inv_beta[layer] = 16'(v[base+1]);
          w.inv_beta_exp[layer] = 6'(v[base+2]);
          w.sinr[layer] = 24'(v[base+3]);
          w.cfo[layer] = 16'(v[base+4]);
          for (int antenna = 0; antenna < MaxAntennas; antenna++) begin
            w.w[layer][antenna].i = 16'(v[base+5+2*antenna]);
            w.w[layer][antenna].q = 16'(v[base+6+2*antenna]);
          end
        end
        weight_waits.push_back(after_header);
        after_header = 0;
      end else if (kind == "H") begin
        logic [63:0] wide[HeaderFields];
        count  = 0;
        offset = 0;
        for (int token = 0; token < HeaderFields; token++) begin
          if ($sscanf(text, "%h", wide[token]) != 1) break;
          count++;
          while (offset < text.len() && text[offset] != " ") offset++;
          while (offset < text.len() && text[offset] == " ") offset++;
          text   = text.substr(offset, text.len() - 1);
          offset = 0;
        end
        if (count != HeaderFields) $fatal(1, "unparsed header line: %s", line);
        w.header = 1'b1;
        w.bank = wide[0][0];
        w.position_time2 = 5'(wide[1]);
        for (int layer = 0; layer < MaxLayers; layer++) begin
          w.slope.slope[layer] = 24'(wide[2+layer]);
          w.sums.rsrp[layer] = 48'(wide[6+layer]);
          w.sums.cfo[layer] = 32'(wide[10+layer]);
          w.sums.sinr[layer] = 40'(wide[14+layer]);
        end
        w.inv_beta[0] = 16'(wide[18]);
        w.inv_beta_exp[0] = 6'(wide[19]);
        w.sinr[0] = 24'(wide[20]);
        weight_waits.push_back(1'b0);
        after_header = 1;
      end else begin
        $fatal(1, "unexpected weights line: %s", line);
      end
      weight_list.push_back(w);
    end
    for (int index = 0; index < field[7]; index++) begin
      grid_t g;
      if (!next_line(line)) $fatal(1, "missing grid line");
      if ($sscanf(
              line,
              "G %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10],
              v[11],
              v[12],
              v[13],
              v[14],
              v[15],
              v[16],
              v[17]
          ) != GridFields)
        $fatal(1, "unparsed grid line: %s", line);
      g = '0;
      g.sc = sc_t'(v[0]);
      g.symbol = symbol_t'(v[1]);
      g.position = position_t'(v[2]);
      g.first = v[3][0];
      g.last = v[4][0];
      g.last_of_pass = v[5][0];
      g.last_of_job = v[5][0];
      g.pass = pass_e'(v[6]);
      g.prb = prb_t'(v[7]);
      g.ptrs_port = ptrs_port_t'(v[8]);
      g.layer_data = 4'(v[9]);
      for (int antenna = 0; antenna < MaxAntennas; antenna++) begin
        g.re[antenna].i = 16'(v[10+2*antenna]);
        g.re[antenna].q = 16'(v[11+2*antenna]);
      end
      grid_list.push_back(g);
    end
    for (int index = 0; index < field[19]; index++) begin
      ptrs_ref_t r;
      if (!next_line(line)) $fatal(1, "missing reference line");
      if ($sscanf(line, "R %h %h %h %h %h", v[0], v[1], v[2], v[3], v[4]) != 5)
        $fatal(1, "unparsed reference line: %s", line);
      r.neg_i = v[0][0];
      r.neg_q = v[1][0];
      r.port = ptrs_port_t'(v[2]);
      r.symbol = symbol_t'(v[3]);
      r.last = v[4][0];
      ref_list.push_back(r);
    end
  endtask

  function automatic void log_output(eq_t value);
    $fwrite(out_file, "O %h %h %h %h", value.symbol, value.data, value.last_of_symbol,
            value.last_of_job);
    for (int layer = 0; layer < MaxLayers; layer++) begin
      $fwrite(out_file, " %h %h", value.x[layer].i, value.x[layer].q);
    end
    for (int layer = 0; layer < MaxLayers; layer++) begin
      $fwrite(out_file, " %h", value.sinr[layer]);
    end
    $fwrite(out_file, " %h", value.layer_data);
    if (value.last_of_job) begin
      for (int layer = 0; layer < MaxLayers; layer++)
      $fwrite(out_file, " %h", value.slope.slope[layer]);
      for (int layer = 0; layer < MaxLayers; layer++)
      $fwrite(out_file, " %h", value.sums.rsrp[layer]);
      for (int layer = 0; layer < MaxLayers; layer++)
      $fwrite(out_file, " %h", value.sums.cfo[layer]);
      for (int layer = 0; layer < MaxLayers; layer++)
      $fwrite(out_file, " %h", value.sums.sinr[layer]);
    end
    $fwrite(out_file, "\n");
  endfunction

  // drive one job; every stream has random valid or ready
  // CPE table writes and the interpolated CPE of each layer, in order
  always @(posedge clk) begin
    if (rst_n && !flush && logging && dut.u_cpe.angle_write) begin
      $fwrite(out_file, "C %h %h %h\n", dut.u_cpe.angle_symbol_q, dut.u_cpe.angle_port_q,
              dut.u_cpe.angle_value);
    end
    if (rst_n && !flush && logging && dut.u_cpe.product_valid_q) begin
      $fwrite(out_file, "I %h %h %h\n", dut.u_cpe.interpolation_symbol_q, dut.u_cpe.product_layer_q,
              dut.u_cpe.product_base_q + dut.u_cpe.rounded);
    end
  end

  task automatic run_job(int number);
    int weight_index;
    int grid_index;
    int ref_index;
    int data_symbols;
    int ptrs_symbols;
    int measured_ports;
    int stall_budget;
    int ptrs_stall;
    int flush_wait;
    int out_count;
    int cycles;
    int stall;
    int first_grid;
    int last_output;
    bit aborted;
    weight_index = 0;
    grid_index = 0;
    ref_index = 0;
    ptrs_stall = 0;
    flush_wait = 0;
    logging = (field[9] == 0) && (field[20] == 0);
    out_count = 0;
    cycles = 0;
    stall = 0;
    first_grid = -1;
    last_output = 0;
    aborted = 0;
    while (out_count < field[8] || weight_index < weight_list.size() ||
           grid_index < grid_list.size() || ref_index < ref_list.size()) begin
      @(posedge clk);
      cycles++;
      stall++;
      if (weights_valid && weights_ready) begin
        weight_index++;
        stall = 0;
      end
      if (grid_valid && grid_ready) begin
        if (first_grid < 0) first_grid = cycles;
        grid_index++;
        stall = 0;
      end
      if (ptrs_ref_valid && ptrs_ref_ready) begin
        ref_index++;
        stall = 0;
      end
      // held by the PT-RS conditions alone: the bank is complete and the pipeline moves
      if (grid_valid && !grid_ready && dut.input_open) ptrs_stall++;
      if (job.dfts ? llr_valid : tdec_valid) begin
        $display("ERROR: valid on the port the job does not use");
        errors++;
      end
      if (out_valid && out_ready) begin
        if (logging) log_output(out_data);
        out_count++;
        last_output = cycles;
        stall = 0;
      end
      if (field[9] != 0 && cycles == field[9]) begin
        aborted = 1;
        break;
      end
      // a flush by grid count waits until the REs taken so far have been summed
      if (field[20] != 0 && grid_index >= field[20] && !(grid_valid && !grid_ready)) begin
        flush_wait++;
        if (flush_wait > FlushDelay) begin
          aborted = 1;
          break;
        end
      end
      if (stall > StallLimit) begin
        $display("FAIL: no progress, weights %0d/%0d grid %0d/%0d references %0d/%0d outputs %0d/%0d",
                 weight_index, weight_list.size(), grid_index, grid_list.size(), ref_index,
                 ref_list.size(), out_count, field[8]);
        $finish;
      end
      // weights, a new segment waits for its bank
      if (!(weights_valid && !weights_ready)) begin
        weights_valid <= 1'b0;
        if (weight_index < weight_list.size() && ($urandom_range(
                99
            ) < field[10]) &&
                !(weight_waits[weight_index] && bank_busy[weight_list[weight_index].bank])) begin
          weights_valid <= 1'b1;
          weights <= weight_list[weight_index];
        end
      end
      if (!(grid_valid && !grid_ready)) begin
        grid_valid <= 1'b0;
        if (grid_index < grid_list.size() && !(field[20] != 0 && grid_index >= field[20]) &&
            ($urandom_range(99) < field[11])) begin
          grid_valid <= 1'b1;
          grid <= grid_list[grid_index];
        end
      end
      if (!(ptrs_ref_valid && !ptrs_ref_ready)) begin
        ptrs_ref_valid <= 1'b0;
        if (ref_index < ref_list.size() && ($urandom_range(99) < field[13])) begin
          ptrs_ref_valid <= 1'b1;
          ptrs_ref <= ref_list[ref_index];
        end
      end
      llr_ready  <= ($urandom_range(99) < field[12]);
      tdec_ready <= ($urandom_range(99) < field[12]);
    end
    weights_valid <= 1'b0;
    grid_valid <= 1'b0;
    ptrs_ref_valid <= 1'b0;
    if (aborted && field[14] != 0) begin
      // reset in mid-traffic; no port may accept while it is held
      #1 rst_n = 1'b0;
      repeat (2) begin
        @(posedge clk);
        if (grid_ready || weights_ready || ptrs_ref_ready) begin
          $display("ERROR: ready during reset");
          errors++;
        end
      end
      #1 rst_n = 1'b1;
      if (grid_ready || weights_ready || ptrs_ref_ready || llr_valid || bank_busy != '0) begin
        $display("ERROR: ready or valid in the first cycle after reset");
        errors++;
      end
      return;
    end
    if (aborted) begin
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      if (!idle || bank_busy != '0) begin
        $display("ERROR: not idle after a flush");
        errors++;
      end
      return;
    end
    // One RE position per cycle once the weights are in. A PT-RS job may hold
    // the first RE of each data symbol for its CPE, and the transfer after each
    // PT-RS symbol for that symbol's angles, and no longer.
    data_symbols = 0;
    ptrs_symbols = 0;
    measured_ports = 0;
    foreach (grid_list[index]) begin
      if (grid_list[index].pass == PassData && grid_list[index].first) data_symbols++;
      if (grid_list[index].pass == PassPtrs && grid_list[index].last) begin
        ptrs_symbols++;
        for (int port = 0; port < MaxPtrsPorts; port++) begin
          if (job.ptrs_port[port].enable && job.ptrs_port[port].symbols[grid_list[index].symbol])
            measured_ports++;
        end
      end
    end
    stall_budget = job.ptrs ? InterpolationStall * data_symbols + MeasureStall * ptrs_symbols +
        PortStall * measured_ports : 0;
    $display("job %0d: %0d cycles", number, cycles);
    if (field[10] == 100 && field[11] == 100 && field[12] == 100) begin
      $display("job %0d: %0d grid transfers in %0d cycles at full rate, %0d data symbols, %0d PT-RS symbols, %0d port angles, %0d cycles held for PT-RS (budget %0d)",
               number, grid_list.size(), last_output - first_grid, data_symbols, ptrs_symbols,
               measured_ports, ptrs_stall, stall_budget);
      if (ptrs_stall > stall_budget) begin
        $display("ERROR: %0d cycles held for PT-RS against a budget of %0d", ptrs_stall,
                 stall_budget);
        errors++;
      end
      if (!job.ptrs && (last_output - first_grid > grid_list.size() + FullRateSlack)) begin
        $display("ERROR: %0d grid transfers took %0d cycles at full rate", grid_list.size(),
                 last_output - first_grid);
        errors++;
      end
    end
    llr_ready  <= 1'b1;
    tdec_ready <= 1'b1;
    repeat (DrainCycles) begin
      @(posedge clk);
      if (llr_valid || tdec_valid) begin
        $display("ERROR: output beyond the expected count");
        errors++;
      end
    end
    if (!idle || bank_busy != '0) begin
      $display("ERROR: idle %0d bank_busy %b after the job", idle, bank_busy);
      errors++;
    end
  endtask

  initial begin
    string stim_path;
    string out_path;
    bit found;
    int jobs;
    errors = 0;
    jobs   = 0;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    file = $fopen(stim_path, "r");
    if (file == 0) $fatal(1, "cannot open %s", stim_path);
    out_file = $fopen(out_path, "w");
    if (out_file == 0) $fatal(1, "cannot open %s", out_path);
    rst_n = 1'b0;
    flush = 1'b0;
    job = '0;
    grid_valid = 1'b0;
    weights_valid = 1'b0;
    llr_ready = 1'b0;
    tdec_ready = 1'b0;
    ptrs_ref_valid = 1'b0;
    ptrs_ref = '0;
    logging = 1'b0;
    grid = '0;
    weights = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    // a port never accepts in reset or in the first cycle after it
    if (grid_ready || weights_ready) begin
      $display("ERROR: ready during reset");
      errors++;
    end
    @(posedge clk);
    forever begin
      parse_job(found);
      if (!found) break;
      run_job(jobs);
      jobs++;
    end
    $fclose(out_file);
    if (errors == 0) $display("PASS: %0d jobs", jobs);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
