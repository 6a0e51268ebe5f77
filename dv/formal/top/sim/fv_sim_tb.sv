// the top-level proof harness under Verilator, with its free inputs drawn from a seed
module fv_sim_tb
  import ckd_pkg::*;
#(
    parameter int unsigned MaxPrbs = 2,
    parameter bit Completion = 1'b0,
    parameter int unsigned MaxWait = 2,
    parameter int unsigned Bound = 1000,
    parameter bit LightJob = 1'b0
);

  typedef enum int unsigned {
    StallNever,
    StallAlways,
    StallRandom
  } stall_mode_e;

  typedef enum int unsigned {
    ViolateNone,
    ViolateDfts,
    ViolateSlotSeq,
    ViolatePrbCount,
    ViolateLlrBase
  } violate_e;

  localparam addr_t RecordBase = 64'h4_0000;
  localparam addr_t RingEnd = RecordBase + addr_t'(2 * RecordBytes);
  localparam int unsigned LlrSpan = 4096;
  localparam addr_t AddrLimit = addr_t'(1) << AxiAddrWidth;
  localparam int unsigned GateRunCycles = 12000;
  localparam int unsigned IdleLimit = 64;
  localparam int unsigned DoorbellLimit = 200;

  // seeded generator
  longint unsigned rng = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[63:32];
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic bit chance(int unsigned numerator, int unsigned denominator);
    return below(denominator) < numerator;
  endfunction

  function automatic addr_t random_addr(int unsigned align_bytes);
    addr_t value;
    value = {next_random(), next_random()};
    value = value % (AddrLimit - addr_t'(LlrSpan));
    return value & ~addr_t'(align_bytes - 1);
  endfunction

  // positions after l0, as offsets from the table origin (TS 38.211 tables 6.4.1.1.3-3
  // and 6.4.1.1.3-4); bit 15 set when the table has no entry
  function automatic logic [15:0] extra_positions(bit type_b, bit double_symbol,
                                                  int unsigned duration, int unsigned added);
    logic [15:0] none;
    none = 16'h8000;
    if (double_symbol) begin
      if (added > 1) return none;
      if (!type_b) begin
        if (duration < 4 || duration > 14) return none;
        if (added == 0 || duration < 10) return '0;
        return duration < 13 ? 16'(1 << 8) : 16'(1 << 10);
      end
      if (duration < 5 || duration > 14) return none;
      if (added == 0 || duration < 8) return '0;
      if (duration < 10) return 16'(1 << 5);
      return duration < 12 ? 16'(1 << 7) : 16'(1 << 9);
    end
    if (!type_b) begin
      if (duration < 4 || duration > 14) return none;
      if (added == 0 || duration < 8) return '0;
      if (duration < 10) return 16'(1 << 7);
      if (added == 1) return duration < 13 ? 16'(1 << 9) : 16'(1 << 11);
      if (added == 2 || duration < 12)
        return duration < 13 ? 16'(1 << 6 | 1 << 9) : 16'(1 << 7 | 1 << 11);
      return 16'(1 << 5 | 1 << 8 | 1 << 11);
    end
    if (duration < 1 || duration > 14) return none;
    if (added == 0 || duration < 5) return '0;
    if (duration < 8) return 16'(1 << 4);
    if (duration < 10) return added == 1 ? 16'(1 << 6) : 16'(1 << 3 | 1 << 6);
    if (added == 3) return 16'(1 << 3 | 1 << 6 | 1 << 9);
    if (duration < 12) return added == 1 ? 16'(1 << 8) : 16'(1 << 4 | 1 << 8);
    return added == 1 ? 16'(1 << 10) : 16'(1 << 5 | 1 << 10);
  endfunction

  // DMRS symbols of the slot, or bit 15 when the descriptor breaks rule DMRS_CONFIG
  function automatic logic [15:0] dmrs_symbols(desc_t job);
    int unsigned origin;
    int unsigned duration;
    int unsigned first;
    int unsigned width;
    int unsigned last;
    logic [15:0] extra;
    logic [15:0] symbols;
    int unsigned groups;
    bit data_left;

    if (job.mapping_type_b) begin
      origin = job.symbol_start;
      duration = job.symbol_count;
      first = 0;
    end else begin
      origin = 0;
      duration = job.symbol_start + job.symbol_count;
      first = job.typea_pos3 ? 3 : 2;
      if (job.typea_pos3 && job.additional_positions == 2'd3) return 16'h8000;
    end
    extra =
        extra_positions(job.mapping_type_b, job.double_symbol, duration, job.additional_positions);
    if (extra[15]) return 16'h8000;

    width = job.double_symbol ? 2 : 1;
    last = job.symbol_start + job.symbol_count;
    symbols = '0;
    for (int unsigned offset = 0; offset < 14; offset++) begin
      if (offset == first || extra[offset]) begin
        if (origin + offset < job.symbol_start || origin + offset + width > last) return 16'h8000;
        for (int unsigned part = 0; part < width; part++) symbols[origin+offset+part] = 1'b1;
      end
    end

    groups = job.dmrs_type2 ? 3 : 2;
    data_left = job.cdm_no_data < groups;
    for (int unsigned symbol = job.symbol_start; symbol < last; symbol++) begin
      if (!symbols[symbol]) data_left = 1'b1;
    end
    return data_left ? symbols : 16'h8000;
  endfunction

  // LLR bytes of the one-layer job
  function automatic int unsigned llr_bytes(desc_t job);
    logic [15:0] symbols;
    int unsigned data_res;
    int unsigned pilot_res;
    int unsigned last;

    symbols = dmrs_symbols(job);
    pilot_res = job.dmrs_type2 ? 4 * job.cdm_no_data : 6 * job.cdm_no_data;
    data_res = 0;
    last = job.symbol_start + job.symbol_count;
    for (int unsigned symbol = job.symbol_start; symbol < last; symbol++) begin
      data_res += symbols[symbol] ? SubcarriersPerPrb - pilot_res : SubcarriersPerPrb;
    end
    return data_res * job.prb_count * job.layer[0].qm;
  endfunction

  // a descriptor that passes every validation rule; heavy jobs favour long allocations,
  // many positions, 256QAM and bursts split at 4 KB. The PT-RS group stays zero, so no legal
  // job carries PT-RS.
  function automatic desc_t legal_desc(int unsigned max_prbs, bit heavy);
    desc_t job;
    int unsigned qm_choice;
    int unsigned attempts;
    int unsigned group;
    logic [15:0] symbols;

    job = '0;
    job.tag = next_random();
    job.slot_number = 5'(below(SlotsPerFrame));
    job.end_of_slot = chance(1, 2);
    job.irq = chance(1, 2);
    job.carrier_start = CrbWidth'(below(MaxCarrierStart + 1));
    job.prb_count = prb_t'(1 + below(max_prbs));
    job.prb_start = prb_t'(below(CarrierPrbs - job.prb_count + 1));

    // symbols and pilots, drawn until the DMRS table accepts them
    attempts = 0;
    do begin
      job.mapping_type_b = chance(1, 2);
      job.dmrs_type2 = chance(1, 2);
      job.double_symbol = chance(1, 3);
      job.additional_positions = 2'(below(4));
      job.typea_pos3 = chance(1, 2);
      job.cdm_no_data = 2'(1 + below(job.dmrs_type2 ? 3 : 2));
      if (heavy && attempts < 200) begin
        job.symbol_count = symbol_t'(10 + below(5));
        job.symbol_start = symbol_t'(below(SymbolsPerSlot - job.symbol_count + 1));
        job.additional_positions = job.double_symbol ? 2'd1 : 2'd2 + 2'(below(2));
      end else begin
        job.symbol_count = symbol_t'(1 + below(SymbolsPerSlot));
        job.symbol_start = symbol_t'(below(SymbolsPerSlot - job.symbol_count + 1));
      end
      attempts++;
      symbols = dmrs_symbols(job);
    end while (symbols[15]);

    job.cdm_scramble_en = chance(1, 2);
    job.dmrs_scale = 16'(next_random());
    job.num_layers = 3'd1;
    job.num_antennas = 3'd1;
    job.cov_group_log2 = 3'(below(5));
    job.fir_bank = chance(1, 2);
    job.diag_load = next_random();

    // layer 0; layers 1 to 3 are ignored
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      job.layer[layer] = desc_layer_t'({next_random(), next_random()});
    end
    qm_choice = heavy ? 3 : below(4);
    group = below(job.cdm_no_data);
    job.layer[0].reserved_delta = '0;
    job.layer[0].reserved_qm = '0;
    job.layer[0].reserved_w1 = '0;
    job.layer[0].qm = 4'(2 * (qm_choice + 1));
    job.layer[0].cdm_group = 2'(group);
    job.layer[0].delta = 3'(job.dmrs_type2 ? 2 * group : group);

    // addresses; unused antennas and the sequence fields are ignored
    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      job.grid_base[antenna] = random_addr(GridAlignBytes);
    end
    job.symbol_stride = heavy ? 32'(4096 - 4 * below(16)) : 32'(4 * below(1 << 14));
    job.seq_base = random_addr(1);
    job.seq_stride = next_random();
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      do begin
        job.llr_base[stream] = random_addr(LlrAlignBytes);
        if (heavy) begin
          job.llr_base[stream] = (job.llr_base[stream] | addr_t'(4095)) - addr_t'(31);
        end
      end while (job.llr_base[stream] + addr_t'(LlrSpan) > RecordBase &&
                 job.llr_base[stream] < RingEnd);
    end
    return job;
  endfunction

  // the legal symbol and pilot configuration of the given index, in a fixed order, with 256QAM
  // and every grid row and the LLR stream split at 4 KB; the count of configurations when the
  // index is past the last
  function automatic int unsigned sweep_desc(int unsigned index, inout desc_t job);
    int unsigned count;
    desc_t trial;
    logic [15:0] symbols;
    count = 0;
    trial = job;
    for (int unsigned type_b = 0; type_b < 2; type_b++) begin
      for (int unsigned type2 = 0; type2 < 2; type2++) begin
        for (int unsigned double_symbol = 0; double_symbol < 2; double_symbol++) begin
          for (int unsigned added = 0; added < 4; added++) begin
            for (int unsigned pos3 = 0; pos3 < 2; pos3++) begin
              for (int unsigned no_data = 1; no_data <= (type2 ? 3 : 2); no_data++) begin
                for (int unsigned start = 0; start < SymbolsPerSlot; start++) begin
                  for (int unsigned length = 1; start + length <= SymbolsPerSlot; length++) begin
                    trial.mapping_type_b = type_b[0];
                    trial.dmrs_type2 = type2[0];
                    trial.double_symbol = double_symbol[0];
                    trial.additional_positions = 2'(added);
                    trial.typea_pos3 = pos3[0];
                    trial.cdm_no_data = 2'(no_data);
                    trial.symbol_start = symbol_t'(start);
                    trial.symbol_count = symbol_t'(length);
                    symbols = dmrs_symbols(trial);
                    if (!symbols[15]) begin
                      if (count == index) job = trial;
                      count++;
                    end
                  end
                end
              end
            end
          end
        end
      end
    end
    if (index >= count) return count;

    job.layer[0].qm = 4'd8;
    job.layer[0].cdm_group = '0;
    job.layer[0].delta = '0;
    job.symbol_stride = 32'd4096;
    job.grid_base[0] = (job.grid_base[0] | addr_t'(4095)) - addr_t'(3 + 4 * below(11));
    job.llr_base[job.layer[0].stream] = (job.llr_base[job.layer[0].stream] | addr_t'(4095)) -
        addr_t'(31);
    return count;
  endfunction

  // the light job class: a two-symbol mapping type B allocation, one type 1 DMRS symbol, QPSK
  function automatic desc_t light_desc(bit heavy);
    desc_t job;
    int unsigned group;
    job = legal_desc(1, heavy);
    job.mapping_type_b = 1'b1;
    job.symbol_count = symbol_t'(2);
    job.symbol_start = symbol_t'(below(SymbolsPerSlot - 1));
    job.dmrs_type2 = 1'b0;
    job.double_symbol = 1'b0;
    job.additional_positions = 2'd0;
    job.cdm_no_data = 2'(1 + below(2));
    group = below(job.cdm_no_data);
    job.layer[0].qm = 4'd2;
    job.layer[0].cdm_group = 2'(group);
    job.layer[0].delta = 3'(group);
    return job;
  endfunction

  // any descriptor the harness assumptions allow
  function automatic desc_t free_desc(int unsigned max_prbs);
    desc_t job;
    for (int unsigned word = 0; word < DescBits / 32; word++) begin
      job[32*word+:32] = next_random();
    end
    job.dfts = 1'b0;
    job.slot_seq = '0;
    job.prb_count = prb_t'(below(max_prbs + 1));
    return job;
  endfunction

  // harness
  logic clk = 1'b0;
  desc_t desc;
  logic [BeatBits-1:0] data;
  logic [3:0] stall;
  logic free_valid;
  logic [2:0] free_select;
  logic [31:0] free_data;

  fv_top #(
      .MaxPrbs   (MaxPrbs),
      .Completion(Completion),
      .MaxWait   (MaxWait),
      .Bound     (Bound),
      .LightJob  (LightJob)
  ) u_fv (
      .clk_i        (clk),
      .desc_i       (desc),
      .data_i       (data),
      .stall_i      (stall),
      .free_valid_i (free_valid),
      .free_select_i(free_select),
      .free_data_i  (free_data)
  );

  always #1 clk = !clk;

  // The first clock edge in reset clears the random initial state, so every assertion and
  // assumption is checked from the second edge on.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  // options
  int unsigned seed;
  int unsigned mode;
  int unsigned violate;
  bit heavy;
  int unsigned sweep;
  int unsigned sweep_count;
  int unsigned stall_percent[4];
  int unsigned free_period;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", mode)) mode = StallRandom;
    if (!$value$plusargs("violate=%d", violate)) violate = ViolateNone;
    rng = rng ^ (64'(seed) * 64'h2545_F491_4F6C_DD1D);
    for (int unsigned warm = 0; warm < 8; warm++) void'(next_random());
    heavy = chance(1, 2);
    free_period = 50 << below(5);
    for (int unsigned channel = 0; channel < 4; channel++) begin
      stall_percent[channel] = 25 * below(5);
    end

    if (LightJob) begin
      desc = light_desc(heavy);
    end else begin
      desc = Completion ? legal_desc(1, heavy) : legal_desc(MaxPrbs, heavy);
    end
    if ($value$plusargs("sweep=%d", sweep)) begin
      sweep_count = sweep_desc(sweep, desc);
      if (sweep >= sweep_count) begin
        $display("SWEEP_COUNT %0d", sweep_count);
        $finish;
      end
    end
    case (violate)
      ViolateDfts: desc.dfts = 1'b1;
      ViolateSlotSeq: desc.slot_seq = 16'd1;
      ViolatePrbCount: desc.prb_count = prb_t'(MaxPrbs + 1);
      ViolateLlrBase: desc.llr_base[3] = RecordBase;
      default: ;
    endcase

    data = '0;
    stall = '0;
    free_valid = 1'b0;
    free_select = '0;
    free_data = '0;
  end

  // free inputs change on the falling edge
  always @(negedge clk) begin
    int unsigned choice;
    for (int unsigned word = 0; word < BeatBits / 32; word++) begin
      data[32*word+:32] <= next_random();
    end

    for (int unsigned channel = 0; channel < 4; channel++) begin
      case (mode)
        StallNever: stall[channel] <= 1'b0;
        StallAlways: stall[channel] <= 1'b1;
        default: stall[channel] <= below(100) < stall_percent[channel];
      endcase
    end

    // gate build: new descriptors and register writes at random times
    if (!Completion) begin
      if (chance(1, 512)) begin
        desc <= chance(3, 4) ? legal_desc(MaxPrbs, chance(1, 2)) : free_desc(MaxPrbs);
      end
      free_valid  <= chance(1, free_period);
      free_select <= 3'(below(5));
      choice = below(4);
      case (choice)
        0: free_data <= 32'(below(2));
        1: free_data <= 32'(below(4));
        2: free_data <= chance(1, 8) ? next_random() : 32'd1;
        default: free_data <= next_random();
      endcase
    end
  end

  // the record: the first beat of a write burst into the completion ring
  longint unsigned cycle = 0;
  longint unsigned doorbell_cycle = 0;
  longint unsigned record_cycle = 0;
  int unsigned doorbells = 0;
  int unsigned records = 0;
  int unsigned records_ok = 0;
  int unsigned free_writes = 0;
  int unsigned desc_reads = 0;
  int unsigned read_bursts = 0;
  int unsigned read_beats = 0;
  int unsigned write_bursts = 0;
  int unsigned write_beats = 0;
  bit in_ring_q = 1'b0;
  bit first_beat_q = 1'b0;
  bit record_captured = 1'b0;
  logic [BeatBits-1:0] record_beat;
  record_t record;
  longint unsigned idle_cycles = 0;
  longint unsigned gated_after = 0;
  bit gated_seen = 1'b0;
  bit irq_seen = 1'b0;

  assign record = record_t'({256'(0), record_beat});

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (u_fv.rst_n) begin
      if (u_fv.doorbell) begin
        doorbells <= doorbells + 1;
        if (doorbells == 0) doorbell_cycle <= cycle;
      end

      if (u_fv.axi_req.aw_valid && u_fv.axi_rsp.aw_ready) begin
        in_ring_q <= u_fv.axi_req.aw.addr >= RecordBase && u_fv.axi_req.aw.addr < RingEnd;
        first_beat_q <= 1'b1;
      end
      if (u_fv.axi_req.w_valid && u_fv.axi_rsp.w_ready && first_beat_q) begin
        first_beat_q <= 1'b0;
        if (in_ring_q) begin
          record_beat <= u_fv.axi_req.w.data;
          record_captured <= 1'b1;
        end
      end

      if (u_fv.record_written) begin
        records <= records + 1;
        if (record.status == 4'd0) records_ok <= records_ok + 1;
        if (records == 0) record_cycle <= cycle;
      end

      if (u_fv.script_done && u_fv.u_lite.issue) free_writes <= free_writes + 1;
      if (u_fv.axi_req.ar_valid && u_fv.axi_rsp.ar_ready &&
          u_fv.axi_req.ar.id == AxiIdWidth'(ReadIdDesc)) begin
        desc_reads <= desc_reads + 1;
      end

      // bursts and beats up to the record
      if (records == 0) begin
        if (u_fv.axi_req.ar_valid && u_fv.axi_rsp.ar_ready) read_bursts <= read_bursts + 1;
        if (u_fv.axi_rsp.r_valid && u_fv.axi_req.r_ready) read_beats <= read_beats + 1;
        if (u_fv.axi_req.aw_valid && u_fv.axi_rsp.aw_ready) write_bursts <= write_bursts + 1;
        if (u_fv.axi_req.w_valid && u_fv.axi_rsp.w_ready) write_beats <= write_beats + 1;
      end

      // every unit but ckd_cmd gated after the record
      if (records != 0 && !gated_seen) begin
        idle_cycles <= idle_cycles + 1;
        if (u_fv.u_top.clk_en[NumUnits-1:1] == '0) begin
          gated_seen  <= 1'b1;
          gated_after <= idle_cycles;
        end
      end
      if (records != 0 && u_fv.irq) irq_seen <= 1'b1;
    end
  end

  // completion build: check the one record and report
  task automatic report_desc();
    $display("DESC prb_start=%0d prb_count=%0d symbol_start=%0d symbol_count=%0d type_b=%0d",
             desc.prb_start, desc.prb_count, desc.symbol_start, desc.symbol_count,
             desc.mapping_type_b,
             " dmrs_type2=%0d double=%0d added=%0d pos3=%0d cdm_no_data=%0d qm=%0d",
             desc.dmrs_type2, desc.double_symbol, desc.additional_positions, desc.typea_pos3,
             desc.cdm_no_data, desc.layer[0].qm,
             " stream=%0d cov_group_log2=%0d symbol_stride=0x%0h grid_base=0x%0h llr_base=0x%0h",
             desc.layer[0].stream, desc.cov_group_log2, desc.symbol_stride, desc.grid_base[0],
             desc.llr_base[desc.layer[0].stream], " heavy=%0d", heavy);
  endtask

  initial begin
    int unsigned expected_bytes;
    int unsigned stream;

    if (Completion) begin
      wait (records != 0 || (doorbells != 0 && cycle > doorbell_cycle + Bound + 16) ||
            (doorbells == 0 && cycle > DoorbellLimit));
      report_desc();
      if (records == 0) begin
        $error("no record: doorbells %0d, cycle %0d", doorbells, cycle);
        $finish;
      end

      // record fields against the descriptor
      stream = desc.layer[0].stream;
      expected_bytes = llr_bytes(desc);
      if (!record_captured) $error("record beat not seen");
      if (record.tag != desc.tag || record.status != 4'd0 || record.error != 8'd0 ||
          record.end_of_slot != desc.end_of_slot) begin
        $error("record tag 0x%0h status %0d error %0d end_of_slot %0d, descriptor tag 0x%0h",
               record.tag, record.status, record.error, record.end_of_slot, desc.tag);
      end
      for (int unsigned index = 0; index < MaxStreams; index++) begin
        if (record.llr_bytes[index] != (index == stream ? expected_bytes : 0)) begin
          $error("stream %0d: %0d LLR bytes, expected %0d", index, record.llr_bytes[index],
                 index == stream ? expected_bytes : 0);
        end
      end

      repeat (IdleLimit + 8) @(posedge clk);
      if (!gated_seen) $error("units still clocked %0d cycles after the record", IdleLimit + 8);
      if (irq_seen != desc.irq) $error("interrupt %0d, descriptor irq %0d", irq_seen, desc.irq);
      $display("RESULT build=completion seed=%0d stall=%0d doorbell=%0d record=%0d latency=%0d",
               seed, mode, doorbell_cycle, record_cycle, record_cycle - doorbell_cycle,
               " job_cycles=%0d llr_bytes=%0d gated_after=%0d max_wait=%0d bound=%0d",
               record.job_cycles, record.llr_bytes[stream], gated_after, MaxWait, Bound,
               " read_bursts=%0d read_beats=%0d write_bursts=%0d write_beats=%0d", read_bursts,
               read_beats, write_bursts, write_beats);
      $finish;
    end

    // gate build: a fixed run of free traffic
    repeat (GateRunCycles) @(posedge clk);
    $display("RESULT build=gate seed=%0d stall=%0d cycles=%0d doorbells=%0d records=%0d", seed,
             mode, cycle, doorbells, records, " records_ok=%0d free_writes=%0d", records_ok,
             free_writes, " desc_reads=%0d", desc_reads);
    $finish;
  end

endmodule
