module ckd_cmd_decode
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    // reserved bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ring_index_t ring_index_i,

    output logic   valid_o,
    output job_t   job_o,
    output error_e error_o
);

  // positions and checks, symbol map, byte counts; a cp-ofdm job with pt-rs then takes
  // its pt-rs bytes off in three more stages
  localparam int unsigned DecodeLatency = 3;
  localparam int unsigned PtrsDecodeLatency = DecodeLatency + 3;

  localparam int unsigned NumErrors = int'(ErrPtrsAllocation);
  localparam int unsigned QmSumWidth = 6;
  localparam int unsigned RePerPrbWidth = 8;
  localparam int unsigned PrbQmWidth = PrbWidth + QmSumWidth;
  localparam int unsigned BytesWidth = PrbQmWidth + RePerPrbWidth;
  localparam int unsigned Time2Width = SymbolWidth + 1;
  localparam int unsigned MaxSlotNumber = SlotsPerFrame - 1;
  localparam int unsigned MaxCovGroupLog2 = 4;
  localparam int unsigned GridAlignBits = 2;
  localparam int unsigned LlrAlignBits = 5;
  localparam int unsigned DftsCdmNoData = 2;
  localparam int unsigned Type1CdmGroups = 2;
  localparam int unsigned Type2CdmGroups = 3;
  localparam int unsigned PtrsCountWidth = $clog2(SymbolsPerSlot + 1);
  localparam int unsigned PtrsResWidth = PtrsCountWidth + PrbWidth;
  localparam int unsigned PtrsPortBytesWidth = PtrsResWidth + QmSumWidth;
  localparam int unsigned PtrsBytesWidth = PtrsPortBytesWidth + $clog2(MaxPtrsPorts);

  localparam logic [SymbolWidth:0] SlotEnd = (SymbolWidth + 1)'(SymbolsPerSlot);
  localparam logic [PrbWidth:0] CarrierEnd = (PrbWidth + 1)'(CarrierPrbs);
  localparam logic [PrbWidth:0] MaxPrbCount = (PrbWidth + 1)'(Cfg.MaxPrbs);

  typedef logic [NumErrors:1] error_flags_t;
  typedef logic [QmSumWidth-1:0] qm_sum_t;

  // PRB counts of the form 2^a 3^b 5^c, built at elaboration
  // verilator coverage_off
  // runs only at elaboration, so no simulation reaches these lines
  function automatic logic [2**PrbWidth-1:0] smooth_counts();
    smooth_counts = '0;
    for (int unsigned count = 1; count < 2 ** PrbWidth; count++) begin
      int unsigned rest;
      rest = count;
      while (rest % 2 == 0) rest = rest / 2;
      while (rest % 3 == 0) rest = rest / 3;
      while (rest % 5 == 0) rest = rest / 5;
      smooth_counts[count] = (rest == 1);
    end
  endfunction
  // verilator coverage_on

  localparam logic [2**PrbWidth-1:0] SmoothCounts = smooth_counts();

  // cfo scale round(2^16 (P-1) / (t_last - t_first)) by positions and span
  localparam int unsigned SpanWidth = 5;
  typedef logic [MaxPositions-1:0][2**SpanWidth-1:0][15:0] cfo_scale_table_t;

  // verilator coverage_off
  // runs only at elaboration, so no simulation reaches these lines
  function automatic cfo_scale_table_t cfo_scales();
    cfo_scales = '0;
    for (int unsigned gaps = 1; gaps < MaxPositions; gaps++) begin
      for (int unsigned span = 2 * gaps; span < 2 ** SpanWidth; span++) begin
        cfo_scales[gaps][span] = 16'((65536 * gaps + span / 2) / span);
      end
    end
  endfunction
  // verilator coverage_on

  localparam cfo_scale_table_t CfoScales = cfo_scales();

  function automatic logic valid_qm(input logic [3:0] qm);
    return qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8};
  endfunction

  // stage 1: position table, masks and rule checks. desc_i must come straight
  // from a register, because this stage decodes it without an input register.
  logic [SymbolWidth:0] allocation_end;
  logic [SymbolWidth:0] duration;
  logic symbols_ok;
  logic table_found;
  logic [2:0] table_count;
  symbol_t [MaxPositions-1:0] table_symbol;
  logic dmrs_ok;
  logic positions_ok;
  symbol_t origin;

  assign allocation_end = desc_i.symbol_start + desc_i.symbol_count;
  assign symbols_ok = (desc_i.symbol_count != '0) && (allocation_end <= SlotEnd);
  assign duration = desc_i.mapping_type_b ? {1'b0, desc_i.symbol_count} : allocation_end;

  ckd_cmd_positions u_positions (
      .mapping_type_b_i      (desc_i.mapping_type_b),
      .double_symbol_i       (desc_i.double_symbol),
      .typea_pos3_i          (desc_i.typea_pos3),
      .additional_positions_i(desc_i.additional_positions),
      .duration_i            (duration),
      .found_o               (table_found),
      .count_o               (table_count),
      .symbol_o              (table_symbol)
  );

  assign origin = desc_i.mapping_type_b ? desc_i.symbol_start : '0;

  // every dmrs symbol must lie inside the allocation
  logic inside_ok;

  always_comb begin
    logic [SymbolWidth:0] position_first;
    logic [SymbolWidth:0] position_end;
    inside_ok = 1'b1;
    for (int position = 0; position < MaxPositions; position++) begin
      position_first = {1'b0, origin} + {1'b0, table_symbol[position]};
      position_end = position_first + {{SymbolWidth{1'b0}}, 1'b1} +
          {{SymbolWidth{1'b0}}, desc_i.double_symbol};
      if ((position < int'(table_count)) &&
          ((position_first < {1'b0, desc_i.symbol_start}) || (position_end > allocation_end))) begin
        inside_ok = 1'b0;
      end
    end
  end

  // type A with l0 = 3 has an entry for three added positions but may not use it
  assign dmrs_ok = table_found && inside_ok &&
      !(!desc_i.mapping_type_b && desc_i.typea_pos3 && (desc_i.additional_positions == 2'd3));
  assign positions_ok = symbols_ok && dmrs_ok;

  // lane masks
  logic [MaxLayers-1:0] layer_enable;
  logic [MaxAntennas-1:0] antenna_enable;
  logic [MaxStreams-1:0] stream_enable;
  qm_sum_t [MaxStreams-1:0] qm_sum;

  always_comb begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      layer_enable[layer] = desc_i.num_layers > 3'(layer);
    end
    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      antenna_enable[antenna] = desc_i.num_antennas > 3'(antenna);
    end
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      stream_enable[stream] = 1'b0;
      qm_sum[stream] = '0;
      for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
        if (layer_enable[layer] && (desc_i.layer[layer].stream == 2'(stream))) begin
          stream_enable[stream] = 1'b1;
          qm_sum[stream] = qm_sum[stream] + QmSumWidth'(desc_i.layer[layer].qm);
        end
      end
    end
  end

  // rule checks, one flag per code
  error_flags_t error_flags;
  logic [PrbWidth:0] prb_end;
  logic [1:0] cdm_groups;
  logic layer_qm_bad;
  logic stream_qm_bad;
  logic cdm_layer_bad;
  logic bpsk_used;
  logic grid_misaligned;
  logic llr_misaligned;

  assign prb_end = desc_i.prb_start + desc_i.prb_count;
  assign cdm_groups = desc_i.dmrs_type2 ? 2'(Type2CdmGroups) : 2'(Type1CdmGroups);

  logic [MaxLayers-1:0][2:0] group_delta;

  always_comb begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      group_delta[layer] = desc_i.dmrs_type2 ? {desc_i.layer[layer].cdm_group, 1'b0} :
          {1'b0, desc_i.layer[layer].cdm_group};
    end
  end

  always_comb begin
    layer_qm_bad = 1'b0;
    stream_qm_bad = 1'b0;
    cdm_layer_bad = 1'b0;
    bpsk_used = 1'b0;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      layer_qm_bad |= layer_enable[layer] && !valid_qm(desc_i.layer[layer].qm);
      bpsk_used |= layer_enable[layer] && (desc_i.layer[layer].qm == 4'd1);
      cdm_layer_bad |= layer_enable[layer] &&
          ((desc_i.layer[layer].cdm_group >= desc_i.cdm_no_data) ||
           (desc_i.layer[layer].delta != group_delta[layer]));
      for (int unsigned other = layer + 1; other < MaxLayers; other++) begin
        stream_qm_bad |= layer_enable[layer] && layer_enable[other] &&
            (desc_i.layer[other].stream == desc_i.layer[layer].stream) &&
            (desc_i.layer[other].qm != desc_i.layer[layer].qm);
      end
    end
  end

  always_comb begin
    grid_misaligned = desc_i.symbol_stride[GridAlignBits-1:0] != '0;
    for (int unsigned antenna = 0; antenna < MaxAntennas; antenna++) begin
      grid_misaligned |= antenna_enable[antenna] &&
          (desc_i.grid_base[antenna][GridAlignBits-1:0] != '0);
    end
    grid_misaligned |= desc_i.dfts && ((desc_i.seq_base[GridAlignBits-1:0] != '0) ||
                                        (desc_i.seq_stride[GridAlignBits-1:0] != '0));
  end

  // pt-rs rules and port fields
  logic [ErrPtrsAllocation:ErrPtrsWaveform] ptrs_error_flags;
  logic ptrs;
  job_ptrs_port_t [MaxPtrsPorts-1:0] ptrs_port;
  logic [MaxPtrsPorts-1:0][2:0] ptrs_time_density;
  qm_sum_t [MaxPtrsPorts-1:0] ptrs_qm_sum;
  logic [MaxLayers-1:0] ptrs_take;
  ptrs_port_t [MaxLayers-1:0] ptrs_take_port;
  job_ptrs_dfts_t ptrs_dfts;
  logic [2:0] dfts_time_density;

  ckd_cmd_ptrs_rules #(
      .QmSumWidth(QmSumWidth)
  ) u_ptrs_rules (
      .desc_i             (desc_i),
      .layer_enable_i     (layer_enable),
      .qm_sum_i           (qm_sum),
      .error_flags_o      (ptrs_error_flags),
      .ptrs_o             (ptrs),
      .port_o             (ptrs_port),
      .port_time_density_o(ptrs_time_density),
      .port_qm_sum_o      (ptrs_qm_sum),
      .take_o             (ptrs_take),
      .take_port_o        (ptrs_take_port),
      .dfts_o             (ptrs_dfts),
      .dfts_time_density_o(dfts_time_density)
  );

  always_comb begin
    llr_misaligned = 1'b0;
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      llr_misaligned |= stream_enable[stream] && (desc_i.llr_base[stream][LlrAlignBits-1:0] != '0);
    end
  end

  always_comb begin
    error_flags = '0;
    error_flags[ErrSlotNumber] = desc_i.slot_number > 5'(MaxSlotNumber);
    error_flags[ErrCarrierStart] = desc_i.carrier_start > CrbWidth'(MaxCarrierStart);
    error_flags[ErrPrbRange] = (desc_i.prb_count == '0) || (prb_end > CarrierEnd) ||
        ({1'b0, desc_i.prb_count} > MaxPrbCount);
    error_flags[ErrSymbols] = !symbols_ok;
    error_flags[ErrDmrsConfig] = !dmrs_ok;
    error_flags[ErrLayersAntennas] = (desc_i.num_layers == '0) ||
        (desc_i.num_layers > 3'(Cfg.NumLayers)) || (desc_i.num_antennas == '0) ||
        (desc_i.num_antennas > 3'(Cfg.NumAntennas)) || (desc_i.num_layers > desc_i.num_antennas);
    error_flags[ErrModulation] = layer_qm_bad;
    error_flags[ErrStreamModulation] = stream_qm_bad;
    error_flags[ErrCdmGroup] = (desc_i.cdm_no_data == '0) ||
        (desc_i.cdm_no_data > cdm_groups) || cdm_layer_bad;
    error_flags[ErrBpskCpOfdm] = !desc_i.dfts && bpsk_used;
    error_flags[ErrDftsLayers] = desc_i.dfts && (desc_i.num_layers > 3'd1);
    error_flags[ErrDftsDataInDmrs] = desc_i.dfts &&
        (desc_i.dmrs_type2 || (desc_i.cdm_no_data != 2'(DftsCdmNoData)));
    error_flags[ErrDftsPrbCount] = desc_i.dfts && !SmoothCounts[desc_i.prb_count];
    error_flags[ErrCovGroup] = desc_i.cov_group_log2 > 3'(MaxCovGroupLog2);
    error_flags[ErrGridAlign] = grid_misaligned;
    error_flags[ErrLlrAlign] = llr_misaligned;
    error_flags[int'(ErrPtrsAllocation):int'(ErrPtrsWaveform)] = ptrs_error_flags;
  end

  // Fields copied from the descriptor. The descriptor and its ring index are held until
  // the job completes, so the decoder and the sequencer store only the fields they compute.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_t copy_fields(job_t job, desc_t desc, ring_index_t ring_index);
    job_t copy;
    copy = job;
    copy.tag = desc.tag;
    copy.ring_index = ring_index;
    copy.slot_seq = desc.slot_seq;
    copy.end_of_slot = desc.end_of_slot;
    copy.irq = desc.irq;
    copy.slot_number = desc.slot_number;
    copy.carrier_start = desc.carrier_start;
    copy.prb_start = desc.prb_start;
    copy.prb_count = desc.prb_count;
    copy.symbol_start = desc.symbol_start;
    copy.symbol_count = desc.symbol_count;
    copy.mapping_type_b = desc.mapping_type_b;
    copy.dmrs_type2 = desc.dmrs_type2;
    copy.double_symbol = desc.double_symbol;
    copy.cdm_scramble_en = desc.cdm_scramble_en;
    copy.cdm_no_data = desc.cdm_no_data;
    copy.dmrs_scale = desc.dmrs_scale;
    copy.num_layers = desc.num_layers;
    copy.num_antennas = desc.num_antennas;
    copy.dfts = desc.dfts;
    copy.cov_group_log2 = desc.cov_group_log2;
    copy.diag_load = desc.diag_load;
    copy.fir_bank = desc.fir_bank;
    copy.grid_base = desc.grid_base;
    copy.symbol_stride = desc.symbol_stride;
    copy.seq_base = desc.seq_base;
    copy.seq_stride = desc.seq_stride;
    copy.llr_base = desc.llr_base;
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      copy.layer[layer].stream = desc.layer[layer].stream;
      copy.layer[layer].qm = desc.layer[layer].qm;
      copy.layer[layer].cdm_group = desc.layer[layer].cdm_group;
      copy.layer[layer].delta = desc.layer[layer].delta;
      copy.layer[layer].wf_neg = desc.layer[layer].wf_neg;
      copy.layer[layer].wt_neg = desc.layer[layer].wt_neg;
      copy.layer[layer].nscid = desc.layer[layer].nscid;
      copy.layer[layer].nid0 = desc.layer[layer].nid0;
      copy.layer[layer].nid1 = desc.layer[layer].nid1;
    end
    return copy;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // field copy and positions
  job_t job_next_s1;

  always_comb begin
    job_next_s1 = copy_fields('0, desc_i, ring_index_i);
    job_next_s1.layer_enable = layer_enable;
    job_next_s1.antenna_enable = antenna_enable;
    job_next_s1.stream_enable = stream_enable;
    job_next_s1.ptrs = ptrs;
    job_next_s1.ptrs_port = ptrs_port;
    job_next_s1.ptrs_take = ptrs_take;
    job_next_s1.ptrs_take_port = ptrs_take_port;
    job_next_s1.ptrs_dfts = ptrs_dfts;

    // positions only when the symbol and dmrs rules pass
    job_next_s1.num_positions = positions_ok ? table_count : '0;
    for (int unsigned position = 0; position < MaxPositions; position++) begin
      if (positions_ok && (table_count > 3'(position))) begin
        job_next_s1.position_symbol[position] = origin + table_symbol[position];
        job_next_s1.position_time2[position] = {
          origin + table_symbol[position], desc_i.double_symbol
        };
      end
    end
  end

  logic valid_s1;
  job_t job_s1;
  error_flags_t error_flags_s1;
  qm_sum_t [MaxStreams-1:0] qm_sum_s1;
  logic [MaxPtrsPorts-1:0][2:0] ptrs_time_density_s1;
  logic [2:0] dfts_time_density_s1;
  // read by the pt-rs byte stages, which run while no other descriptor enters
  qm_sum_t [MaxPtrsPorts-1:0] ptrs_qm_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      job_s1 <= job_next_s1;
      error_flags_s1 <= error_flags;
      qm_sum_s1 <= qm_sum;
      ptrs_time_density_s1 <= ptrs_time_density;
      dfts_time_density_s1 <= dfts_time_density;
      ptrs_qm_sum_q <= ptrs_qm_sum;
    end
  end

  // stage 2: symbol map, data REs per PRB, error code
  logic [SymbolWidth:0] allocation_end_s1;
  logic dmrs_has_data;
  logic [3:0] dmrs_data_res;
  logic [Time2Width:0] boundary[MaxPositions];
  job_symbol_t [SymbolsPerSlot-1:0] symbol_map;
  logic [SymbolWidth-1:0] plain_symbols;
  logic [2:0] dmrs_data_symbols;
  logic [RePerPrbWidth-1:0] re_per_prb;

  assign allocation_end_s1 = job_s1.symbol_start + job_s1.symbol_count;
  assign dmrs_has_data = job_s1.dmrs_type2 ? (job_s1.cdm_no_data < 2'(Type2CdmGroups)) :
      (job_s1.cdm_no_data < 2'(Type1CdmGroups));

  // REs of the cdm groups at and above cdm_no_data
  always_comb begin
    case ({
      job_s1.dmrs_type2, job_s1.cdm_no_data
    })
      3'b0_00: dmrs_data_res = 4'd12;
      3'b0_01: dmrs_data_res = 4'd6;
      3'b1_00: dmrs_data_res = 4'd12;
      3'b1_01: dmrs_data_res = 4'd8;
      3'b1_10: dmrs_data_res = 4'd4;
      default: dmrs_data_res = 4'd0;
    endcase
  end

  // a data symbol past the midpoint between two positions belongs to the later
  // one; a tie stays with the earlier
  always_comb begin
    boundary[0] = '0;
    for (int unsigned position = 1; position < MaxPositions; position++) begin
      boundary[position] = job_s1.position_time2[position-1] + job_s1.position_time2[position];
    end
  end

  always_comb begin
    plain_symbols = '0;
    dmrs_data_symbols = '0;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      logic allocated;
      logic first_hit;
      logic second_hit;
      position_t dmrs_position;
      position_t segment;

      allocated = (job_s1.symbol_start <= symbol_t'(symbol)) &&
          (allocation_end_s1 > (SymbolWidth + 1)'(symbol));
      first_hit = 1'b0;
      second_hit = 1'b0;
      dmrs_position = '0;
      segment = '0;
      for (int unsigned position = 0; position < MaxPositions; position++) begin
        logic used;
        used = job_s1.num_positions > 3'(position);
        if (used && (job_s1.position_symbol[position] == symbol_t'(symbol))) begin
          first_hit = 1'b1;
          dmrs_position |= position_t'(position);
        end
        if (used && job_s1.double_symbol && (symbol > 0) &&
            (job_s1.position_symbol[position] == symbol_t'(symbol - 1))) begin
          second_hit = 1'b1;
          dmrs_position |= position_t'(position);
        end
        if (used && (position > 0) && ((Time2Width + 1)'(4 * symbol) > boundary[position])) begin
          segment = segment + 1'b1;
        end
      end

      symbol_map[symbol].dmrs   = first_hit || second_hit;
      symbol_map[symbol].second = second_hit;
      symbol_map[symbol].data   = allocated && (!(first_hit || second_hit) || dmrs_has_data);
      if (first_hit || second_hit) begin
        symbol_map[symbol].position = dmrs_position;
      end else if (allocated) begin
        symbol_map[symbol].position = segment;
      end else begin
        symbol_map[symbol].position = '0;
      end

      plain_symbols += SymbolWidth'(allocated && !(first_hit || second_hit));
      dmrs_data_symbols += 3'(allocated && (first_hit || second_hit) && dmrs_has_data);
    end
  end

  assign re_per_prb = RePerPrbWidth'(plain_symbols) * RePerPrbWidth'(SubcarriersPerPrb) +
      RePerPrbWidth'(dmrs_data_res) * RePerPrbWidth'(dmrs_data_symbols);

  logic [PrbQmWidth-1:0] prb_qm[MaxStreams];

  always_comb begin
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      prb_qm[stream] = PrbQmWidth'(job_s1.prb_count) * PrbQmWidth'(qm_sum_s1[stream]);
    end
  end

  // an allocation without a data RE would never reach the llr stage, so it is refused
  logic no_data_re;
  error_flags_t error_flags_final;

  always_comb begin
    no_data_re = 1'b1;
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      no_data_re &= !symbol_map[symbol].data;
    end
    error_flags_final = error_flags_s1;
    error_flags_final[ErrDmrsConfig] = error_flags_s1[ErrDmrsConfig] || no_data_re;
  end

  error_e error_code;

  always_comb begin
    error_code = ErrNone;
    for (int code = NumErrors; code >= 1; code--) begin
      if (error_flags_final[code]) begin
        error_code = error_e'(code);
      end
    end
  end

  logic valid_s2;
  job_t job_s2;
  error_e error_s2;
  logic [RePerPrbWidth-1:0] re_per_prb_s2;
  logic [PrbQmWidth-1:0] prb_qm_s2[MaxStreams];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // pt-rs symbols of each port by its time density
  symbol_mask_t every_symbol;
  symbol_mask_t second_symbol;
  symbol_mask_t fourth_symbol;

  ckd_cmd_ptrs_symbols u_ptrs_symbols (
      .symbol_map_i  (symbol_map),
      .symbol_start_i(job_s1.symbol_start),
      .every_o       (every_symbol),
      .second_o      (second_symbol),
      .fourth_o      (fourth_symbol)
  );

  function automatic symbol_mask_t ptrs_mask(input logic enable, input logic [2:0] time_density);
    if (!enable) begin
      return '0;
    end
    case (time_density)
      3'd1: return every_symbol;
      3'd2: return second_symbol;
      3'd4: return fourth_symbol;
      default: return '0;
    endcase
  endfunction

  symbol_mask_t [MaxPtrsPorts-1:0] port_symbols;
  symbol_mask_t ptrs_symbols;

  always_comb begin
    ptrs_symbols = '0;
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      port_symbols[port] = ptrs_mask(job_s1.ptrs_port[port].enable, ptrs_time_density_s1[port]);
      ptrs_symbols |= port_symbols[port];
    end
  end

  job_t job_next_s2;

  logic [1:0] position_gaps;
  logic [SpanWidth-1:0] position_span;

  always_comb begin
    position_gaps = (job_s1.num_positions > 3'd1) ? 2'(job_s1.num_positions - 3'd1) : 2'd0;
    position_span = job_s1.position_time2[position_gaps] - job_s1.position_time2[0];
  end

  always_comb begin
    job_next_s2 = job_s1;
    job_next_s2.symbol_map = symbol_map;
    job_next_s2.cfo_scale = CfoScales[position_gaps][position_span];
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      job_next_s2.ptrs_port[port].symbols = port_symbols[port];
    end
    job_next_s2.ptrs_symbols = ptrs_symbols;
    job_next_s2.ptrs_dfts.symbols = ptrs_mask(job_s1.ptrs_dfts.enable, dfts_time_density_s1);
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      job_s2 <= job_next_s2;
      error_s2 <= error_code;
      re_per_prb_s2 <= re_per_prb;
      prb_qm_s2 <= prb_qm;
    end
  end

  // pt-rs REs of each port, symbols times PRBs
  logic [PtrsResWidth-1:0] port_res[MaxPtrsPorts];

  always_comb begin
    for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
      logic [PtrsCountWidth-1:0] count;
      count = '0;
      for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
        count += PtrsCountWidth'(job_s2.ptrs_port[port].symbols[symbol]);
      end
      port_res[port] = PtrsResWidth'(count) * PtrsResWidth'(job_s2.ptrs_port[port].prbs);
    end
  end

  logic [PtrsResWidth-1:0] port_res_q[MaxPtrsPorts];

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      port_res_q <= port_res;
    end
  end

  // stage 3: stream bytes

  // at most 511 PRBs x 168 REs x 60 bits, well inside the 24-bit field
  logic [BytesWidth-1:0] stream_bytes[MaxStreams];

  always_comb begin
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      stream_bytes[stream] = BytesWidth'(prb_qm_s2[stream]) * BytesWidth'(re_per_prb_s2);
    end
  end

  job_t job_next_s3;
  job_t job_q;

  always_comb begin
    job_next_s3 = job_s2;
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      job_next_s3.stream_bytes[stream] = StreamBytesWidth'(stream_bytes[stream]);
    end
  end

  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3 && job_q.ptrs;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  // a job without pt-rs leaves here, as before
  assign valid_o = (valid_s3 && !job_q.ptrs) || valid_s6;

  // stage 4: pt-rs bytes of each port
  logic [PtrsPortBytesWidth-1:0] port_bytes_q[MaxPtrsPorts];

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
        port_bytes_q[port] <= PtrsPortBytesWidth'(port_res_q[port]) *
            PtrsPortBytesWidth'(ptrs_qm_sum_q[port]);
      end
    end
  end

  // stage 5: pt-rs bytes of each stream, from its own ports only
  logic [PtrsBytesWidth-1:0] own_bytes  [MaxStreams];
  logic [PtrsBytesWidth-1:0] own_bytes_q[MaxStreams];

  always_comb begin
    for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
      own_bytes[stream] = '0;
      for (int unsigned port = 0; port < MaxPtrsPorts; port++) begin
        if (job_q.stream_enable[stream] && job_q.ptrs_port[port].enable &&
            (job_q.ptrs_port[port].stream == 2'(stream))) begin
          own_bytes[stream] += PtrsBytesWidth'(port_bytes_q[port]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      own_bytes_q <= own_bytes;
    end
  end

  // stage 6: data bytes without them
  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      job_q   <= job_next_s3;
      error_o <= error_s2;
    end else if (valid_s5) begin
      for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
        job_q.stream_bytes[stream] <= job_q.stream_bytes[stream] -
            StreamBytesWidth'(own_bytes_q[stream]);
      end
    end
  end

  assign job_o = copy_fields(job_q, desc_i, ring_index_i);

`ifndef SYNTHESIS
  if (BytesWidth > StreamBytesWidth) begin : g_bytes_width_check
    $error("stream byte product is wider than the job field");
  end

  // the pipeline is empty after reset, whatever entered before it
  int unsigned cycles_since_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < PtrsDecodeLatency) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cycles_since_reset < DecodeLatency) |-> !valid_o)
  else $error("valid_o within %0d cycles of reset", DecodeLatency);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cycles_since_reset == DecodeLatency) |-> (valid_o == ($past(
      valid_i, DecodeLatency
  ) && !job_o.ptrs)))
  else $error("decode latency is not %0d cycles", DecodeLatency);

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !job_o.ptrs |-> $past(
      valid_i, DecodeLatency
  ))
  else $error("decode latency of a job without pt-rs is not %0d cycles", DecodeLatency);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && job_o.ptrs |-> (cycles_since_reset == PtrsDecodeLatency) && $past(
      valid_i, PtrsDecodeLatency
  ))
  else $error("decode latency of a job with pt-rs is not %0d cycles", PtrsDecodeLatency);

  // copied fields come from the held descriptor, so one descriptor is decoded at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> !(valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5 || valid_s6))
  else $error("descriptor entered while another is decoded");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (error_o <= error_e'(NumErrors)))
  else $error("error code out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (job_o.num_positions <= 3'(MaxPositions)))
  else $error("too many dmrs positions");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (error_o == ErrNone) |-> (job_o.num_positions != '0))
  else $error("valid job without dmrs positions");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> ((job_o.layer_enable & (job_o.layer_enable + 1'b1)) == '0) &&
                ((job_o.antenna_enable & (job_o.antenna_enable + 1'b1)) == '0))
  else $error("lane enables are not a mask from lane 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (error_o == ErrNone) |-> (job_o.layer_enable & ~job_o.antenna_enable) == '0)
  else $error("valid job with more layers than antennas");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (job_o.fir_coef == '0))
  else $error("coefficients must be left to ckd_cmd");

  for (genvar stream = 0; stream < MaxStreams; stream++) begin : g_stream_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !job_o.stream_enable[stream] |-> (job_o.stream_bytes[stream] == '0))
    else $error("bytes on disabled stream %0d", stream);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (error_o == ErrNone) |-> (job_o.ptrs_symbols == (job_o.ptrs_port[0].symbols |
        job_o.ptrs_port[1].symbols | job_o.ptrs_port[2].symbols | job_o.ptrs_port[3].symbols)))
  else $error("pt-rs symbols are not the union of the ports");

  for (genvar port = 0; port < MaxPtrsPorts; port++) begin : g_ptrs_port_assert
    symbol_mask_t data_symbols;

    always_comb begin
      for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
        data_symbols[symbol] = job_o.symbol_map[symbol].data && !job_o.symbol_map[symbol].dmrs;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !job_o.ptrs_port[port].enable |-> (job_o.ptrs_port[port] == '0))
    else $error("disabled pt-rs port %0d carries fields", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && (error_o == ErrNone) && job_o.ptrs_port[port].enable |->
        job_o.ptrs_port[port].own_layers[job_o.ptrs_port[port].layer] &&
        ((job_o.ptrs_port[port].symbols & ~data_symbols) == '0) &&
        (job_o.ptrs_port[port].prbs != '0) && !job_o.dfts)
    else
      $error("pt-rs port %0d of a valid job is not on its own layer, data symbols and PRBs", port);
  end

  for (genvar layer = 0; layer < MaxLayers; layer++) begin : g_ptrs_take_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && (error_o == ErrNone) && job_o.ptrs_take[layer] |->
        job_o.layer_enable[layer] && job_o.ptrs_port[job_o.ptrs_take_port[layer]].enable &&
        job_o.ptrs_port[job_o.ptrs_take_port[layer]].own_layers[layer])
    else $error("layer %0d takes a port of another stream", layer);
  end

  for (genvar position = 0; position < MaxPositions; position++) begin : g_position_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && (job_o.num_positions > position) |->
        (job_o.position_time2[position] == {job_o.position_symbol[position], job_o.double_symbol}))
    else $error("position %0d time does not match its symbol", position);

    if (position > 0) begin : g_order
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_o && (job_o.num_positions > position) |->
          (job_o.position_symbol[position] > job_o.position_symbol[position-1] +
           symbol_t'(job_o.double_symbol)))
      else $error("positions %0d and %0d overlap or are out of order", position - 1, position);
    end
  end

  for (genvar symbol = 0; symbol < SymbolsPerSlot; symbol++) begin : g_symbol_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && job_o.symbol_map[symbol].second |-> job_o.symbol_map[symbol].dmrs)
    else $error("second dmrs symbol %0d not marked as dmrs", symbol);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && (job_o.symbol_map[symbol].dmrs || job_o.symbol_map[symbol].data) &&
        (job_o.num_positions != '0) |->
        (3'(job_o.symbol_map[symbol].position) < job_o.num_positions))
    else $error("symbol %0d points past the last position", symbol);
  end
`endif

endmodule
