module ckd_tb_coverage
  import ckd_pkg::*;
  import ckd_tb_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input lite_req_t                lite_req_i,
    input lite_rsp_t                lite_rsp_i,
    input logic      [NumUnits-1:0] clk_en_i,
    input int                       reads_outstanding_i,
    input int                       writes_outstanding_i
);

  localparam int unsigned LastPrb = CarrierPrbs - 1;

  // descriptor of a job that completed OK
  covergroup job_cg with function sample (
      int layers_antennas,
      int streams,
      int dmrs_config,
      int positions,
      int first_symbol,
      int waveform,
      int dfts_dmrs,
      int dfts_size,
      int cdm_no_data,
      int scramble,
      int prb_range,
      int prb_count,
      int carrier_start,
      int slot_number,
      int cov_group,
      int fir_bank,
      int allocation,
      int grid_layout
  );
    option.per_instance = 1;
    layers_antennas: coverpoint layers_antennas {
      bins l1_a1 = {9};
      bins l1_a2 = {10};
      bins l1_a3 = {11};
      bins l1_a4 = {12};
      bins l2_a2 = {18};
      bins l2_a3 = {19};
      bins l2_a4 = {20};
      bins l3_a3 = {27};
      bins l3_a4 = {28};
      bins l4_a4 = {36};
    }
    streams: coverpoint streams {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    dmrs_config: coverpoint dmrs_config {
      bins type1_single_a = {0};
      bins type1_single_b = {1};
      bins type1_double_a = {2};
      bins type1_double_b = {3};
      bins type2_single_a = {4};
      bins type2_single_b = {5};
      bins type2_double_a = {6};
      bins type2_double_b = {7};
    }
    positions: coverpoint positions {
      bins single_a_add0 = {0};
      bins single_a_add1 = {1};
      bins single_a_add2 = {2};
      bins single_a_add3 = {3};
      bins single_b_add0 = {4};
      bins single_b_add1 = {5};
      bins single_b_add2 = {6};
      bins single_b_add3 = {7};
      bins double_a_add0 = {8};
      bins double_a_add1 = {9};
      bins double_b_add0 = {12};
      bins double_b_add1 = {13};
    }
    first_symbol: coverpoint first_symbol {bins type_a_l0_2 = {2}; bins type_a_l0_3 = {3};}
    waveform: coverpoint waveform {bins cp_ofdm = {0}; bins dft_s_ofdm = {1};}
    dfts_dmrs: coverpoint dfts_dmrs {
      bins single_a = {0}; bins single_b = {1}; bins double_a = {2}; bins double_b = {3};
    }
    dfts_size: coverpoint dfts_size {
      bins one_prb = {0};
      bins radix2 = {1};
      bins radix3 = {2};
      bins radix5 = {3};
      bins radix3_5 = {4};
      bins largest = {5};
    }
    cdm_no_data: coverpoint cdm_no_data {
      bins type1_one = {1};
      bins type1_two = {2};
      bins type2_one = {5};
      bins type2_two = {6};
      bins type2_three = {7};
    }
    scramble: coverpoint scramble {bins off = {0}; bins on = {1};}
    prb_range: coverpoint prb_range {
      bins full_band = {0};
      bins single_lower_edge = {1};
      bins single_upper_edge = {2};
      bins lower_edge = {3};
      bins upper_edge = {4};
      bins single_middle = {5};
      bins middle = {6};
    }
    prb_count: coverpoint prb_count {
      bins one = {1};
      bins few = {[2 : 23]};
      bins some = {[24 : 99]};
      bins many = {[100 : 272]};
      bins all = {273};
    }
    carrier_start: coverpoint carrier_start {
      bins zero = {0}; bins middle = {[1 : 2198]}; bins largest = {2199};
    }
    slot_number: coverpoint slot_number {
      bins first = {0}; bins middle = {[1 : 18]}; bins last = {19};
    }
    cov_group: coverpoint cov_group {
      bins prb1 = {0}; bins prb2 = {1}; bins prb4 = {2}; bins prb8 = {3}; bins prb16 = {4};
    }
    fir_bank: coverpoint fir_bank {bins bank0 = {0}; bins bank1 = {1};}
    allocation: coverpoint allocation {
      bins whole_slot = {0}; bins ends_early = {1}; bins starts_late = {2}; bins both = {3};
    }
    grid_layout: coverpoint grid_layout {bins beat_aligned = {0}; bins packed_rows = {1};}
  endgroup

  // each used layer of a job that completed OK
  covergroup layer_cg with function sample (
      int modulation,
      int index_qm,
      int group,
      int wf_neg,
      int wt_neg,
      int nscid,
      int cinit_mode,
      int nid_max,
      int stream
  );
    option.per_instance = 1;
    modulation: coverpoint modulation {
      bins cp_qpsk = {2};
      bins cp_16qam = {4};
      bins cp_64qam = {6};
      bins cp_256qam = {8};
      bins dfts_bpsk = {17};
      bins dfts_qpsk = {18};
      bins dfts_16qam = {20};
      bins dfts_64qam = {22};
      bins dfts_256qam = {24};
    }
    index_qm: coverpoint index_qm {
      bins layer0_qpsk = {2};
      bins layer0_16qam = {4};
      bins layer0_64qam = {6};
      bins layer0_256qam = {8};
      bins layer1_qpsk = {18};
      bins layer1_16qam = {20};
      bins layer1_64qam = {22};
      bins layer1_256qam = {24};
      bins layer2_qpsk = {34};
      bins layer2_16qam = {36};
      bins layer2_64qam = {38};
      bins layer2_256qam = {40};
      bins layer3_qpsk = {50};
      bins layer3_16qam = {52};
      bins layer3_64qam = {54};
      bins layer3_256qam = {56};
    }
    group: coverpoint group {
      bins type1_group0 = {0};
      bins type1_group1 = {1};
      bins type2_group0 = {4};
      bins type2_group1 = {5};
      bins type2_group2 = {6};
    }
    wf_neg: coverpoint wf_neg {bins plus = {0}; bins minus = {1};}
    wt_neg: coverpoint wt_neg {bins plus = {0}; bins minus = {1};}
    nscid: coverpoint nscid {bins zero = {0}; bins one = {1};}
    cinit_mode: coverpoint cinit_mode {
      bins plain = {0}; bins lambda0 = {1}; bins lambda1_swap = {2}; bins lambda2 = {3};
    }
    nid_max: coverpoint nid_max {bins other = {0}; bins max = {1};}
    stream: coverpoint stream {bins s0 = {0}; bins s1 = {1}; bins s2 = {2}; bins s3 = {3};}
  endgroup

  // every completion record
  covergroup record_cg with function sample (int status, int error);
    option.per_instance = 1;
    status: coverpoint status {
      bins ok = {StatusOk};
      bins invalid = {StatusInvalid};
      bins aborted = {StatusAborted};
      bins bus_error = {StatusBusError};
    }
    error: coverpoint error {
      bins slot_number = {ErrSlotNumber};
      bins carrier_start = {ErrCarrierStart};
      bins prb_range = {ErrPrbRange};
      bins symbols = {ErrSymbols};
      bins dmrs_config = {ErrDmrsConfig};
      bins layers_antennas = {ErrLayersAntennas};
      bins modulation = {ErrModulation};
      bins stream_modulation = {ErrStreamModulation};
      bins cdm_group = {ErrCdmGroup};
      bins bpsk_cp_ofdm = {ErrBpskCpOfdm};
      bins dfts_layers = {ErrDftsLayers};
      bins dfts_data_in_dmrs = {ErrDftsDataInDmrs};
      bins dfts_prb_count = {ErrDftsPrbCount};
      bins cov_group = {ErrCovGroup};
      bins grid_align = {ErrGridAlign};
      bins llr_align = {ErrLlrAlign};
    }
  endgroup

  // ring positions and wraps, per record
  covergroup ring_cg with function sample (
      int dring_position,
      int cring_position,
      int dring_wrap,
      int cring_wrap,
      int dring_log2,
      int cring_log2
  );
    option.per_instance = 1;
    dring_position: coverpoint dring_position {
      bins first = {0}; bins middle = {1}; bins last = {2};
    }
    cring_position: coverpoint cring_position {
      bins first = {0}; bins middle = {1}; bins last = {2};
    }
    dring_wrap: coverpoint dring_wrap {bins wrapped = {1};}
    cring_wrap: coverpoint cring_wrap {bins wrapped = {1};}
    dring_size: coverpoint dring_log2 {
      bins few = {[1 : 3]}; bins some = {[4 : 6]}; bins many = {[7 : 15]};
    }
    cring_size: coverpoint cring_log2 {
      bins few = {[1 : 3]}; bins some = {[4 : 6]}; bins many = {[7 : 15]};
    }
  endgroup

  // records waiting for firmware when it services the ring
  covergroup cring_fill_cg with function sample (int fill);
    option.per_instance = 1;
    fill: coverpoint fill {bins empty = {0}; bins some = {1}; bins full = {2};}
  endgroup

  // STATUS and IRQ_STATUS as firmware reads them
  covergroup status_cg with function sample (
      int fatal, int abort_miss, int abort_late, int unexpected, int coef_busy, int queue_fill
  );
    option.per_instance = 1;
    fatal: coverpoint fatal {bins set = {1};}
    abort_miss: coverpoint abort_miss {bins set = {1};}
    abort_late: coverpoint abort_late {bins set = {1};}
    unexpected: coverpoint unexpected {bins set = {1};}
    coef_busy: coverpoint coef_busy {bins set = {1};}
    queue_fill: coverpoint queue_fill {bins empty = {0}; bins some = {[1 : 15]}; bins full = {16};}
  endgroup

  covergroup irq_cg with function sample (int job_done, int slot_done, int job_error, int fatal);
    option.per_instance = 1;
    job_done: coverpoint job_done {bins set = {1};}
    slot_done: coverpoint slot_done {bins set = {1};}
    job_error: coverpoint job_error {bins set = {1};}
    fatal: coverpoint fatal {bins set = {1};}
  endgroup

  // phase of the block when an ABORT write is accepted
  covergroup abort_cg with function sample (int phase, int in_flight);
    option.per_instance = 1;
    phase: coverpoint phase {
      bins no_job = {0};
      bins fetch_or_drain = {1};
      bins estimation = {2};
      bins weights = {3};
      bins detection = {4};
    }
    in_flight: coverpoint in_flight {
      bins estimation_reads = {2}; bins weights_reads = {3}; bins detection_reads_writes = {4};
    }
  endgroup

  // clock gate patterns of the phases
  covergroup gates_cg with function sample (
      int all_gated,
      int dma_only,
      int estimation,
      int weights,
      int detection_cp,
      int detection_dfts,
      int detection_solving,
      int detection_solved
  );
    option.per_instance = 1;
    all_gated: coverpoint all_gated {bins seen = {1};}
    dma_only: coverpoint dma_only {bins seen = {1};}
    estimation: coverpoint estimation {bins seen = {1};}
    weights: coverpoint weights {bins seen = {1};}
    detection_cp: coverpoint detection_cp {bins seen = {1};}
    detection_dfts: coverpoint detection_dfts {bins seen = {1};}
    detection_solving: coverpoint detection_solving {bins seen = {1};}
    detection_solved: coverpoint detection_solved {bins seen = {1};}
  endgroup

  // the c_init corner of the requirements, on a delivered pilot
  covergroup cinit_cg with function sample (int last_slot_symbol, int corner);
    option.per_instance = 1;
    last_slot_symbol: coverpoint last_slot_symbol {bins seen = {1};}
    corner: coverpoint corner {bins seen = {1};}
  endgroup

  // each enabled PT-RS port of a CP-OFDM job that completed OK
  covergroup ptrs_port_cg with function sample (int freq_density, int time_density, int layer);
    option.per_instance = 1;
    freq_density: coverpoint freq_density {bins k2 = {2}; bins k4 = {4};}
    time_density: coverpoint time_density {bins l1 = {1}; bins l2 = {2}; bins l4 = {4};}
    layer: coverpoint layer {bins l0 = {0}; bins l1 = {1}; bins l2 = {2}; bins l3 = {3};}
    density: cross freq_density, time_density;
  endgroup

  // each CP-OFDM job with PT-RS that completed OK
  covergroup ptrs_job_cg with function sample (
      int ports, int port_streams, int shared_re, int empty_symbol, int dmrs_config
  );
    option.per_instance = 1;
    ports: coverpoint ports {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    port_streams: coverpoint port_streams {bins one = {1}; bins two = {2};}
    shared_re: coverpoint shared_re {bins seen = {1};}
    empty_symbol: coverpoint empty_symbol {bins seen = {1};}
    dmrs_config: coverpoint dmrs_config {
      bins single_a = {0}; bins single_b = {1}; bins double_a = {2}; bins double_b = {3};
      bins data_in_dmrs = {4};
    }
  endgroup

  // a CPE interpolation between two reference points, from the model's CPE values
  covergroup ptrs_phase_cg with function sample (int wrap);
    option.per_instance = 1;
    wrap: coverpoint wrap {bins within_turn = {0}; bins across_wrap = {1};}
  endgroup

  job_cg job_cov = new();
  layer_cg layer_cov = new();
  record_cg record_cov = new();
  ring_cg ring_cov = new();
  cring_fill_cg cring_fill_cov = new();
  status_cg status_cov = new();
  irq_cg irq_cov = new();
  abort_cg abort_cov = new();
  gates_cg gates_cov = new();
  cinit_cg cinit_cov = new();
  ptrs_port_cg ptrs_port_cov = new();
  ptrs_job_cg ptrs_job_cov = new();
  ptrs_phase_cg ptrs_phase_cov = new();

  function automatic void sample_gates(logic [NumUnits-1:0] enable);
    logic [NumUnits-2:0] gated = enable[NumUnits-1:1];
    bit estimation = enable[UnitDma] && enable[UnitDmrs] && enable[UnitLs] && enable[UnitFint] &&
        enable[UnitCov] && enable[UnitTint];
    bit solving = enable[UnitWgt] && enable[UnitEq] && !enable[UnitDmrs] && !enable[UnitLs] &&
        !enable[UnitFint];
    bit detection = enable[UnitLlr] && enable[UnitEq];
    gates_cov.sample(int'(gated == '0), int'(gated == (NumUnits - 1)'(1)), int'(estimation),
                     int'(solving), int'(detection && !enable[UnitTdec]),
                     int'(detection && enable[UnitTdec]), int'(detection && enable[UnitWgt]),
                     int'(detection && !enable[UnitWgt] && !enable[UnitTint]));
  endfunction

  function automatic void sample_status(logic [31:0] status);
    status_cov.sample(int'(status[StatusFatalBit]), int'(status[StatusAbortMissBit]),
                      int'(status[StatusAbortLateBit]), int'(status[StatusUnexpectedBit]),
                      int'(status[StatusCoefBusyBit]),
                      int'(status[StatusQueueLsb+:StatusQueueWidth]));
  endfunction

  function automatic void sample_irq(logic [31:0] causes);
    irq_cov.sample(int'(causes[IrqJobDoneBit]), int'(causes[IrqSlotDoneBit]),
                   int'(causes[IrqJobErrorBit]), int'(causes[IrqFatalBit]));
  endfunction

  function automatic int prb_range_of(desc_t desc);
    int first = int'(desc.prb_start);
    int count = int'(desc.prb_count);
    int last = first + count - 1;
    if (first == 0 && count == CarrierPrbs) return 0;
    if (count == 1 && first == 0) return 1;
    if (count == 1 && first == LastPrb) return 2;
    if (first == 0) return 3;
    if (last == LastPrb) return 4;
    if (count == 1) return 5;
    return 6;
  endfunction

  function automatic int dfts_size_of(int count);
    int rest = count;
    bit three = 0;
    bit five = 0;
    if (count == 1) return 0;
    if (count == 270) return 5;
    while (rest % 3 == 0) begin
      rest /= 3;
      three = 1;
    end
    while (rest % 5 == 0) begin
      rest /= 5;
      five = 1;
    end
    if (three && five) return 4;
    if (five) return 3;
    if (three) return 2;
    return 1;
  endfunction

  function automatic bit packed_grid(desc_t desc);
    bit result = desc.symbol_stride % BeatBytes != 0;
    for (int a = 0; a < int'(desc.num_antennas) && a < MaxAntennas; a++)
    result |= desc.grid_base[a] % BeatBytes != 0;
    return result;
  endfunction

  function automatic int selected_nid(desc_t desc, int layer);
    bit swap = desc.cdm_scramble_en && desc.layer[layer].cdm_group == 2'd1;
    bit nscid_bar = desc.layer[layer].nscid ^ swap;
    return nscid_bar ? int'(desc.layer[layer].nid1) : int'(desc.layer[layer].nid0);
  endfunction

  // a PT-RS symbol of a port without a PT-RS PRB in the allocation has no PT-RS RE at all
  function automatic void sample_ptrs(desc_t desc);
    logic [MaxStreams-1:0] streams = '0;
    int ports = 0;
    bit shared_re = 0;
    bit empty_symbol = 0;
    if (!has_ptrs(desc)) return;
    for (int p = 0; p < MaxPtrsPorts; p++) begin
      if (!ptrs_port_on(desc, p)) continue;
      ports++;
      streams[desc.layer[desc.ptrs_port[p].layer].stream] = 1;
      empty_symbol |= ptrs_port_prbs(desc, p) == 0;
      for (int q = 0; q < p; q++)
      shared_re |= ptrs_port_on(desc, q) && desc.ptrs_port[q].re_offset == desc.ptrs_port[p].re_offset;
      ptrs_port_cov.sample(int'(desc.ptrs_port[p].freq_density),
                           int'(desc.ptrs_port[p].time_density), int'(desc.ptrs_port[p].layer));
    end
    ptrs_job_cov.sample(ports, $countones(streams), int'(shared_re), int'(empty_symbol),
                        (desc.cdm_no_data == 2'd1 || (desc.dmrs_type2 && desc.cdm_no_data == 2'd2)) ? 4 :
                        2 * int'(desc.double_symbol) + int'(desc.mapping_type_b));
  endfunction

  function automatic void sample_phase_wrap(int wrap);
    ptrs_phase_cov.sample(wrap);
  endfunction

  function automatic void sample_job(desc_t desc);
    logic [MaxStreams-1:0] used = '0;
    int layers = int'(desc.num_layers);
    for (int l = 0; l < layers && l < MaxLayers; l++) used[desc.layer[l].stream] = 1;
    job_cov.sample(layers * 8 + int'(desc.num_antennas), $countones(used),
                   4 * int'(desc.dmrs_type2) + 2 * int'(desc.double_symbol) + int'(desc.mapping_type_b),
                   8 * int'(desc.double_symbol) + 4 * int'(desc.mapping_type_b) +
        int'(desc.additional_positions),
                   desc.mapping_type_b ? -1 : (desc.typea_pos3 ? 3 : 2), int'(desc.dfts),
                   desc.dfts ? 2 * int'(desc.double_symbol) + int'(desc.mapping_type_b) : -1,
                   desc.dfts ? dfts_size_of(int'(desc.prb_count)) : -1,
                   4 * int'(desc.dmrs_type2) + int'(desc.cdm_no_data), int'(desc.cdm_scramble_en),
                   prb_range_of(desc), int'(desc.prb_count), int'(desc.carrier_start),
                   int'(desc.slot_number), int'(desc.cov_group_log2), int'(desc.fir_bank),
                   2 * int'(desc.symbol_start != 0) +
        int'(int'(desc.symbol_start) + int'(desc.symbol_count) != SymbolsPerSlot),
                   int'(packed_grid(desc)));
    for (int l = 0; l < layers && l < MaxLayers; l++) begin
      desc_layer_t layer = desc.layer[l];
      int mode = 0;
      if (desc.cdm_scramble_en) mode = 1 + int'(layer.cdm_group);
      layer_cov.sample(16 * int'(desc.dfts) + int'(layer.qm),
                       desc.dfts ? -1 : 16 * l + int'(layer.qm),
                       4 * int'(desc.dmrs_type2) + int'(layer.cdm_group), int'(layer.wf_neg),
                       desc.double_symbol ? int'(layer.wt_neg) : -1, int'(layer.nscid), mode,
                       int'(selected_nid(desc, l) == 65535), int'(layer.stream));
    end
  endfunction

  // ring state from the firmware's view of each record
  int previous_dring_index = -1;
  int previous_cring_slot = -1;

  function automatic int ring_position(int index, int size);
    if (index == 0) return 0;
    if (index == size - 1) return 2;
    return 1;
  endfunction

  function automatic void sample_record(desc_t desc, record_t record, int dring_log2,
                                        int cring_slot, int cring_log2);
    int dring_index = int'(record.ring_index);
    int dring_size = 2 ** dring_log2;
    int cring_size = 2 ** cring_log2;
    record_cov.sample(int'(record.status), int'(record.error));
    ring_cov.sample(ring_position(dring_index, dring_size), ring_position(cring_slot, cring_size),
                    int'(dring_index == 0 && previous_dring_index == dring_size - 1),
                    int'(cring_slot == 0 && previous_cring_slot == cring_size - 1), dring_log2,
                    cring_log2);
    previous_dring_index = dring_index;
    previous_cring_slot  = cring_slot;
    if (record.status == StatusOk) begin
      sample_job(desc);
      sample_ptrs(desc);
    end
  endfunction

  function automatic void sample_cring_fill(int fill, int size);
    cring_fill_cov.sample(fill == 0 ? 0 : (fill == size - 1 ? 2 : 1));
  endfunction

  function automatic void sample_pilot(desc_t desc, int symbol, int layer);
    bit last = int'(desc.slot_number) == SlotsPerFrame - 1 && symbol == SymbolsPerSlot - 1;
    bit corner = last && desc.cdm_scramble_en && desc.layer[layer].cdm_group == 2'd1 &&
        selected_nid(
        desc, layer
    ) == 65535;
    cinit_cov.sample(int'(last), int'(corner));
  endfunction

  // phase of the block from its clock gates
  function automatic int phase_of(logic [NumUnits-1:0] enable);
    if (enable[UnitLlr]) return 4;
    if (enable[UnitDmrs]) return 2;
    if (enable[UnitWgt]) return 3;
    if (enable[NumUnits-1:1] != '0) return 1;
    return 0;
  endfunction

  // a covergroup that is never sampled writes garbage counts to the database, so every
  // group is sampled once at the start with values that fall in no bin
  initial begin
    job_cov.sample(-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1);
    layer_cov.sample(-1, -1, -1, -1, -1, -1, -1, -1, -1);
    record_cov.sample(-1, -1);
    ring_cov.sample(-1, -1, -1, -1, -1, -1);
    cring_fill_cov.sample(-1);
    status_cov.sample(-1, -1, -1, -1, -1, -1);
    irq_cov.sample(-1, -1, -1, -1);
    abort_cov.sample(-1, -1);
    gates_cov.sample(-1, -1, -1, -1, -1, -1, -1, -1);
    cinit_cov.sample(-1, -1);
    ptrs_port_cov.sample(-1, -1, -1);
    ptrs_job_cov.sample(-1, -1, -1, -1, -1);
    ptrs_phase_cov.sample(-1);
  end

  function automatic void sample_read(reg_addr_t address, logic [31:0] data);
    if (address == RegStatus) sample_status(data);
    if (address == RegIrqStatus) sample_irq(data);
  endfunction

  function automatic void sample_abort(logic [NumUnits-1:0] enable, int reads, int writes);
    int phase = phase_of(enable);
    int in_flight = -1;
    if ((phase == 2 || phase == 3) && reads > 0) in_flight = phase;
    if (phase == 4 && reads > 0 && writes > 0) in_flight = 4;
    abort_cov.sample(phase, in_flight);
  endfunction

  // register reads by address, in order
  reg_addr_t read_addresses[$];
  logic [NumUnits-1:0] previous_enable = '0;

  always @(posedge clk_i) begin
    if (checks_on && rst_ni) begin
      if (lite_req_i.ar_valid && lite_rsp_i.ar_ready)
        read_addresses.push_back(reg_addr_t'(lite_req_i.ar.addr));
      if (lite_rsp_i.r_valid && lite_req_i.r_ready && read_addresses.size() > 0) begin
        if (lite_rsp_i.r_resp == RespOkay) sample_read(read_addresses[0], lite_rsp_i.r_data);
        void'(read_addresses.pop_front());
      end
      if (lite_req_i.aw_valid && lite_rsp_i.aw_ready && reg_addr_t'(lite_req_i.aw.addr) == RegAbort)
        sample_abort(clk_en_i, reads_outstanding_i, writes_outstanding_i);
      if (clk_en_i != previous_enable) sample_gates(clk_en_i);
      previous_enable <= clk_en_i;
    end else begin
      read_addresses.delete();
    end
  end

endmodule
