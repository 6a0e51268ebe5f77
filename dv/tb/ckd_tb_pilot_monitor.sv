module ckd_tb_pilot_monitor
  import ckd_pkg::*;
  import ckd_tb_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   pilot_valid_i,
    input logic   pilot_ready_i,
    input pilot_t pilot_i,
    input int     job_i
);

  typedef struct {
    int job;
    int symbol;
    int sc;
    int second;
    logic [3:0] code[MaxLayers];
    bit check_value;
    cplx16_t value;
  } pilot_line_t;

  typedef pilot_line_t job_lines_t[$];

  localparam longint SymbolKey = 65536;

  job_lines_t expected[int];
  desc_t descs[int];
  int position[int];
  bit enabled = 0;
  int mismatches = 0;

  // the running job's number in the case is job_i plus this offset
  int job_offset = 0;

  function automatic bit load(string folder);
    int file;
    string line;
    int line_number = 0;
    file = $fopen({folder, "/pilots.txt"}, "r");
    expected.delete();
    descs.delete();
    restart(0);
    if (file == 0) begin
      fail($sformatf("cannot open %s/pilots.txt", folder));
      return 0;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      pilot_line_t entry;
      int count;
      line_number++;
      if (is_blank(line)) continue;
      count = $sscanf(
          line,
          "%d %d %d %d %h %h %h %h",
          entry.job,
          entry.symbol,
          entry.sc,
          entry.second,
          entry.code[0],
          entry.code[1],
          entry.code[2],
          entry.code[3]
      );
      if (count != 8) begin
        fail($sformatf("%s/pilots.txt:%0d unparsable: %s", folder, line_number, line));
        $fclose(file);
        return 0;
      end
      entry.check_value = 0;
      entry.value = '0;
      expected[entry.job].push_back(entry);
    end
    $fclose(file);
    enabled = 1;
    return 1;
  endfunction

  // A transform-precoded pilot is the sequence value that firmware placed for its DMRS
  // symbol, taken in increasing subcarrier order, as in the model's receiver. The monitor
  // reads it from the case image, which the model wrote.
  function automatic void load_sequences(int job, desc_t desc, mem_image image);
    int number[int];
    int ordinal[longint];
    int symbol_count = 0;
    descs[job] = desc;
    if (!expected.exists(job) || !desc.dfts) return;
    foreach (expected[job][i]) begin
      if (!expected[job][i].code[0][2]) continue;
      number[expected[job][i].symbol] = 0;
      ordinal[pilot_key(expected[job][i].symbol, expected[job][i].sc)] = 0;
    end

    // associative arrays iterate in increasing key order
    foreach (number[symbol]) number[symbol] = symbol_count++;
    foreach (number[symbol]) begin
      int count = 0;
      foreach (ordinal[key]) if (key / SymbolKey == longint'(symbol)) ordinal[key] = count++;
    end

    foreach (expected[job][i]) begin
      longint unsigned addr;
      logic [31:0] word;
      if (!expected[job][i].code[0][2]) continue;
      addr = longint'(desc.seq_base) +
          longint'(number[expected[job][i].symbol]) * longint'(desc.seq_stride) +
          4 * longint'(ordinal[pilot_key(expected[job][i].symbol, expected[job][i].sc)]);
      for (int b = 0; b < 4; b++) word[8*b+:8] = image.read_byte(addr + longint'(b));
      expected[job][i].check_value = 1;
      expected[job][i].value = cplx16_t'(word);
    end
  endfunction

  function automatic longint pilot_key(int symbol, int sc);
    return longint'(symbol) * SymbolKey + longint'(sc);
  endfunction

  function automatic void restart(int offset);
    position.delete();
    job_offset = offset;
  endfunction

  function automatic int delivered(int job);
    return position.exists(job) ? position[job] : 0;
  endfunction

  function automatic int expected_count(int job);
    return expected.exists(job) ? expected[job].size() : 0;
  endfunction

  function automatic string codes_of(pilot_t pilot);
    string text = "";
    for (int l = 0; l < MaxLayers; l++) text = {text, $sformatf("%h", code_of(pilot.layer[l]))};
    return text;
  endfunction

  function automatic logic [3:0] code_of(pilot_qpsk_t layer);
    return {1'b0, layer.present, layer.neg_i, layer.neg_q};
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && enabled && pilot_valid_i && pilot_ready_i) begin
      int job;
      int index;
      job   = job_i + job_offset;
      index = delivered(job);
      if (index >= expected_count(job)) begin
        if (mismatches++ < 5)
          fail($sformatf("pilot %0d of job %0d beyond the expected stream", index, job));
      end else begin
        pilot_line_t entry;
        bit same;
        entry = expected[job][index];
        same = entry.symbol == int'(pilot_i.symbol) && entry.sc == int'(pilot_i.sc) &&
            entry.second == int'(pilot_i.second);
        for (int l = 0; l < MaxLayers; l++) same &= entry.code[l] == code_of(pilot_i.layer[l]);
        if (entry.check_value) same &= entry.value == pilot_i.seq_value;
        if (!same && mismatches++ < 5)
          fail($sformatf(
               "pilot %0d of job %0d: symbol %0d sc %0d second %0d codes %s value %h, expected symbol %0d sc %0d second %0d codes %h%h%h%h value %s",
               index,
               job,
               pilot_i.symbol,
               pilot_i.sc,
               pilot_i.second,
               codes_of(
                   pilot_i
               ),
               pilot_i.seq_value,
               entry.symbol,
               entry.sc,
               entry.second,
               entry.code[0],
               entry.code[1],
               entry.code[2],
               entry.code[3],
               entry.check_value ? $sformatf(
                   "%h", entry.value
               ) : "any"
               ));
      end
      position[job] = index + 1;
    end
  end

endmodule
