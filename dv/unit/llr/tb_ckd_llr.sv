module tb_ckd_llr;
  import ckd_pkg::*;

  localparam int unsigned JobFields = 16;
  localparam int unsigned SumFields = 4 * MaxLayers;
  localparam int unsigned EqFields = 4 + 3 * MaxLayers;
  localparam int unsigned DrainCycles = 60;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned FullRateSlack = 20;
  localparam int unsigned RecipDepths = 6;
  localparam int unsigned SweepJob = 3;

  logic clk;
  logic rst_n;
  logic flush;
  logic cut_flush;
  job_t job;
  logic eq_valid;
  logic eq_ready;
  eq_t eq;
  logic tdec_valid;
  logic tdec_ready;
  eq_t tdec;
  logic llr_valid;
  logic llr_ready;
  llr_t llr;
  logic report_valid;
  logic report_ready;
  report_t report;
  logic idle;

  ckd_llr dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush || cut_flush),
      .job_i         (job),
      .eq_valid_i    (eq_valid),
      .eq_ready_o    (eq_ready),
      .eq_i          (eq),
      .tdec_valid_i  (tdec_valid),
      .tdec_ready_o  (tdec_ready),
      .tdec_i        (tdec),
      .llr_valid_o   (llr_valid),
      .llr_ready_i   (llr_ready),
      .llr_o         (llr),
      .report_valid_o(report_valid),
      .report_ready_i(report_ready),
      .report_o      (report),
      .idle_o        (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Depth 0 is the count operand at the input of the report's reciprocal, depth d the
  // operand in its valid stage d - 1. The flush is raised between clock edges, so it
  // acts on the edge that would have moved the operand on.
  int cut_depth;
  bit cut_seen;

  always @(negedge clk) begin
    cut_flush <= 1'b0;
    if (cut_depth >= 0 && !cut_seen && ((cut_depth == 0) ?
        (dut.u_report.u_recip.en_i && dut.u_report.u_recip.valid_i) :
        dut.u_report.u_recip.valid_q[cut_depth-1])) begin
      cut_flush <= 1'b1;
      cut_seen  <= 1'b1;
    end
  end

  int field[JobFields];
  eq_t eq_list[$];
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

  // reads up to count hex tokens after the line tag
  function automatic int tokens(string text, int count, output logic [63:0] value[64]);
    int parsed;
    int offset;
    text   = text.substr(2, text.len() - 1);
    parsed = 0;
    for (int token = 0; token < count; token++) begin
      if ($sscanf(text, "%h", value[token]) != 1) break;
      parsed++;
      offset = 0;
      while (offset < text.len() && text[offset] != " ") offset++;
      while (offset < text.len() && text[offset] == " ") offset++;
      if (offset >= text.len()) begin
        text = "";
      end else begin
        text = text.substr(offset, text.len() - 1);
      end
    end
    return parsed;
  endfunction

  task automatic parse_job(output bit found);
    string kind;
    logic [63:0] v[64];
    report_sums_t sums;
    slope_t slope;
    found = 0;
    eq_list.delete();
    if (!next_line(line)) $fatal(1, "stimulus ends without X");
    void'($sscanf(line, "%s", kind));
    if (kind == "X") return;
    if (kind != "J") $fatal(1, "expected a job line: %s", line);
    if (tokens(line, JobFields, v) != JobFields) $fatal(1, "unparsed job line: %s", line);
    foreach (field[index]) field[index] = int'(v[index]);
    found = 1;
    job = '0;
    job.prb_count = prb_t'(field[0]);
    job.layer_enable = 4'(field[1]);
    job.antenna_enable = 4'(field[2]);
    job.dfts = field[3][0];
    job.num_positions = 3'(field[4]);
    for (int layer = 0; layer < MaxLayers; layer++) job.layer[layer].qm = 4'(field[5+layer]);
    for (int symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (!next_line(line)) $fatal(1, "missing symbol line");
      if (tokens(line, 5, v) != 5) $fatal(1, "unparsed symbol line: %s", line);
      job.symbol_map[v[0]].dmrs = v[1][0];
      job.symbol_map[v[0]].data = v[2][0];
      job.symbol_map[v[0]].second = v[3][0];
      job.symbol_map[v[0]].position = position_t'(v[4]);
    end
    if (!next_line(line)) $fatal(1, "missing sums line");
    if (tokens(line, SumFields, v) != SumFields) $fatal(1, "unparsed sums line: %s", line);
    for (int layer = 0; layer < MaxLayers; layer++) begin
      slope.slope[layer] = 24'(v[layer]);
      sums.rsrp[layer] = 48'(v[4+layer]);
      sums.cfo[layer] = 32'(v[8+layer]);
      sums.sinr[layer] = 40'(v[12+layer]);
    end
    for (int index = 0; index < field[9]; index++) begin
      eq_t e;
      if (!next_line(line)) $fatal(1, "missing equalized line");
      if (tokens(line, EqFields, v) != EqFields) $fatal(1, "unparsed equalized line: %s", line);
      e = '0;
      e.symbol = symbol_t'(v[0]);
      e.data = v[1][0];
      e.last_of_symbol = v[2][0];
      e.last_of_job = v[3][0];
      e.layer_data = MaxLayers'($urandom());
      for (int layer = 0; layer < MaxLayers; layer++) begin
        e.x[layer].i  = 16'(v[4+2*layer]);
        e.x[layer].q  = 16'(v[5+2*layer]);
        e.sinr[layer] = 24'(v[12+layer]);
      end
      if (e.last_of_job) begin
        e.sums  = sums;
        e.slope = slope;
      end
      eq_list.push_back(e);
    end
  endtask

  function automatic void log_llr(llr_t value);
    $fwrite(out_file, "L %h %h", value.data, value.last_of_job);
    for (int layer = 0; layer < MaxLayers; layer++) begin
      for (int index = 0; index < MaxQm; index++) begin
        $fwrite(out_file, " %h", value.llr[layer][index]);
      end
    end
    $fwrite(out_file, "\n");
  endfunction

  // layer_data of each transfer that gives an output, all ones from the transform decoder
  logic [MaxLayers-1:0] layer_data_expect[$];

  // a cut run stops at the flush with the reciprocal operand at depth cut and logs nothing
  task automatic run_job(int cut);
    int sent;
    int out_count;
    int stall;
    bit have_report;
    report_t saved;
    logic in_valid;
    logic in_ready;
    int cycles;
    bit aborted;
    int first_input;
    int last_output;
    cycles = 0;
    aborted = 0;
    first_input = -1;
    last_output = 0;
    sent = 0;
    out_count = 0;
    stall = 0;
    have_report = 0;
    cut_seen = 0;
    cut_depth = cut;
    layer_data_expect.delete();
    while (out_count < field[10] || !have_report || sent < eq_list.size()) begin
      @(posedge clk);
      stall++;
      cycles++;
      if (cut_seen) begin
        aborted = 1;
        break;
      end
      in_valid = job.dfts ? tdec_valid : eq_valid;
      in_ready = job.dfts ? tdec_ready : eq_ready;
      if (in_valid && in_ready) begin
        if (eq_list[sent].data || eq_list[sent].last_of_job)
          layer_data_expect.push_back(job.dfts ? '1 : eq_list[sent].layer_data);
        if (first_input < 0) first_input = cycles;
        sent++;
        stall = 0;
      end
      if (field[14] != 0 && cycles == field[14]) begin
        aborted = 1;
        break;
      end
      if (llr_valid && llr_ready) begin
        if (layer_data_expect.size() == 0) begin
          $display("ERROR: output without an input");
          errors++;
        end else if (layer_data_expect.pop_front() != llr.layer_data && llr.data) begin
          $display("ERROR: layer_data %b differs from its input's", llr.layer_data);
          errors++;
        end
        if (field[14] == 0 && cut < 0) log_llr(llr);
        out_count++;
        last_output = cycles;
        stall = 0;
      end
      if (report_valid && report_ready) begin
        if (have_report) begin
          $display("ERROR: second report in one job");
          errors++;
        end
        have_report = 1;
        saved = report;
        stall = 0;
      end
      if (stall > StallLimit) begin
        $display("FAIL: no progress, sent %0d/%0d outputs %0d/%0d report %0d", sent,
                 eq_list.size(), out_count, field[10], have_report);
        $finish;
      end
      if (!(in_valid && !in_ready)) begin
        eq_valid   <= 1'b0;
        tdec_valid <= 1'b0;
        if (sent < eq_list.size() && ($urandom_range(99) < field[11])) begin
          if (job.dfts) begin
            tdec_valid <= 1'b1;
            tdec <= eq_list[sent];
          end else begin
            eq_valid <= 1'b1;
            eq <= eq_list[sent];
          end
        end
      end
      llr_ready <= ($urandom_range(99) < field[12]);
      report_ready <= ($urandom_range(99) < field[13]);
    end
    eq_valid   <= 1'b0;
    tdec_valid <= 1'b0;
    cut_depth = -1;
    if (cut >= 0) begin
      @(posedge clk);
      if (!aborted) begin
        $display("ERROR: the job ended before its reciprocal operand reached depth %0d", cut);
        errors++;
      end
      if (!idle || llr_valid || report_valid) begin
        $display("ERROR: not idle after a flush at reciprocal depth %0d", cut);
        errors++;
      end
      return;
    end
    if (aborted && field[15] != 0) begin
      // reset in mid-traffic; no port may accept while it is held
      #1 rst_n = 1'b0;
      repeat (2) begin
        @(posedge clk);
        if (eq_ready || tdec_ready) begin
          $display("ERROR: ready during reset");
          errors++;
        end
      end
      #1 rst_n = 1'b1;
      if (eq_ready || tdec_ready || llr_valid || report_valid) begin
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
      if (!idle || llr_valid || report_valid) begin
        $display("ERROR: not idle after a flush");
        errors++;
      end
      return;
    end
    // one RE position per cycle
    if (field[11] == 100 && field[12] == 100 && field[13] == 100 &&
        last_output - first_input > eq_list.size() + FullRateSlack) begin
      $display("ERROR: %0d transfers took %0d cycles at full rate", eq_list.size(),
               last_output - first_input);
      errors++;
    end
    llr_ready <= 1'b1;
    report_ready <= 1'b1;
    repeat (DrainCycles) begin
      @(posedge clk);
      if (llr_valid || report_valid) begin
        $display("ERROR: output beyond the expected count");
        errors++;
      end
    end
    if (!idle) begin
      $display("ERROR: not idle after the job");
      errors++;
    end
    if (field[14] == 0) begin
      $fwrite(out_file, "R");
      for (int layer = 0; layer < MaxLayers; layer++) begin
        $fwrite(out_file, " %h %h %h %h", saved.layer[layer].sinr, saved.layer[layer].rsrp,
                saved.layer[layer].timing, saved.layer[layer].cfo);
      end
      $fwrite(out_file, "\n");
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
    cut_depth = -1;
    cut_seen = 0;
    job = '0;
    eq_valid = 1'b0;
    tdec_valid = 1'b0;
    eq = '0;
    tdec = '0;
    llr_ready = 1'b0;
    report_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (eq_ready || tdec_ready) begin
      $display("ERROR: ready during reset");
      errors++;
    end
    @(posedge clk);
    forever begin
      parse_job(found);
      if (!found) break;
      // the job is first cut by a flush at each depth of the report's reciprocal, and the
      // last flush starts the recorded run
      if (jobs == SweepJob) begin
        if (field[14] != 0) $fatal(1, "job %0d of the depth sweep is an aborted job", jobs);
        for (int depth = 0; depth < RecipDepths; depth++) run_job(depth);
        $display("job %0d restarted after a flush at each reciprocal depth", jobs);
      end
      run_job(-1);
      jobs++;
    end
    $fclose(out_file);
    if (errors == 0) $display("PASS: %0d jobs", jobs);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
