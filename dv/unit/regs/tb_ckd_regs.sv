module tb_ckd_regs;
  import ckd_pkg::*;

  import "DPI-C" function int ckd_header_count();
  import "DPI-C" function string ckd_header_name(input int index);
  import "DPI-C" function longint ckd_header_value(input int index);

  localparam int unsigned RegisterBytes = 4;
  localparam int unsigned WordBits = 32;

  longint expected[string];
  int unsigned errors = 0;

  function automatic longint ones(input int unsigned width);
    return (longint'(1) << width) - 1;
  endfunction

  function automatic void put(input string name, input longint value);
    if (expected.exists(name)) begin
      errors++;
      $display("expected value %s defined twice", name);
    end
    expected[name] = value;
  endfunction

  // ErrSlotNumber -> SLOT_NUMBER, after the prefix
  function automatic string snake(input string camel, input int unsigned skip);
    string out;
    out = "";
    for (int index = int'(skip); index < camel.len(); index++) begin
      byte character;
      character = camel[index];
      if (character >= "A" && character <= "Z") begin
        if (index != int'(skip)) out = {out, "_"};
        out = {out, string'(character)};
      end else if (character >= "a" && character <= "z") begin
        out = {out, string'(character - 8'd32)};
      end else begin
        out = {out, string'(character)};
      end
    end
    return out;
  endfunction

  // place of the ones in a probe: word offset in bytes, shift and width
  function automatic void place(input string prefix, input logic [DescBits-1:0] probe,
                                input bit with_shift);
    int unsigned low;
    int unsigned width;
    int unsigned word;
    int unsigned shift;
    low   = 0;
    width = 0;
    for (int unsigned bit_index = DescBits; bit_index > 0; bit_index--) begin
      if (probe[bit_index-1]) begin
        low = bit_index - 1;
        width++;
      end
    end
    if (width == 0) begin
      errors++;
      $display("%s: empty probe", prefix);
    end
    word  = low / WordBits;
    shift = low % WordBits;
    put({prefix, "_OFFSET"}, longint'(word * RegisterBytes));
    put({prefix, "_WIDTH"}, longint'(width));
    if (with_shift) put({prefix, "_SHIFT"}, longint'(shift));
    if (width < WordBits) put({prefix, "_MASK"}, ones(width) << shift);
  endfunction

  function automatic int unsigned low_bit(input logic [DescBits-1:0] probe);
    for (int unsigned bit_index = 0; bit_index < DescBits; bit_index++) begin
      if (probe[bit_index]) return bit_index;
    end
    return DescBits;
  endfunction

  function automatic void expect_registers();
    desc_t desc;
    put("CKD_REG_ID", longint'(RegId));
    put("CKD_REG_CTRL", longint'(RegCtrl));
    put("CKD_REG_STATUS", longint'(RegStatus));
    put("CKD_REG_IRQ_STATUS", longint'(RegIrqStatus));
    put("CKD_REG_IRQ_ENABLE", longint'(RegIrqEnable));
    put("CKD_REG_ABORT", longint'(RegAbort));
    put("CKD_REG_SLOT_READY", longint'(RegSlotReady));
    put("CKD_REG_DRING_BASE_LO", longint'(RegDringBaseLo));
    put("CKD_REG_DRING_BASE_HI", longint'(RegDringBaseHi));
    put("CKD_REG_DRING_LOG2", longint'(RegDringLog2));
    put("CKD_REG_DRING_PROD", longint'(RegDringProd));
    put("CKD_REG_DRING_CONS", longint'(RegDringCons));
    put("CKD_REG_CRING_BASE_LO", longint'(RegCringBaseLo));
    put("CKD_REG_CRING_BASE_HI", longint'(RegCringBaseHi));
    put("CKD_REG_CRING_LOG2", longint'(RegCringLog2));
    put("CKD_REG_CRING_PROD", longint'(RegCringProd));
    put("CKD_REG_CRING_CONS", longint'(RegCringCons));
    put("CKD_REG_COUNTER_CTRL", longint'(RegCounterCtrl));
    put("CKD_REG_COUNTER_BASE", longint'(RegCounterBase));
    put("CKD_REG_COEF_BASE", longint'(RegCoefBase));
    put("CKD_ID_VALUE", longint'(IdValue));

    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      put($sformatf("CKD_REG_COUNTER(%0d)", unit),
          longint'(RegCounterBase) + longint'(RegisterBytes * unit));
    end
    for (int unsigned bank = 0; bank < FirBanks; bank++) begin
      for (int unsigned set = 0; set < FirSets; set++) begin
        for (int unsigned tap = 0; tap < FirTaps; tap++) begin
          put($sformatf("CKD_REG_COEF(%0d,%0d,%0d)", bank, set, tap),
              longint'(RegCoefBase) +
                  longint'(bank * CoefBankStride + set * CoefSetStride + tap * RegisterBytes));
        end
      end
    end

    // register fields
    put("CKD_CTRL_ENABLE_BIT", longint'(CtrlEnableBit));
    put("CKD_CTRL_ENABLE", longint'(1) << CtrlEnableBit);
    put("CKD_STATUS_IDLE_BIT", longint'(StatusIdleBit));
    put("CKD_STATUS_FATAL_BIT", longint'(StatusFatalBit));
    put("CKD_STATUS_ABORT_MISS_BIT", longint'(StatusAbortMissBit));
    put("CKD_STATUS_ABORT_LATE_BIT", longint'(StatusAbortLateBit));
    put("CKD_STATUS_UNEXPECTED_BIT", longint'(StatusUnexpectedBit));
    put("CKD_STATUS_COEF_BUSY_BIT", longint'(StatusCoefBusyBit));
    put("CKD_STATUS_IDLE", longint'(1) << StatusIdleBit);
    put("CKD_STATUS_FATAL", longint'(1) << StatusFatalBit);
    put("CKD_STATUS_ABORT_MISS", longint'(1) << StatusAbortMissBit);
    put("CKD_STATUS_ABORT_LATE", longint'(1) << StatusAbortLateBit);
    put("CKD_STATUS_UNEXPECTED", longint'(1) << StatusUnexpectedBit);
    put("CKD_STATUS_COEF_BUSY", longint'(1) << StatusCoefBusyBit);
    put("CKD_STATUS_QUEUE_SHIFT", longint'(StatusQueueLsb));
    put("CKD_STATUS_QUEUE_WIDTH", longint'(StatusQueueWidth));
    put("CKD_STATUS_QUEUE_MASK", ones(StatusQueueWidth) << StatusQueueLsb);
    put("CKD_IRQ_JOB_DONE_BIT", longint'(IrqJobDoneBit));
    put("CKD_IRQ_SLOT_DONE_BIT", longint'(IrqSlotDoneBit));
    put("CKD_IRQ_JOB_ERROR_BIT", longint'(IrqJobErrorBit));
    put("CKD_IRQ_FATAL_BIT", longint'(IrqFatalBit));
    put("CKD_IRQ_JOB_DONE", longint'(1) << IrqJobDoneBit);
    put("CKD_IRQ_SLOT_DONE", longint'(1) << IrqSlotDoneBit);
    put("CKD_IRQ_JOB_ERROR", longint'(1) << IrqJobErrorBit);
    put("CKD_IRQ_FATAL", longint'(1) << IrqFatalBit);
    put("CKD_IRQ_ALL", ones(NumIrqCauses));
    put("CKD_RING_INDEX_MASK", ones(RingIndexWidth));
    desc = '0;
    desc.slot_seq = '1;
    put("CKD_SLOT_READY_MASK", longint'(desc.slot_seq));
    put("CKD_RING_LOG2_MASK", ones($clog2(RingLog2Max + 1)));
    put("CKD_RING_LOG2_MAX", longint'(RingLog2Max));
    put("CKD_DRING_BASE_LO_MASK", ones(WordBits) & ~ones(DringBaseAlignBits));
    put("CKD_CRING_BASE_LO_MASK", ones(WordBits) & ~ones(CringBaseAlignBits));
    put("CKD_COUNTER_CTRL_CLEAR_BIT", longint'(CounterClearBit));
    put("CKD_COUNTER_CTRL_CLEAR", longint'(1) << CounterClearBit);
    put("CKD_COEF_BANK_STRIDE", longint'(CoefBankStride));
    put("CKD_COEF_SET_STRIDE", longint'(CoefSetStride));
    put("CKD_COEF_BANKS", longint'(FirBanks));
    put("CKD_COEF_SETS", longint'(FirSets));
    put("CKD_COEF_TAPS", longint'(FirTaps));
    put("CKD_COEF_MASK", ones($bits(coef_t)));
  endfunction

  function automatic void expect_codes();
    unit_e   unit;
    status_e status;
    error_e  error;

    unit = unit.first();
    for (int count = 0; count < unit.num(); count++) begin
      put({"CKD_UNIT_", snake(unit.name(), 4)}, longint'(unit));
      unit = unit.next();
    end
    put("CKD_NUM_UNITS", longint'(NumUnits));

    status = status.first();
    for (int count = 0; count < status.num(); count++) begin
      put({"CKD_JOB_", snake(status.name(), 6)}, longint'(status));
      status = status.next();
    end

    error = error.first();
    for (int count = 0; count < error.num(); count++) begin
      put({"CKD_ERR_", snake(error.name(), 3)}, longint'(error));
      error = error.next();
    end

    put("CKD_QUEUE_DEPTH", longint'(CfgDefault.QueueDepth));
    put("CKD_MAX_LAYERS", longint'(MaxLayers));
    put("CKD_MAX_ANTENNAS", longint'(MaxAntennas));
    put("CKD_MAX_STREAMS", longint'(MaxStreams));
    put("CKD_CARRIER_PRBS", longint'(CarrierPrbs));
    put("CKD_MAX_CARRIER_START", longint'(MaxCarrierStart));
    put("CKD_SYMBOLS_PER_SLOT", longint'(SymbolsPerSlot));
    put("CKD_SLOTS_PER_FRAME", longint'(SlotsPerFrame));
  endfunction

  function automatic void expect_descriptor();
    desc_t probe;
    desc_layer_t layer_probe;
    desc_ptrs_port_t port_probe;
    desc_ptrs_take_t take_probe;

    put("CKD_DESC_BYTES", longint'(DescBytes));
    put("CKD_DESC_GRID_ALIGN", longint'(GridAlignBytes));
    put("CKD_DESC_LLR_ALIGN", longint'(LlrAlignBytes));
    if ($bits(desc_t) != DescBits) begin
      errors++;
      $display("desc_t is %0d bits, not %0d", $bits(desc_t), DescBits);
    end

    probe = '0;
    probe.tag = '1;
    place("CKD_DESC_TAG", probe, 1);
    probe = '0;
    probe.slot_seq = '1;
    place("CKD_DESC_SLOT_SEQ", probe, 1);
    probe = '0;
    probe.slot_number = '1;
    place("CKD_DESC_SLOT_NUMBER", probe, 1);
    probe = '0;
    probe.end_of_slot = '1;
    place("CKD_DESC_END_OF_SLOT", probe, 1);
    probe = '0;
    probe.irq = '1;
    place("CKD_DESC_IRQ", probe, 1);
    probe = '0;
    probe.carrier_start = '1;
    place("CKD_DESC_CARRIER_START", probe, 1);
    probe = '0;
    probe.prb_start = '1;
    place("CKD_DESC_PRB_START", probe, 1);
    probe = '0;
    probe.prb_count = '1;
    place("CKD_DESC_PRB_COUNT", probe, 1);
    probe = '0;
    probe.symbol_start = '1;
    place("CKD_DESC_SYMBOL_START", probe, 1);
    probe = '0;
    probe.symbol_count = '1;
    place("CKD_DESC_SYMBOL_COUNT", probe, 1);
    probe = '0;
    probe.mapping_type_b = '1;
    place("CKD_DESC_MAPPING_TYPE_B", probe, 1);
    probe = '0;
    probe.dmrs_type2 = '1;
    place("CKD_DESC_DMRS_TYPE2", probe, 1);
    probe = '0;
    probe.double_symbol = '1;
    place("CKD_DESC_DOUBLE_SYMBOL", probe, 1);
    probe = '0;
    probe.additional_positions = '1;
    place("CKD_DESC_ADDITIONAL_POSITIONS", probe, 1);
    probe = '0;
    probe.typea_pos3 = '1;
    place("CKD_DESC_TYPEA_POS3", probe, 1);
    probe = '0;
    probe.cdm_no_data = '1;
    place("CKD_DESC_CDM_NO_DATA", probe, 1);
    probe = '0;
    probe.cdm_scramble_en = '1;
    place("CKD_DESC_CDM_SCRAMBLE_EN", probe, 1);
    probe = '0;
    probe.dmrs_scale = '1;
    place("CKD_DESC_DMRS_SCALE", probe, 1);
    probe = '0;
    probe.num_layers = '1;
    place("CKD_DESC_NUM_LAYERS", probe, 1);
    probe = '0;
    probe.num_antennas = '1;
    place("CKD_DESC_NUM_ANTENNAS", probe, 1);
    probe = '0;
    probe.dfts = '1;
    place("CKD_DESC_DFTS", probe, 1);
    probe = '0;
    probe.cov_group_log2 = '1;
    place("CKD_DESC_COV_GROUP_LOG2", probe, 1);
    probe = '0;
    probe.fir_bank = '1;
    place("CKD_DESC_FIR_BANK", probe, 1);
    probe = '0;
    probe.diag_load = '1;
    place("CKD_DESC_DIAG_LOAD", probe, 1);
    probe = '0;
    probe.symbol_stride = '1;
    place("CKD_DESC_SYMBOL_STRIDE", probe, 1);
    probe = '0;
    probe.seq_stride = '1;
    place("CKD_DESC_SEQ_STRIDE", probe, 1);
    probe = '0;
    probe.seq_base = '1;
    place("CKD_DESC_SEQ_BASE", probe, 1);

    // arrays: base, stride and each element
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      probe = '0;
      probe.layer[layer] = '1;
      put($sformatf("CKD_DESC_LAYER_OFFSET(%0d)", layer), longint'(low_bit(probe)) / 8);
    end
    probe = '0;
    probe.layer[0] = '1;
    put("CKD_DESC_LAYER_BASE", longint'(low_bit(probe)) / 8);
    put("CKD_DESC_LAYER_STRIDE", longint'($bits(desc_layer_t)) / 8);

    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      probe = '0;
      probe.grid_base[antenna] = '1;
      put($sformatf("CKD_DESC_GRID_BASE_OFFSET(%0d)", antenna), longint'(low_bit(probe)) / 8);
    end
    probe = '0;
    probe.grid_base[0] = '1;
    put("CKD_DESC_GRID_BASE_BASE", longint'(low_bit(probe)) / 8);
    put("CKD_DESC_GRID_BASE_STRIDE", longint'($bits(addr_t)) / 8);
    put("CKD_DESC_GRID_BASE_WIDTH", longint'($bits(addr_t)));

    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      probe = '0;
      probe.llr_base[stream] = '1;
      put($sformatf("CKD_DESC_LLR_BASE_OFFSET(%0d)", stream), longint'(low_bit(probe)) / 8);
    end
    probe = '0;
    probe.llr_base[0] = '1;
    put("CKD_DESC_LLR_BASE_BASE", longint'(low_bit(probe)) / 8);
    put("CKD_DESC_LLR_BASE_STRIDE", longint'($bits(addr_t)) / 8);
    put("CKD_DESC_LLR_BASE_WIDTH", longint'($bits(addr_t)));

    // layer fields, relative to the layer's own offset
    layer_probe = '0;
    layer_probe.stream = '1;
    place("CKD_DESC_LAYER_STREAM", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.qm = '1;
    place("CKD_DESC_LAYER_QM", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.cdm_group = '1;
    place("CKD_DESC_LAYER_CDM_GROUP", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.delta = '1;
    place("CKD_DESC_LAYER_DELTA", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.wf_neg = '1;
    place("CKD_DESC_LAYER_WF_NEG", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.wt_neg = '1;
    place("CKD_DESC_LAYER_WT_NEG", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.nscid = '1;
    place("CKD_DESC_LAYER_NSCID", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.nid0 = '1;
    place("CKD_DESC_LAYER_NID0", DescBits'(layer_probe), 1);
    layer_probe = '0;
    layer_probe.nid1 = '1;
    place("CKD_DESC_LAYER_NID1", DescBits'(layer_probe), 1);

    // pt-rs ports: base, stride and each element
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      probe = '0;
      probe.ptrs_port[port] = '1;
      put($sformatf("CKD_DESC_PTRS_PORT_OFFSET(%0d)", port), longint'(low_bit(probe)) / 8);
    end
    probe = '0;
    probe.ptrs_port[0] = '1;
    put("CKD_DESC_PTRS_PORT_BASE", longint'(low_bit(probe)) / 8);
    put("CKD_DESC_PTRS_PORT_STRIDE", longint'($bits(desc_ptrs_port_t)) / 8);

    // port fields, relative to the port's own offset
    port_probe = '0;
    port_probe.enable = '1;
    place("CKD_DESC_PTRS_PORT_ENABLE", DescBits'(port_probe), 1);
    port_probe = '0;
    port_probe.layer = '1;
    place("CKD_DESC_PTRS_PORT_LAYER", DescBits'(port_probe), 1);
    port_probe = '0;
    port_probe.freq_density = '1;
    place("CKD_DESC_PTRS_PORT_FREQ_DENSITY", DescBits'(port_probe), 1);
    port_probe = '0;
    port_probe.time_density = '1;
    place("CKD_DESC_PTRS_PORT_TIME_DENSITY", DescBits'(port_probe), 1);
    port_probe = '0;
    port_probe.re_offset = '1;
    place("CKD_DESC_PTRS_PORT_RE_OFFSET", DescBits'(port_probe), 1);
    port_probe = '0;
    port_probe.rb_offset = '1;
    place("CKD_DESC_PTRS_PORT_RB_OFFSET", DescBits'(port_probe), 1);

    // take nibbles of one word, one per layer
    probe = '0;
    probe.ptrs_take = '1;
    put("CKD_DESC_PTRS_TAKE_OFFSET", longint'(low_bit(probe)) / 8);
    put("CKD_DESC_PTRS_TAKE_STRIDE_BITS", longint'($bits(desc_ptrs_take_t)));
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      probe = '0;
      probe.ptrs_take[layer] = '1;
      put($sformatf("CKD_DESC_PTRS_TAKE_SHIFT(%0d)", layer), longint'(low_bit(probe) % WordBits));
    end
    take_probe = '0;
    take_probe.take = '1;
    put("CKD_DESC_PTRS_TAKE_ENABLE_BIT", longint'(low_bit(DescBits'(take_probe))));
    take_probe = '0;
    take_probe.port = '1;
    put("CKD_DESC_PTRS_TAKE_PORT_SHIFT", longint'(low_bit(DescBits'(take_probe))));
    put("CKD_DESC_PTRS_TAKE_PORT_WIDTH", longint'($bits(ptrs_port_t)));

    probe = '0;
    probe.ptrs_dfts.enable = '1;
    place("CKD_DESC_PTRS_DFTS_ENABLE", probe, 1);
    probe = '0;
    probe.ptrs_dfts.groups = '1;
    place("CKD_DESC_PTRS_DFTS_GROUPS", probe, 1);
    probe = '0;
    probe.ptrs_dfts.samples = '1;
    place("CKD_DESC_PTRS_DFTS_SAMPLES", probe, 1);
    probe = '0;
    probe.ptrs_dfts.time_density = '1;
    place("CKD_DESC_PTRS_DFTS_TIME_DENSITY", probe, 1);
    probe = '0;
    probe.ptrs_dfts.cover_index = '1;
    place("CKD_DESC_PTRS_DFTS_COVER_INDEX", probe, 1);
    probe = '0;
    probe.ptrs_nid = '1;
    place("CKD_DESC_PTRS_NID", probe, 1);
  endfunction

  function automatic void expect_record();
    record_t probe;
    report_layer_t report_probe;

    put("CKD_REC_BYTES", longint'(RecordBytes));
    if ($bits(record_t) != RecordBits) begin
      errors++;
      $display("record_t is %0d bits, not %0d", $bits(record_t), RecordBits);
    end

    probe = '0;
    probe.tag = '1;
    place("CKD_REC_TAG", DescBits'(probe), 1);
    probe = '0;
    probe.status = '1;
    place("CKD_REC_STATUS", DescBits'(probe), 1);
    probe = '0;
    probe.error = '1;
    place("CKD_REC_ERROR", DescBits'(probe), 1);
    probe = '0;
    probe.ring_index = '1;
    place("CKD_REC_RING_INDEX", DescBits'(probe), 1);
    probe = '0;
    probe.slot_seq = '1;
    place("CKD_REC_SLOT_SEQ", DescBits'(probe), 1);
    probe = '0;
    probe.end_of_slot = '1;
    place("CKD_REC_END_OF_SLOT", DescBits'(probe), 1);
    probe = '0;
    probe.job_cycles = '1;
    place("CKD_REC_JOB_CYCLES", DescBits'(probe), 1);

    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      probe = '0;
      probe.llr_bytes[stream] = '1;
      put($sformatf("CKD_REC_LLR_BYTES_OFFSET(%0d)", stream), longint'(low_bit(DescBits'(probe)
          )) / 8);
    end
    probe = '0;
    probe.llr_bytes[0] = '1;
    put("CKD_REC_LLR_BYTES_BASE", longint'(low_bit(DescBits'(probe))) / 8);
    put("CKD_REC_LLR_BYTES_STRIDE", longint'($bits(probe.llr_bytes[0])) / 8);
    put("CKD_REC_LLR_BYTES_WIDTH", longint'($bits(probe.llr_bytes[0])));

    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      probe = '0;
      probe.report.layer[layer] = '1;
      put($sformatf("CKD_REC_REPORT_OFFSET(%0d)", layer), longint'(low_bit(DescBits'(probe))) / 8);
    end
    probe = '0;
    probe.report.layer[0] = '1;
    put("CKD_REC_REPORT_BASE", longint'(low_bit(DescBits'(probe))) / 8);
    put("CKD_REC_REPORT_STRIDE", longint'($bits(report_layer_t)) / 8);

    report_probe = '0;
    report_probe.sinr = '1;
    place("CKD_REC_REPORT_SINR", DescBits'(report_probe), 1);
    report_probe = '0;
    report_probe.rsrp = '1;
    place("CKD_REC_REPORT_RSRP", DescBits'(report_probe), 1);
    report_probe = '0;
    report_probe.timing = '1;
    place("CKD_REC_REPORT_TIMING", DescBits'(report_probe), 1);
    report_probe = '0;
    report_probe.cfo = '1;
    place("CKD_REC_REPORT_CFO", DescBits'(report_probe), 1);
  endfunction

  // every #define of the header must reach the table
  task automatic check_names(input string path, input bit seen[string]);
    int fd;
    string name;
    int unsigned names;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      errors++;
      $display("cannot open %s", path);
      return;
    end
    names = 0;
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      bit found;
      found = seen.exists(name);
      foreach (seen[entry]) begin
        if (entry.len() > name.len() && entry.substr(
                0, name.len() - 1
            ) == name && entry[name.len()] == "(") begin
          found = 1;
        end
      end
      if (!found) begin
        errors++;
        $display("%s is in the header but not compared", name);
      end
      names++;
    end
    $fclose(fd);
    if (names == 0) begin
      errors++;
      $display("no names read from %s", path);
    end
  endtask

  initial begin
    string names_path;
    int count;
    bit seen[string];

    if (!$value$plusargs("names=%s", names_path)) $fatal(1, "no +names= file given");

    expect_registers();
    expect_codes();
    expect_descriptor();
    expect_record();

    count = ckd_header_count();
    if (count <= 0) begin
      errors++;
      $display("header table is empty or overflowed (%0d)", count);
    end
    for (int index = 0; index < count; index++) begin
      string  name;
      longint value;
      name  = ckd_header_name(index);
      value = ckd_header_value(index);
      if (seen.exists(name)) begin
        errors++;
        $display("%s listed twice", name);
      end
      seen[name] = 1;
      if (!expected.exists(name)) begin
        errors++;
        $display("%s = 0x%0h has no ckd_pkg counterpart", name, value);
      end else if (expected[name] != value) begin
        errors++;
        $display("%s = 0x%0h, ckd_pkg gives 0x%0h", name, value, expected[name]);
      end
    end
    foreach (expected[name]) begin
      if (!seen.exists(name)) begin
        errors++;
        $display("%s (0x%0h) is missing from the header", name, expected[name]);
      end
    end
    check_names(names_path, seen);

    if (errors != 0) begin
      $display("FAIL: %0d header mismatches", errors);
      $fatal(1);
    end
    $display("PASS: %0d header constants match ckd_pkg", count);
    $finish;
  end

endmodule
