module tb_ckd_cmd_decode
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

  localparam int unsigned DescValues = 27 + 9 * MaxLayers + MaxAntennas + MaxStreams + 1 +
      6 * MaxPtrsPorts + 2 * MaxLayers + 5 + 1;
  localparam int unsigned ExpectValues = 4 + MaxStreams + 1 + 2 * MaxPositions + 1 +
      4 * SymbolsPerSlot + 2 + 9 * MaxPtrsPorts + 1 + 2 * MaxLayers + 6;
  localparam int unsigned Values = DescValues + ExpectValues;
  localparam int unsigned MaxGap = 3;

  typedef struct {
    desc_t desc;
    ring_index_t ring_index;
    job_t job;
    error_e error;
    bit ptrs_checked;
    int unsigned index;
    longint unsigned cycle;
  } vector_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid_in = 1'b0;
  desc_t desc_in;
  ring_index_t ring_index_in;
  logic valid_out;
  job_t job_out;
  error_e error_out;

  ckd_cmd_decode #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid_in),
      .desc_i      (desc_in),
      .ring_index_i(ring_index_in),
      .valid_o     (valid_out),
      .job_o       (job_out),
      .error_o     (error_out)
  );

  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  vector_t vectors[$];
  vector_t pending[$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned error_seen[int];
  int unsigned latency_seen[int];
  int unsigned unchecked = 0;
  int unsigned ptrs_checked = 0;

  function automatic desc_t random_desc();
    desc_t desc;
    for (int unsigned word = 0; word < DescBits / 32; word++) begin
      desc[word*32+:32] = $urandom();
    end
    return desc;
  endfunction

  // one vector line: descriptor fields, then the reference's results
  function automatic vector_t build(input logic [63:0] value[Values], input int unsigned index);
    vector_t vector;
    int unsigned at;
    desc_t d;
    job_t j;

    d = random_desc();
    at = 0;
    d.tag = 32'(value[at++]);
    d.slot_seq = 16'(value[at++]);
    d.slot_number = 5'(value[at++]);
    d.end_of_slot = 1'(value[at++]);
    d.irq = 1'(value[at++]);
    d.carrier_start = CrbWidth'(value[at++]);
    d.prb_start = prb_t'(value[at++]);
    d.prb_count = prb_t'(value[at++]);
    d.symbol_start = symbol_t'(value[at++]);
    d.symbol_count = symbol_t'(value[at++]);
    d.mapping_type_b = 1'(value[at++]);
    d.dmrs_type2 = 1'(value[at++]);
    d.double_symbol = 1'(value[at++]);
    d.additional_positions = 2'(value[at++]);
    d.typea_pos3 = 1'(value[at++]);
    d.cdm_no_data = 2'(value[at++]);
    d.cdm_scramble_en = 1'(value[at++]);
    d.dmrs_scale = 16'(value[at++]);
    d.num_layers = 3'(value[at++]);
    d.num_antennas = 3'(value[at++]);
    d.dfts = 1'(value[at++]);
    d.cov_group_log2 = 3'(value[at++]);
    d.fir_bank = 1'(value[at++]);
    d.diag_load = 32'(value[at++]);
    d.symbol_stride = 32'(value[at++]);
    d.seq_stride = 32'(value[at++]);
    d.seq_base = value[at++];
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      d.layer[layer].stream = 2'(value[at++]);
      d.layer[layer].qm = 4'(value[at++]);
      d.layer[layer].cdm_group = 2'(value[at++]);
      d.layer[layer].delta = 3'(value[at++]);
      d.layer[layer].wf_neg = 1'(value[at++]);
      d.layer[layer].wt_neg = 1'(value[at++]);
      d.layer[layer].nscid = 1'(value[at++]);
      d.layer[layer].nid0 = 16'(value[at++]);
      d.layer[layer].nid1 = 16'(value[at++]);
    end
    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      d.grid_base[antenna] = value[at++];
    end
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      d.llr_base[stream] = value[at++];
    end
    vector.ring_index = ring_index_t'(value[at++]);
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      d.ptrs_port[port].enable = 1'(value[at++]);
      d.ptrs_port[port].layer = 2'(value[at++]);
      d.ptrs_port[port].freq_density = 3'(value[at++]);
      d.ptrs_port[port].time_density = 3'(value[at++]);
      d.ptrs_port[port].re_offset = 4'(value[at++]);
      d.ptrs_port[port].rb_offset = 3'(value[at++]);
    end
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      d.ptrs_take[layer].take = 1'(value[at++]);
      d.ptrs_take[layer].port = ptrs_port_t'(value[at++]);
    end
    d.ptrs_dfts.enable = 1'(value[at++]);
    d.ptrs_dfts.groups = 4'(value[at++]);
    d.ptrs_dfts.samples = 4'(value[at++]);
    d.ptrs_dfts.time_density = 3'(value[at++]);
    d.ptrs_dfts.cover_index = 2'(value[at++]);
    d.ptrs_nid = 16'(value[at++]);

    // plain copies
    j = '0;
    j.tag = d.tag;
    j.ring_index = vector.ring_index;
    j.slot_seq = d.slot_seq;
    j.end_of_slot = d.end_of_slot;
    j.irq = d.irq;
    j.slot_number = d.slot_number;
    j.carrier_start = d.carrier_start;
    j.prb_start = d.prb_start;
    j.prb_count = d.prb_count;
    j.symbol_start = d.symbol_start;
    j.symbol_count = d.symbol_count;
    j.mapping_type_b = d.mapping_type_b;
    j.dmrs_type2 = d.dmrs_type2;
    j.double_symbol = d.double_symbol;
    j.cdm_scramble_en = d.cdm_scramble_en;
    j.cdm_no_data = d.cdm_no_data;
    j.dmrs_scale = d.dmrs_scale;
    j.num_layers = d.num_layers;
    j.num_antennas = d.num_antennas;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      j.layer[layer].stream = d.layer[layer].stream;
      j.layer[layer].qm = d.layer[layer].qm;
      j.layer[layer].cdm_group = d.layer[layer].cdm_group;
      j.layer[layer].delta = d.layer[layer].delta;
      j.layer[layer].wf_neg = d.layer[layer].wf_neg;
      j.layer[layer].wt_neg = d.layer[layer].wt_neg;
      j.layer[layer].nscid = d.layer[layer].nscid;
      j.layer[layer].nid0 = d.layer[layer].nid0;
      j.layer[layer].nid1 = d.layer[layer].nid1;
    end
    j.dfts = d.dfts;
    j.cov_group_log2 = d.cov_group_log2;
    j.diag_load = d.diag_load;
    j.fir_bank = d.fir_bank;
    j.grid_base = d.grid_base;
    j.symbol_stride = d.symbol_stride;
    j.seq_base = d.seq_base;
    j.seq_stride = d.seq_stride;
    j.llr_base = d.llr_base;

    // decoded fields from the reference
    vector.error = error_e'(value[at++]);
    j.layer_enable = MaxLayers'(value[at++]);
    j.antenna_enable = MaxAntennas'(value[at++]);
    j.stream_enable = MaxStreams'(value[at++]);
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      j.stream_bytes[stream] = StreamBytesWidth'(value[at++]);
    end
    j.num_positions = 3'(value[at++]);
    for (int unsigned position = 0; position < MaxPositions; position++) begin
      j.position_symbol[position] = symbol_t'(value[at++]);
    end
    for (int unsigned position = 0; position < MaxPositions; position++) begin
      j.position_time2[position] = 5'(value[at++]);
    end
    j.cfo_scale = 16'(value[at++]);
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      j.symbol_map[symbol].dmrs = 1'(value[at++]);
      j.symbol_map[symbol].data = 1'(value[at++]);
      j.symbol_map[symbol].second = 1'(value[at++]);
      j.symbol_map[symbol].position = position_t'(value[at++]);
    end
    vector.ptrs_checked = 1'(value[at++]);
    j.ptrs = 1'(value[at++]);
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      j.ptrs_port[port].enable = 1'(value[at++]);
      j.ptrs_port[port].layer = 2'(value[at++]);
      j.ptrs_port[port].stream = 2'(value[at++]);
      j.ptrs_port[port].own_layers = MaxLayers'(value[at++]);
      j.ptrs_port[port].density4 = 1'(value[at++]);
      j.ptrs_port[port].re_offset = 4'(value[at++]);
      j.ptrs_port[port].rb_offset = 2'(value[at++]);
      j.ptrs_port[port].prbs = prb_t'(value[at++]);
      j.ptrs_port[port].symbols = symbol_mask_t'(value[at++]);
    end
    j.ptrs_symbols = symbol_mask_t'(value[at++]);
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      j.ptrs_take[layer] = 1'(value[at++]);
    end
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      j.ptrs_take_port[layer] = ptrs_port_t'(value[at++]);
    end
    j.ptrs_dfts.enable = 1'(value[at++]);
    j.ptrs_dfts.groups = 4'(value[at++]);
    j.ptrs_dfts.samples = 3'(value[at++]);
    j.ptrs_dfts.cover_index = 2'(value[at++]);
    j.ptrs_dfts.nid = 16'(value[at++]);
    j.ptrs_dfts.symbols = symbol_mask_t'(value[at++]);
    if (at != Values) $fatal(1, "vector layout mismatch: %0d values used of %0d", at, Values);

    vector.desc  = d;
    vector.job   = j;
    vector.index = index;
    vector.cycle = 0;
    return vector;
  endfunction

  task automatic load(input string path);
    int fd;
    int count;
    logic [63:0] value[Values];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "no vector count in %s", path);
    for (int index = 0; index < count; index++) begin
      for (int unsigned at = 0; at < Values; at++) begin
        if ($fscanf(fd, "%h", value[at]) != 1) begin
          $fatal(1, "vector %0d: value %0d unreadable", index, at);
        end
      end
      vectors.push_back(build(value, index));
    end
    $fclose(fd);
    if (vectors.size() == 0) $fatal(1, "no vectors in %s", path);
  endtask

  task automatic mismatch(input vector_t vector, input string field, input logic [63:0] got,
                          input logic [63:0] expected);
    errors++;
    if (errors <= 20) begin
      $display("vector %0d: %s is 0x%0h, expected 0x%0h", vector.index, field, got, expected);
    end
  endtask

  // fields widen to 64 bits for the report
  /* verilator lint_off WIDTHEXPAND */
  task automatic compare(input vector_t vector);
    job_t j;
    int unsigned latency;
    j = vector.job;

    // a cp-ofdm job with a pt-rs port takes the longer path, every other job the old one
    latency = j.ptrs ? u_dut.PtrsDecodeLatency : u_dut.DecodeLatency;
    if (cycle - vector.cycle != longint'(latency)) begin
      mismatch(vector, "latency", cycle - vector.cycle, latency);
    end
    latency_seen[latency]++;

    // An invalid descriptor with a pt-rs field leaves the decoded pt-rs fields and the
    // byte counts open, because its record carries neither, so they are not compared.
    if (!vector.ptrs_checked) begin
      j.stream_bytes = job_out.stream_bytes;
      j.ptrs_port = job_out.ptrs_port;
      j.ptrs_symbols = job_out.ptrs_symbols;
      j.ptrs_dfts = job_out.ptrs_dfts;
      unchecked++;
    end else if (j.ptrs || j.ptrs_dfts.enable) begin
      ptrs_checked++;
    end
    if (job_out.ptrs != j.ptrs) mismatch(vector, "ptrs", job_out.ptrs, j.ptrs);
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      if (job_out.ptrs_port[port] != j.ptrs_port[port]) begin
        mismatch(vector, $sformatf("ptrs_port[%0d]", port), 64'(job_out.ptrs_port[port]),
                 64'(j.ptrs_port[port]));
      end
    end
    if (job_out.ptrs_symbols != j.ptrs_symbols) begin
      mismatch(vector, "ptrs_symbols", job_out.ptrs_symbols, j.ptrs_symbols);
    end
    if (job_out.ptrs_take != j.ptrs_take) begin
      mismatch(vector, "ptrs_take", job_out.ptrs_take, j.ptrs_take);
    end
    if (job_out.ptrs_take_port != j.ptrs_take_port) begin
      mismatch(vector, "ptrs_take_port", job_out.ptrs_take_port, j.ptrs_take_port);
    end
    if (job_out.ptrs_dfts != j.ptrs_dfts) begin
      mismatch(vector, "ptrs_dfts", 64'(job_out.ptrs_dfts), 64'(j.ptrs_dfts));
    end
    if (error_out != vector.error) mismatch(vector, "error", error_out, vector.error);
    error_seen[int'(error_out)]++;

    if (job_out.tag != j.tag) mismatch(vector, "tag", job_out.tag, j.tag);
    if (job_out.ring_index != j.ring_index) begin
      mismatch(vector, "ring_index", job_out.ring_index, j.ring_index);
    end
    if (job_out.slot_seq != j.slot_seq) mismatch(vector, "slot_seq", job_out.slot_seq, j.slot_seq);
    if (job_out.end_of_slot != j.end_of_slot) begin
      mismatch(vector, "end_of_slot", job_out.end_of_slot, j.end_of_slot);
    end
    if (job_out.irq != j.irq) mismatch(vector, "irq", job_out.irq, j.irq);
    if (job_out.slot_number != j.slot_number) begin
      mismatch(vector, "slot_number", job_out.slot_number, j.slot_number);
    end
    if (job_out.carrier_start != j.carrier_start) begin
      mismatch(vector, "carrier_start", job_out.carrier_start, j.carrier_start);
    end
    if (job_out.prb_start != j.prb_start) begin
      mismatch(vector, "prb_start", job_out.prb_start, j.prb_start);
    end
    if (job_out.prb_count != j.prb_count) begin
      mismatch(vector, "prb_count", job_out.prb_count, j.prb_count);
    end
    if (job_out.symbol_start != j.symbol_start) begin
      mismatch(vector, "symbol_start", job_out.symbol_start, j.symbol_start);
    end
    if (job_out.symbol_count != j.symbol_count) begin
      mismatch(vector, "symbol_count", job_out.symbol_count, j.symbol_count);
    end
    if (job_out.mapping_type_b != j.mapping_type_b) begin
      mismatch(vector, "mapping_type_b", job_out.mapping_type_b, j.mapping_type_b);
    end
    if (job_out.dmrs_type2 != j.dmrs_type2) begin
      mismatch(vector, "dmrs_type2", job_out.dmrs_type2, j.dmrs_type2);
    end
    if (job_out.double_symbol != j.double_symbol) begin
      mismatch(vector, "double_symbol", job_out.double_symbol, j.double_symbol);
    end
    if (job_out.cdm_scramble_en != j.cdm_scramble_en) begin
      mismatch(vector, "cdm_scramble_en", job_out.cdm_scramble_en, j.cdm_scramble_en);
    end
    if (job_out.cdm_no_data != j.cdm_no_data) begin
      mismatch(vector, "cdm_no_data", job_out.cdm_no_data, j.cdm_no_data);
    end
    if (job_out.dmrs_scale != j.dmrs_scale) begin
      mismatch(vector, "dmrs_scale", job_out.dmrs_scale, j.dmrs_scale);
    end
    if (job_out.num_layers != j.num_layers) begin
      mismatch(vector, "num_layers", job_out.num_layers, j.num_layers);
    end
    if (job_out.num_antennas != j.num_antennas) begin
      mismatch(vector, "num_antennas", job_out.num_antennas, j.num_antennas);
    end
    if (job_out.layer_enable != j.layer_enable) begin
      mismatch(vector, "layer_enable", job_out.layer_enable, j.layer_enable);
    end
    if (job_out.antenna_enable != j.antenna_enable) begin
      mismatch(vector, "antenna_enable", job_out.antenna_enable, j.antenna_enable);
    end
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      if (job_out.layer[layer] != j.layer[layer]) begin
        mismatch(vector, $sformatf("layer[%0d]", layer), 64'(job_out.layer[layer]),
                 64'(j.layer[layer]));
      end
    end
    if (job_out.stream_enable != j.stream_enable) begin
      mismatch(vector, "stream_enable", job_out.stream_enable, j.stream_enable);
    end
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      if (job_out.stream_bytes[stream] != j.stream_bytes[stream]) begin
        mismatch(vector, $sformatf("stream_bytes[%0d]", stream), job_out.stream_bytes[stream],
                 j.stream_bytes[stream]);
      end
    end
    if (job_out.dfts != j.dfts) mismatch(vector, "dfts", job_out.dfts, j.dfts);
    if (job_out.cov_group_log2 != j.cov_group_log2) begin
      mismatch(vector, "cov_group_log2", job_out.cov_group_log2, j.cov_group_log2);
    end
    if (job_out.diag_load != j.diag_load) begin
      mismatch(vector, "diag_load", job_out.diag_load, j.diag_load);
    end
    if (job_out.fir_bank != j.fir_bank) mismatch(vector, "fir_bank", job_out.fir_bank, j.fir_bank);
    if (job_out.fir_coef != '0) mismatch(vector, "fir_coef", 1, 0);
    if (job_out.num_positions != j.num_positions) begin
      mismatch(vector, "num_positions", job_out.num_positions, j.num_positions);
    end
    for (int unsigned position = 0; position < MaxPositions; position++) begin
      if (job_out.position_symbol[position] != j.position_symbol[position]) begin
        mismatch(vector, $sformatf("position_symbol[%0d]", position),
                 job_out.position_symbol[position], j.position_symbol[position]);
      end
      if (job_out.position_time2[position] != j.position_time2[position]) begin
        mismatch(vector, $sformatf("position_time2[%0d]", position),
                 job_out.position_time2[position], j.position_time2[position]);
      end
    end
    if ((vector.error == ErrNone) && (job_out.cfo_scale != j.cfo_scale)) begin
      mismatch(vector, "cfo_scale", job_out.cfo_scale, j.cfo_scale);
    end
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      if (job_out.symbol_map[symbol].dmrs != j.symbol_map[symbol].dmrs) begin
        mismatch(vector, $sformatf("symbol_map[%0d].dmrs", symbol), job_out.symbol_map[symbol].dmrs,
                 j.symbol_map[symbol].dmrs);
      end
      if (job_out.symbol_map[symbol].data != j.symbol_map[symbol].data) begin
        mismatch(vector, $sformatf("symbol_map[%0d].data", symbol), job_out.symbol_map[symbol].data,
                 j.symbol_map[symbol].data);
      end
      if (job_out.symbol_map[symbol].second != j.symbol_map[symbol].second) begin
        mismatch(vector, $sformatf("symbol_map[%0d].second", symbol),
                 job_out.symbol_map[symbol].second, j.symbol_map[symbol].second);
      end
      if (job_out.symbol_map[symbol].position != j.symbol_map[symbol].position) begin
        mismatch(vector, $sformatf("symbol_map[%0d].position", symbol),
                 job_out.symbol_map[symbol].position, j.symbol_map[symbol].position);
      end
    end
    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      if (job_out.grid_base[antenna] != j.grid_base[antenna]) begin
        mismatch(vector, $sformatf("grid_base[%0d]", antenna), job_out.grid_base[antenna],
                 j.grid_base[antenna]);
      end
    end
    if (job_out.symbol_stride != j.symbol_stride) begin
      mismatch(vector, "symbol_stride", job_out.symbol_stride, j.symbol_stride);
    end
    if (job_out.seq_base != j.seq_base) mismatch(vector, "seq_base", job_out.seq_base, j.seq_base);
    if (job_out.seq_stride != j.seq_stride) begin
      mismatch(vector, "seq_stride", job_out.seq_stride, j.seq_stride);
    end
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      if (job_out.llr_base[stream] != j.llr_base[stream]) begin
        mismatch(vector, $sformatf("llr_base[%0d]", stream), job_out.llr_base[stream],
                 j.llr_base[stream]);
      end
    end

    // whole struct, so that a field added to job_t cannot go unchecked
    if (job_out != j) mismatch(vector, "job_t", 0, 0);
    checked++;
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // outputs, sampled away from the clock edge
  always @(negedge clk) begin
    if (valid_out) begin
      if (pending.size() == 0) begin
        errors++;
        $display("valid_o with no descriptor in flight at cycle %0d", cycle);
      end else begin
        compare(pending.pop_front());
      end
    end
  end

  task automatic drive_now(input vector_t vector);
    valid_in = 1'b1;
    desc_in = vector.desc;
    ring_index_in = vector.ring_index;
    vector.cycle = cycle;
    pending.push_back(vector);
  endtask

  // The decoder passes copied fields straight from its descriptor input, which
  // ckd_cmd holds until the job completes, so a descriptor is held here until
  // its job has come out and been checked.
  task automatic drive(input vector_t vector);
    do begin
      @(negedge clk);
      valid_in = 1'b0;
    end while (pending.size() != 0);
    drive_now(vector);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      valid_in = 1'b0;
      if (pending.size() == 0) begin
        desc_in = random_desc();
        ring_index_in = ring_index_t'($urandom());
      end
    end
  endtask

  initial begin
    string path;
    int unsigned reset_at;
    int unsigned total;
    int unsigned lost;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    void'($urandom(7));
    load(path);
    total = vectors.size();
    reset_at = total / 2;

    desc_in = random_desc();
    ring_index_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned index = 0; index < total; index++) begin
      // reset with a descriptor in flight; it is lost and enters again in the
      // first cycle out of reset
      if (index == reset_at) begin
        drive(vectors[index]);
        void'(pending.pop_back());
        @(negedge clk);
        valid_in = 1'b0;
        #2 rst_n = 1'b0;
        lost = pending.size();
        pending.delete();
        repeat (3) begin
          @(negedge clk);
          if (valid_out) begin
            errors++;
            $display("valid_o during reset");
          end
        end
        rst_n = 1'b1;
        drive_now(vectors[index]);
      end else begin
        drive(vectors[index]);
      end
      // descriptors one at a time, some with gaps between them
      if ($urandom_range(3) == 0) idle($urandom_range(MaxGap, 1));
    end
    idle(u_dut.PtrsDecodeLatency + 2);

    if (pending.size() != 0) begin
      errors++;
      $display("%0d descriptors never came out", pending.size());
    end
    if (checked != total - lost) begin
      errors++;
      $display("checked %0d of %0d vectors, %0d lost in reset", checked, total, lost);
    end
    for (int code = 0; code <= int'(ErrPtrsAllocation); code++) begin
      if (!error_seen.exists(code)) begin
        errors++;
        $display("error code %0d never produced", code);
      end
    end

    if (!latency_seen.exists(
            u_dut.DecodeLatency
        ) || !latency_seen.exists(
            u_dut.PtrsDecodeLatency
        )) begin
      errors++;
      $display("a decode latency never seen");
    end
    if (errors != 0) begin
      $display("FAIL: %0d mismatches in %0d vectors", errors, checked);
      $fatal(1);
    end
    $display("PASS: %0d vectors, %0d lost in reset, latency %0d (%0d with pt-rs)", checked, lost,
             u_dut.DecodeLatency, u_dut.PtrsDecodeLatency);
    $display("pt-rs fields of %0d valid pt-rs jobs checked, of %0d invalid ones left open",
             ptrs_checked, unchecked);
    $finish;
  end

endmodule
