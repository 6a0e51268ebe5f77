package ckd_tb_pkg;

  import ckd_pkg::*;

  typedef logic [BeatBits-1:0] beat_t;
  typedef logic [BeatBytes-1:0] strb_t;

  // failure bookkeeping
  int unsigned error_count = 0;
  int unsigned error_limit = 20;
  longint unsigned cycle = 0;
  // macro port selects over the whole block, counted by the probes bound to every macro model
  longint unsigned sram_selects = 0;

  // monitors wait for the first reset, like the assertions of the DUT
  bit checks_on = 0;

  function automatic void fail(string message);
    error_count++;
    if (error_count <= error_limit) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic string status_name(int status);
    case (status)
      StatusOk: return "OK";
      StatusInvalid: return "INVALID";
      StatusAborted: return "ABORTED";
      StatusBusError: return "BUS_ERROR";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  function automatic string without_hex_prefix(string line);
    string result = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "0" && i + 1 < line.len() && (line[i+1] == "x" || line[i+1] == "X") &&
          (i == 0 || line[i-1] == " ")) begin
        i++;
        continue;
      end
      result = {result, string'(line[i])};
    end
    return result;
  endfunction

  function automatic bit is_blank(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] != " " && line[i] != "\n" && line[i] != "\t" && line[i] != "\r") return 0;
    end
    return 1;
  endfunction

  // llr region of one job and stream
  typedef struct {
    int job;
    int stream;
    longint unsigned base;
    longint unsigned bytes;
  } region_t;

  typedef struct {
    int bank;
    int set;
    int tap;
    int value;
  } coef_write_t;

  // one line of expect_records.txt
  typedef struct {
    logic [31:0] tag;
    int status;
    int error;
    longint unsigned bytes[MaxStreams];
    int sinr[MaxLayers];
    int rsrp[MaxLayers];
    int timing[MaxLayers];
    int cfo[MaxLayers];
  } expect_record_t;

  // case configuration
  class case_config;
    string folder;
    longint unsigned dring_base = 0;
    int dring_log2 = 0;
    longint unsigned cring_base = 0;
    int cring_log2 = 0;
    int jobs = 0;
    int slot_ready = 0;
    int seed = 0;
    region_t regions[$];
    coef_write_t coefs[$];
    expect_record_t records[$];

    function new(string folder);
      this.folder = folder;
    endfunction

    function automatic bit load();
      int file;
      string line;
      string key;
      int line_number = 0;
      bit ok = 1;
      bit seen_dring = 0;
      bit seen_cring = 0;
      bit seen_jobs = 0;
      file = $fopen({folder, "/config.txt"}, "r");
      if (file == 0) begin
        fail($sformatf("cannot open %s/config.txt", folder));
        return 0;
      end
      while ($fgets(
          line, file
      ) > 0) begin
        int count;
        line_number++;
        if (is_blank(line)) continue;
        count = $sscanf(line, "%s", key);
        if (key == "dring_base") begin
          count = $sscanf(line, "%s 0x%h", key, dring_base);
          seen_dring = 1;
        end else if (key == "dring_log2") count = $sscanf(line, "%s %d", key, dring_log2);
        else if (key == "cring_base") begin
          count = $sscanf(line, "%s 0x%h", key, cring_base);
          seen_cring = 1;
        end else if (key == "cring_log2") count = $sscanf(line, "%s %d", key, cring_log2);
        else if (key == "jobs") begin
          count = $sscanf(line, "%s %d", key, jobs);
          seen_jobs = 1;
        end else if (key == "slot_ready") count = parse_number_field(line, slot_ready);
        else if (key == "seed") count = $sscanf(line, "%s %d", key, seed);
        else if (key == "coef") begin
          coef_write_t coef;
          count = $sscanf(line, "%s %d %d %d %d", key, coef.bank, coef.set, coef.tap, coef.value);
          if (count == 5) coefs.push_back(coef);
          else count = 0;
        end else if (key == "region") begin
          region_t region;
          count = $sscanf(line, "%s %d %d 0x%h %d", key, region.job, region.stream, region.base,
                          region.bytes);
          if (count == 5) regions.push_back(region);
          else count = 0;
        end else count = 0;
        if (count < 2) begin
          fail($sformatf("%s/config.txt:%0d unparsable: %s", folder, line_number, line));
          ok = 0;
        end
      end
      $fclose(file);
      if (!(seen_dring && seen_cring && seen_jobs)) begin
        fail($sformatf("%s/config.txt lacks a ring or job count line", folder));
        ok = 0;
      end
      return ok && load_records();
    endfunction

    // slot_ready may be written in decimal or with 0x
    static function automatic int parse_number_field(string line, output int value);
      string key;
      string text;
      int count;
      count = $sscanf(line, "%s %s", key, text);
      if (count != 2) return 0;
      if (text.len() > 2 && text.substr(0, 1) == "0x") begin
        value = text.substr(2, text.len() - 1).atohex();
      end else begin
        value = text.atoi();
      end
      return 2;
    endfunction

    function automatic bit load_records();
      int file;
      string line;
      int line_number = 0;
      bit ok = 1;
      file = $fopen({folder, "/expect_records.txt"}, "r");
      if (file == 0) begin
        fail($sformatf("cannot open %s/expect_records.txt", folder));
        return 0;
      end
      while ($fgets(
          line, file
      ) > 0) begin
        expect_record_t record;
        int count;
        line_number++;
        if (is_blank(line)) continue;
        line = without_hex_prefix(line);
        count = $sscanf(
            line,
            "tag %h status %d error %d bytes %d %d %d %d sinr %d %d %d %d rsrp %d %d %d %d timing %d %d %d %d cfo %d %d %d %d",
            record.tag,
            record.status,
            record.error,
            record.bytes[0],
            record.bytes[1],
            record.bytes[2],
            record.bytes[3],
            record.sinr[0],
            record.sinr[1],
            record.sinr[2],
            record.sinr[3],
            record.rsrp[0],
            record.rsrp[1],
            record.rsrp[2],
            record.rsrp[3],
            record.timing[0],
            record.timing[1],
            record.timing[2],
            record.timing[3],
            record.cfo[0],
            record.cfo[1],
            record.cfo[2],
            record.cfo[3]
        );
        if (count != 23) begin
          fail($sformatf("%s/expect_records.txt:%0d unparsable: %s", folder, line_number, line));
          ok = 0;
        end else begin
          records.push_back(record);
        end
      end
      $fclose(file);
      if (records.size() != jobs) begin
        fail($sformatf("%s: %0d expected records for %0d jobs", folder, records.size(), jobs));
        ok = 0;
      end
      return ok;
    endfunction
  endclass

  // descriptors built by the directed tests
  function automatic desc_t base_desc(logic [31:0] tag, longint unsigned grid,
                                      longint unsigned llr);
    desc_t desc;
    desc = '0;
    desc.tag = tag;
    desc.slot_number = 5'd3;
    desc.carrier_start = 12'd0;
    desc.prb_start = prb_t'(0);
    desc.prb_count = prb_t'(4);
    desc.symbol_start = symbol_t'(0);
    desc.symbol_count = symbol_t'(14);
    desc.cdm_no_data = 2'd2;
    desc.dmrs_scale = 16'h4000;
    desc.num_layers = 3'd1;
    desc.num_antennas = 3'd1;
    desc.layer[0].qm = 4'd2;
    desc.layer[0].nid0 = 16'd17;
    desc.grid_base[0] = grid;
    desc.symbol_stride = 32'd4 * SubcarriersPerPrb * CarrierPrbs;
    desc.llr_base[0] = llr;
    return desc;
  endfunction

  typedef struct {
    longint unsigned addr;
    logic [31:0] mask;
    beat_t data;
  } llr_line_t;

  // sparse memory image, one entry per 32-byte beat, and the llr bytes written per job
  class mem_image;
    beat_t beats[longint unsigned];
    logic [BeatBytes-1:0] written_mask[longint unsigned];
    int written_job[longint unsigned];

    function void write_beat(longint unsigned addr, beat_t data);
      beats[addr/BeatBytes] = data;
    endfunction

    function beat_t read_beat(longint unsigned addr);
      longint unsigned key = addr / BeatBytes;
      if (beats.exists(key)) return beats[key];
      return '0;
    endfunction

    function logic [7:0] read_byte(longint unsigned addr);
      beat_t beat = read_beat(addr);
      return beat[8*(addr%BeatBytes)+:8];
    endfunction

    // mem.hex: one beat per line, address then 256-bit little-endian data
    function bit load_hex(string path);
      int file;
      string line;
      int line_number = 0;
      file = $fopen(path, "r");
      if (file == 0) begin
        fail($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fgets(
          line, file
      ) > 0) begin
        longint unsigned addr;
        beat_t data;
        line_number++;
        if (is_blank(line)) continue;
        if ($sscanf(line, "%h %h", addr, data) != 2 || addr % BeatBytes != 0) begin
          fail($sformatf("%s:%0d unparsable: %s", path, line_number, line));
          $fclose(file);
          return 0;
        end
        write_beat(addr, data);
      end
      $fclose(file);
      return 1;
    endfunction

    function void put_desc(longint unsigned base, int index, desc_t desc);
      logic [DescBits-1:0] bits = DescBits'(desc);
      for (int b = 0; b < DescBeats; b++)
      write_beat(base + longint'(index) * DescBytes + longint'(b) * BeatBytes,
                 bits[b*BeatBits+:BeatBits]);
    endfunction

    function desc_t get_desc(longint unsigned base, int index);
      logic [DescBits-1:0] bits;
      for (int b = 0; b < DescBeats; b++)
      bits[b*BeatBits+:BeatBits] =
          read_beat(base + longint'(index) * DescBytes + longint'(b) * BeatBytes);
      return desc_t'(bits);
    endfunction

    function record_t get_record(longint unsigned base, int index);
      logic [RecordBits-1:0] bits;
      for (int b = 0; b < RecordBeats; b++)
      bits[b*BeatBits+:BeatBits] =
          read_beat(base + longint'(index) * RecordBytes + longint'(b) * BeatBytes);
      return record_t'(bits);
    endfunction

    // llr image against the model, within one LSB, and no byte outside it written
    function void check_llr(const ref llr_line_t lines[$]);
      logic [BeatBytes-1:0] expected_mask[longint unsigned];
      int wrong = 0;
      int missing = 0;
      int extra = 0;
      foreach (lines[i]) begin
        longint unsigned key = lines[i].addr / BeatBytes;
        if (!expected_mask.exists(key)) expected_mask[key] = '0;
        expected_mask[key] |= lines[i].mask;
        for (int b = 0; b < BeatBytes; b++) begin
          logic signed [7:0] got;
          logic signed [7:0] want;
          int difference;
          if (!lines[i].mask[b]) continue;
          got = read_byte(lines[i].addr + longint'(b));
          want = lines[i].data[8*b+:8];
          difference = int'(got) - int'(want);
          if (!written_mask.exists(key) || !written_mask[key][b]) begin
            if (missing++ < 5) fail($sformatf("LLR byte %h never written", lines[i].addr + b));
          end else if (difference > 1 || difference < -1) begin
            if (wrong++ < 10)
              fail($sformatf("LLR byte %h is %0d, expected %0d", lines[i].addr + b, got, want));
          end
        end
      end
      foreach (written_mask[key]) begin
        logic [BeatBytes-1:0] allowed = expected_mask.exists(key) ? expected_mask[key] : '0;
        if ((written_mask[key] & ~allowed) != '0 && extra++ < 5)
          fail($sformatf(
               "bytes %h of beat %h written outside the expected LLR image",
               written_mask[key] & ~allowed,
               key * BeatBytes
               ));
      end
      if (wrong + missing + extra > 0)
        fail($sformatf("LLR image: %0d wrong, %0d missing, %0d extra bytes", wrong, missing, extra
             ));
    endfunction
  endclass

  // register requests, served by the one process that owns the AXI4-Lite driver
  class reg_port;
    bit pending = 0;
    bit write;
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] read_data;
    logic [1:0] resp;

    task access (bit write, logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                 output logic [31:0] read_data, output logic [1:0] resp);
      wait (!pending);
      this.write = write;
      this.addr = addr;
      this.data = data;
      this.strb = strb;
      pending = 1;
      wait (!pending);
      read_data = this.read_data;
      resp = this.resp;
    endtask

    task write_check(logic [31:0] addr, logic [31:0] data, logic [1:0] expected);
      logic [31:0] unused;
      logic [ 1:0] resp;
      access (1, addr, data, 4'hF, unused, resp);
      if (resp != expected)
        fail($sformatf(
             "write %h to register %h: response %0d, expected %0d", data, addr, resp, expected));
    endtask

    task read_check(logic [31:0] addr, output logic [31:0] data, input logic [1:0] expected);
      logic [1:0] resp;
      access (0, addr, 0, 4'h0, data, resp);
      if (resp != expected)
        fail($sformatf("read of register %h: response %0d, expected %0d", addr, resp, expected));
    endtask

    task expect_value(logic [31:0] addr, logic [31:0] expected, logic [31:0] mask, string what);
      logic [31:0] data;
      read_check(addr, data, RespOkay);
      if ((data & mask) != (expected & mask))
        fail($sformatf(
             "%s: register %h reads %h, expected %h under mask %h", what, addr, data, expected, mask
             ));
    endtask
  endclass

  class record_check;
    static function void directed(int position, record_t record, desc_t desc, int ring_index,
                                  int status, int error);
      if (record.tag != desc.tag || int'(record.status) != status || int'(record.error) != error ||
          int'(record.ring_index) != ring_index || record.slot_seq != desc.slot_seq ||
          record.end_of_slot != desc.end_of_slot)
        fail($sformatf(
             "record %0d: tag %h status %s error %0d index %0d seq %h eos %0d, expected tag %h status %s error %0d index %0d seq %h eos %0d",
             position,
             record.tag,
             status_name(
                 record.status
             ),
             record.error,
             record.ring_index,
             record.slot_seq,
             record.end_of_slot,
             desc.tag,
             status_name(
                 status
             ),
             error,
             ring_index,
             desc.slot_seq,
             desc.end_of_slot
             ));
      if (status != StatusOk && (record.llr_bytes != '0 || record.report != '0))
        fail($sformatf("record %0d of a job that is not OK carries byte counts or reports", position
             ));
    endfunction

    static function bit near(int got, int expected);
      return got - expected <= 1 && expected - got <= 1;
    endfunction

    static function void from_model(int job, record_t got, expect_record_t expected, desc_t desc,
                                    int ring_index);
      if (got.tag != expected.tag || int'(got.status) != expected.status ||
          int'(got.error) != expected.error || int'(got.ring_index) != ring_index ||
          got.slot_seq != desc.slot_seq || got.end_of_slot != desc.end_of_slot)
        fail($sformatf(
             "job %0d record: tag %h status %s error %0d index %0d, expected tag %h status %s error %0d index %0d",
             job,
             got.tag,
             status_name(
                 got.status
             ),
             got.error,
             got.ring_index,
             expected.tag,
             status_name(
                 expected.status
             ),
             expected.error,
             ring_index
             ));
      for (int s = 0; s < MaxStreams; s++) begin
        if (longint'(got.llr_bytes[s]) != expected.bytes[s])
          fail($sformatf(
               "job %0d stream %0d: %0d LLR bytes, expected %0d",
               job,
               s,
               got.llr_bytes[s],
               expected.bytes[s]
               ));
      end
      for (int l = 0; l < MaxLayers; l++) begin
        int sinr;
        int rsrp;
        int timing;
        int cfo;
        sinr = int'(got.report.layer[l].sinr);
        rsrp = int'(got.report.layer[l].rsrp);
        timing = int'(got.report.layer[l].timing);
        cfo = int'(got.report.layer[l].cfo);
        if (!near(
                sinr, expected.sinr[l]
            ) || !near(
                rsrp, expected.rsrp[l]
            ) || !near(
                timing, expected.timing[l]
            ) || !near(
                cfo, expected.cfo[l]
            ))
          fail($sformatf(
               "job %0d layer %0d reports sinr %0d rsrp %0d timing %0d cfo %0d, expected %0d %0d %0d %0d",
               job,
               l,
               sinr,
               rsrp,
               timing,
               cfo,
               expected.sinr[l],
               expected.rsrp[l],
               expected.timing[l],
               expected.cfo[l]
               ));
      end
    endfunction
  endclass

  // pt-rs geometry from the descriptor, as the interface chapter gives it
  function automatic bit ptrs_port_on(desc_t desc, int port);
    return !desc.dfts && desc.ptrs_port[port].enable;
  endfunction

  function automatic bit has_ptrs(desc_t desc);
    for (int p = 0; p < MaxPtrsPorts; p++) if (ptrs_port_on(desc, p)) return 1;
    return 0;
  endfunction

  // the distance from the latest DMRS symbol, or from the first symbol of the allocation,
  // is a multiple of L
  function automatic symbol_mask_t ptrs_symbols_of(desc_t desc, int port, symbol_mask_t dmrs);
  /* verilator no_inline_task */
    symbol_mask_t mask = '0;
    int first = int'(desc.symbol_start);
    int last = first + int'(desc.symbol_count);
    int density = int'(desc.ptrs_port[port].time_density);
    int reference = first;
    if (!ptrs_port_on(desc, port) || density == 0) return '0;
    for (int l = first; l < last && l < SymbolsPerSlot; l++) begin
      if (dmrs[l]) reference = l;
      else if ((l - reference) % density == 0) mask[l] = 1;
    end
    return mask;
  endfunction

  // the port has a PT-RS RE in allocation PRB n
  function automatic bit ptrs_in_prb(desc_t desc, int port, int n);
    int density = int'(desc.ptrs_port[port].freq_density);
    int offset = int'(desc.ptrs_port[port].rb_offset);
    return density > 0 && n >= offset && (n - offset) % density == 0;
  endfunction

  function automatic int ptrs_port_prbs(desc_t desc, int port);
  /* verilator no_inline_task */
    int count = 0;
    for (int n = 0; n < int'(desc.prb_count); n++) count += int'(ptrs_in_prb(desc, port, n));
    return count;
  endfunction

  // beat addresses of the PT-RS reads of one job: symbols in increasing order, then PRB, then
  // port, then antenna
  function automatic void ptrs_read_beats(desc_t desc, symbol_mask_t dmrs,
                                          ref longint unsigned beats[$]);
  /* verilator no_inline_task */
    symbol_mask_t masks[MaxPtrsPorts];
    for (int p = 0; p < MaxPtrsPorts; p++) masks[p] = ptrs_symbols_of(desc, p, dmrs);
    for (int l = 0; l < SymbolsPerSlot; l++) begin
      for (int n = 0; n < int'(desc.prb_count); n++) begin
        for (int p = 0; p < MaxPtrsPorts; p++) begin
          longint unsigned sc;
          if (!masks[p][l] || !ptrs_in_prb(desc, p, n)) continue;
          sc = SubcarriersPerPrb * longint'(int'(desc.prb_start) + n) +
              longint'(desc.ptrs_port[p].re_offset);
          for (int a = 0; a < int'(desc.num_antennas) && a < MaxAntennas; a++)
          beats.push_back((longint'(desc.grid_base[a]) + longint'(l) * longint'(desc.symbol_stride)
                           + 4 * sc) / BeatBytes);
        end
      end
    end
  endfunction

  function automatic logic [DescBits-1:0] desc_bits(desc_t desc);
    return DescBits'(desc);
  endfunction

  function automatic record_t bits_to_record(logic [RecordBits-1:0] bits);
    return record_t'(bits);
  endfunction


endpackage
