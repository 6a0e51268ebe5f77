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
  } pilot_line_t;

  pilot_line_t expected[$];
  bit enabled = 0;
  int index = 0;
  int mismatches = 0;

  function automatic bit load(string folder);
    int file;
    string line;
    int line_number = 0;
    file = $fopen({folder, "/pilots.txt"}, "r");
    expected.delete();
    index = 0;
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
      expected.push_back(entry);
    end
    $fclose(file);
    enabled = 1;
    return 1;
  endfunction

  function automatic logic [3:0] code_of(pilot_qpsk_t layer);
    return {1'b0, layer.present, layer.neg_i, layer.neg_q};
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && enabled && pilot_valid_i && pilot_ready_i) begin
      if (index >= expected.size()) begin
        if (mismatches++ < 5) fail($sformatf("pilot %0d beyond the expected stream", index));
      end else begin
        pilot_line_t entry;
        bit same;
        entry = expected[index];
        same = entry.job == job_i && entry.symbol == int'(pilot_i.symbol) &&
            entry.sc == int'(pilot_i.sc) && entry.second == int'(pilot_i.second);
        for (int l = 0; l < MaxLayers; l++) same &= entry.code[l] == code_of(pilot_i.layer[l]);
        if (!same && mismatches++ < 5)
          fail($sformatf(
               "pilot %0d: job %0d symbol %0d sc %0d second %0d codes %h%h%h%h, expected job %0d symbol %0d sc %0d second %0d codes %h%h%h%h",
               index,
               job_i,
               pilot_i.symbol,
               pilot_i.sc,
               pilot_i.second,
               code_of(
                   pilot_i.layer[0]
               ),
               code_of(
                   pilot_i.layer[1]
               ),
               code_of(
                   pilot_i.layer[2]
               ),
               code_of(
                   pilot_i.layer[3]
               ),
               entry.job,
               entry.symbol,
               entry.sc,
               entry.second,
               entry.code[0],
               entry.code[1],
               entry.code[2],
               entry.code[3]
               ));
      end
      index++;
    end
  end

endmodule
