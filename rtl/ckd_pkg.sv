package ckd_pkg;

  // configuration
  typedef struct packed {
    int unsigned NumAntennas;
    int unsigned NumLayers;
    int unsigned MaxPrbs;
    int unsigned AddrWidth;
    int unsigned IdWidth;
    int unsigned QueueDepth;
    int unsigned MaxReads;
    int unsigned MaxWrites;
  } cfg_t;

  localparam cfg_t CfgDefault = '{
      NumAntennas: 4,
      NumLayers: 4,
      MaxPrbs: 273,
      AddrWidth: 48,
      IdWidth: 4,
      QueueDepth: 16,
      MaxReads: 32,
      MaxWrites: 16
  };

  // dimensions
  localparam int unsigned MaxAntennas = 4;
  localparam int unsigned MaxLayers = 4;
  localparam int unsigned MaxStreams = 4;
  localparam int unsigned MaxPositions = 4;
  localparam int unsigned CarrierPrbs = 273;
  localparam int unsigned SubcarriersPerPrb = 12;
  localparam int unsigned CarrierSubcarriers = CarrierPrbs * SubcarriersPerPrb;
  localparam int unsigned SymbolsPerSlot = 14;
  localparam int unsigned SlotsPerFrame = 20;
  localparam int unsigned MaxCarrierStart = 2199;
  localparam int unsigned ChunkPrbs = 2;
  localparam int unsigned FirTaps = 7;
  localparam int unsigned FirSets = 16;
  localparam int unsigned FirBanks = 2;
  localparam int unsigned MaxQm = 8;
  localparam int unsigned MaxPtrsPorts = 4;
  localparam int unsigned PtrsMaxPrbs = (CarrierPrbs + 1) / 2;
  localparam int unsigned PtrsBufferDepth = MaxPtrsPorts * PtrsMaxPrbs;

  localparam int unsigned PrbWidth = 9;
  localparam int unsigned ScWidth = 12;
  localparam int unsigned SymbolWidth = 4;
  localparam int unsigned CrbWidth = 12;
  localparam int unsigned PilotIndexWidth = 10;
  localparam int unsigned StreamBytesWidth = 24;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned PtrsIndexWidth = 8;

  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned DescBytes = 256;
  localparam int unsigned DescBits = DescBytes * 8;
  localparam int unsigned DescBeats = DescBytes / BeatBytes;
  localparam int unsigned RecordBytes = 64;
  localparam int unsigned RecordBits = RecordBytes * 8;
  localparam int unsigned RecordBeats = RecordBytes / BeatBytes;

  // RAM macros of the platform, words x bits; a zero depth ends a table
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } ram_macro_t;

  localparam int unsigned RamMacroSlots = 9;
  localparam int unsigned RamFlopBits = 4096;

  typedef ram_macro_t ram_macro_table_t[RamMacroSlots];

  localparam ram_macro_table_t RamSpMacros = '{
      '{depth: 64, width: 21},
      '{depth: 64, width: 25},
      '{depth: 64, width: 28},
      '{depth: 64, width: 256},
      '{depth: 128, width: 64},
      '{depth: 256, width: 32},
      '{depth: 256, width: 34},
      '{depth: 256, width: 256},
      '{depth: 2048, width: 39}
  };

  localparam ram_macro_table_t Ram1r1wMacros = '{
      '{depth: 32, width: 46},
      '{depth: 64, width: 64},
      '{depth: 128, width: 64},
      '{depth: 0, width: 0},
      '{depth: 0, width: 0},
      '{depth: 0, width: 0},
      '{depth: 0, width: 0},
      '{depth: 0, width: 0},
      '{depth: 0, width: 0}
  };

  // Each macro is charged RamFlopBits on top of its own bits, so fewer and
  // larger macros win over many small ones of equal waste.
  function automatic int unsigned ram_macro_choice(ram_macro_table_t macros, int unsigned words,
                                                   int unsigned width);
    int unsigned best_kind;
    longint unsigned best_cost;
    best_kind = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < RamMacroSlots; kind++) begin
      longint unsigned depth;
      longint unsigned bits;
      longint unsigned tiles;
      longint unsigned cost;
      depth = 64'(macros[kind].depth);
      bits  = 64'(macros[kind].width);
      if (depth != 0) begin
        tiles = ((64'(words) + depth - 1) / depth) * ((64'(width) + bits - 1) / bits);
        cost  = tiles * (depth * bits + 64'(RamFlopBits));
        if (cost < best_cost) begin
          best_cost = cost;
          best_kind = kind;
        end
      end
    end
    return best_kind;
  endfunction

  // Units without a RAM still lint this package, and slang reports a package
  // function that is never called, so it is called once here.
  localparam int unsigned RamSpLargestKind = ram_macro_choice(RamSpMacros, 2048, 39);

  typedef logic [63:0] addr_t;
  typedef logic [PrbWidth-1:0] prb_t;
  typedef logic [ScWidth-1:0] sc_t;
  typedef logic [SymbolWidth-1:0] symbol_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;
  typedef logic [1:0] position_t;
  typedef logic [SymbolsPerSlot-1:0] symbol_mask_t;
  typedef logic [1:0] ptrs_port_t;
  typedef logic signed [15:0] phase16_t;
  typedef logic signed [23:0] phase24_t;

  typedef struct packed {
    logic signed [15:0] q;
    logic signed [15:0] i;
  } cplx16_t;

  // units, in counter and clock-gate order
  typedef enum logic [3:0] {
    UnitCmd  = 4'd0,
    UnitDma  = 4'd1,
    UnitDmrs = 4'd2,
    UnitLs   = 4'd3,
    UnitFint = 4'd4,
    UnitTint = 4'd5,
    UnitCov  = 4'd6,
    UnitWgt  = 4'd7,
    UnitEq   = 4'd8,
    UnitTdec = 4'd9,
    UnitLlr  = 4'd10
  } unit_e;
  localparam int unsigned NumUnits = 11;

  typedef enum logic [1:0] {
    PassEst1 = 2'd0,
    PassEst2 = 2'd1,
    PassData = 2'd2,
    PassPtrs = 2'd3
  } pass_e;

  typedef enum logic [3:0] {
    StatusOk       = 4'd0,
    StatusInvalid  = 4'd1,
    StatusAborted  = 4'd2,
    StatusBusError = 4'd3
  } status_e;

  // validation codes; when several rules fail the lowest code is reported
  typedef enum logic [7:0] {
    ErrNone             = 8'd0,
    ErrSlotNumber       = 8'd1,
    ErrCarrierStart     = 8'd2,
    ErrPrbRange         = 8'd3,
    ErrSymbols          = 8'd4,
    ErrDmrsConfig       = 8'd5,
    ErrLayersAntennas   = 8'd6,
    ErrModulation       = 8'd7,
    ErrStreamModulation = 8'd8,
    ErrCdmGroup         = 8'd9,
    ErrBpskCpOfdm       = 8'd10,
    ErrDftsLayers       = 8'd11,
    ErrDftsDataInDmrs   = 8'd12,
    ErrDftsPrbCount     = 8'd13,
    ErrCovGroup         = 8'd14,
    ErrGridAlign        = 8'd15,
    ErrLlrAlign         = 8'd16,
    ErrPtrsWaveform     = 8'd17,
    ErrPtrsPortLayer    = 8'd18,
    ErrPtrsPortShared   = 8'd19,
    ErrPtrsFreqDensity  = 8'd20,
    ErrPtrsTimeDensity  = 8'd21,
    ErrPtrsRbOffset     = 8'd22,
    ErrPtrsReOffset     = 8'd23,
    ErrPtrsReShared     = 8'd24,
    ErrPtrsTake         = 8'd25,
    ErrPtrsPattern      = 8'd26,
    ErrPtrsAllocation   = 8'd27
  } error_e;

  // descriptor, 256 bytes; word 0 sits at bits 31:0
  typedef struct packed {
    logic [15:0] nid1;
    logic [15:0] nid0;
    logic [12:0] reserved_w1;
    logic        nscid;
    logic        wt_neg;
    logic        wf_neg;
    logic [2:0]  reserved_delta;
    logic [2:0]  delta;
    logic [1:0]  cdm_group;
    logic [3:0]  qm;
    logic [1:0]  reserved_qm;
    logic [1:0]  stream;
  } desc_layer_t;

  // pt-rs group from word 36 (0x90)
  typedef struct packed {
    logic [12:0] reserved_hi;
    logic [2:0]  rb_offset;
    logic [3:0]  re_offset;
    logic        reserved_time;
    logic [2:0]  time_density;
    logic        reserved_freq;
    logic [2:0]  freq_density;
    logic        reserved_layer;
    logic [1:0]  layer;
    logic        enable;
  } desc_ptrs_port_t;

  typedef struct packed {
    logic       reserved;
    ptrs_port_t port;
    logic       take;
  } desc_ptrs_take_t;

  typedef struct packed {
    logic [13:0] reserved_hi;
    logic [1:0]  cover_index;
    logic        reserved_time;
    logic [2:0]  time_density;
    logic [3:0]  samples;
    logic [3:0]  groups;
    logic [2:0]  reserved_enable;
    logic        enable;
  } desc_ptrs_dfts_t;

  typedef struct packed {
    logic [20:0][31:0] reserved_tail;
    logic [15:0] reserved_w42;
    logic [15:0] ptrs_nid;
    desc_ptrs_dfts_t ptrs_dfts;
    logic [15:0] reserved_w40;
    desc_ptrs_take_t [MaxLayers-1:0] ptrs_take;
    desc_ptrs_port_t [MaxPtrsPorts-1:0] ptrs_port;
    addr_t [MaxStreams-1:0] llr_base;
    addr_t seq_base;
    logic [31:0] seq_stride;
    logic [31:0] symbol_stride;
    addr_t [MaxAntennas-1:0] grid_base;
    desc_layer_t [MaxLayers-1:0] layer;
    logic [31:0] reserved_w7;
    logic [31:0] diag_load;
    // word 5, processing
    logic [17:0] reserved_w5;
    logic fir_bank;
    logic reserved_w5_bank;
    logic [2:0] cov_group_log2;
    logic dfts;
    logic reserved_w5_wave;
    logic [2:0] num_antennas;
    logic reserved_w5_ant;
    logic [2:0] num_layers;
    // word 4, dmrs
    logic [15:0] dmrs_scale;
    logic [7:0] reserved_w4;
    logic cdm_scramble_en;
    logic [1:0] cdm_no_data;
    logic typea_pos3;
    logic [1:0] additional_positions;
    logic double_symbol;
    logic dmrs_type2;
    // word 3, allocation
    logic [2:0] reserved_w3_hi;
    logic mapping_type_b;
    symbol_t symbol_count;
    logic [3:0] reserved_w3_sym;
    symbol_t symbol_start;
    logic [6:0] reserved_w3_prb;
    prb_t prb_count;
    // word 2, allocation
    logic [6:0] reserved_w2_hi;
    prb_t prb_start;
    logic [3:0] reserved_w2_crb;
    logic [CrbWidth-1:0] carrier_start;
    // word 1, job
    logic [5:0] reserved_w1_hi;
    logic irq;
    logic end_of_slot;
    logic [2:0] reserved_w1_slot;
    logic [4:0] slot_number;
    logic [15:0] slot_seq;
    // word 0
    logic [31:0] tag;
  } desc_t;

  // completion record, 64 bytes; word 0 sits at bits 31:0
  typedef struct packed {
    phase16_t cfo;
    phase16_t timing;
    logic signed [15:0] rsrp;
    logic signed [15:0] sinr;
  } report_layer_t;

  typedef struct packed {report_layer_t [MaxLayers-1:0] layer;} report_t;

  typedef struct packed {
    report_t report;
    logic [MaxStreams-1:0][31:0] llr_bytes;
    logic [31:0] job_cycles;
    logic [14:0] reserved_w2;
    logic end_of_slot;
    logic [15:0] slot_seq;
    ring_index_t ring_index;
    logic [7:0] error;
    logic [3:0] reserved_w1;
    logic [3:0] status;
    logic [31:0] tag;
  } record_t;

  // register map, byte offsets in the 4 KB window
  localparam int unsigned RegAddrWidth = 12;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;

  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegCtrl = 12'h004;
  localparam reg_addr_t RegStatus = 12'h008;
  localparam reg_addr_t RegIrqStatus = 12'h00C;
  localparam reg_addr_t RegIrqEnable = 12'h010;
  localparam reg_addr_t RegAbort = 12'h014;
  localparam reg_addr_t RegSlotReady = 12'h018;
  localparam reg_addr_t RegDringBaseLo = 12'h020;
  localparam reg_addr_t RegDringBaseHi = 12'h024;
  localparam reg_addr_t RegDringLog2 = 12'h028;
  localparam reg_addr_t RegDringProd = 12'h02C;
  localparam reg_addr_t RegDringCons = 12'h030;
  localparam reg_addr_t RegCringBaseLo = 12'h040;
  localparam reg_addr_t RegCringBaseHi = 12'h044;
  localparam reg_addr_t RegCringLog2 = 12'h048;
  localparam reg_addr_t RegCringProd = 12'h04C;
  localparam reg_addr_t RegCringCons = 12'h050;
  localparam reg_addr_t RegCounterCtrl = 12'h080;
  localparam reg_addr_t RegCounterBase = 12'h0C0;
  localparam reg_addr_t RegCoefBase = 12'h400;
  localparam int unsigned CoefBankStride = 'h200;
  localparam int unsigned CoefSetStride = 'h20;

  localparam logic [31:0] IdValue = 32'h434B_4410;

  localparam int unsigned CtrlEnableBit = 0;

  localparam int unsigned StatusIdleBit = 0;
  localparam int unsigned StatusFatalBit = 1;
  localparam int unsigned StatusAbortMissBit = 2;
  localparam int unsigned StatusAbortLateBit = 3;
  localparam int unsigned StatusUnexpectedBit = 4;
  localparam int unsigned StatusCoefBusyBit = 5;
  localparam int unsigned StatusQueueLsb = 8;
  localparam int unsigned StatusQueueWidth = 5;

  localparam int unsigned IrqJobDoneBit = 0;
  localparam int unsigned IrqSlotDoneBit = 1;
  localparam int unsigned IrqJobErrorBit = 2;
  localparam int unsigned IrqFatalBit = 3;
  localparam int unsigned NumIrqCauses = 4;

  localparam int unsigned RingLog2Max = 15;
  localparam int unsigned DringBaseAlignBits = 8;
  localparam int unsigned CringBaseAlignBits = 6;
  localparam int unsigned CounterClearBit = 0;
  localparam int unsigned GridAlignBytes = 4;
  localparam int unsigned LlrAlignBytes = 32;

  // axi read ids, one per client
  localparam int unsigned ReadIdDesc = 0;
  localparam int unsigned ReadIdGrid = 1;
  localparam int unsigned ReadIdSeq = 2;
  localparam int unsigned ReadIdPtrs = 3;
  localparam int unsigned WriteId = 0;

  // default port types; an integrator may pass its own with the same field names
  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned LiteAddrWidth = 32;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [BeatBits-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic [LiteAddrWidth-1:0] addr;
    logic [2:0] prot;
  } lite_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } lite_w_t;

  typedef struct packed {
    lite_ax_t aw;
    logic aw_valid;
    lite_w_t w;
    logic w_valid;
    logic b_ready;
    lite_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [31:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } lite_rsp_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // decoded job, broadcast by ckd_cmd and held while the job runs
  typedef struct packed {
    logic [1:0] stream;
    logic [3:0] qm;
    logic [1:0] cdm_group;
    logic [2:0] delta;
    logic wf_neg;
    logic wt_neg;
    logic nscid;
    logic [15:0] nid0;
    logic [15:0] nid1;
  } job_layer_t;

  typedef struct packed {
    logic dmrs;
    logic data;
    logic second;
    position_t position;
  } job_symbol_t;

  // one cp-ofdm pt-rs port; own_layers are the layers of the port's stream,
  // for which its REs are not data
  typedef struct packed {
    logic enable;
    logic [1:0] layer;
    logic [1:0] stream;
    logic [MaxLayers-1:0] own_layers;
    logic density4;
    logic [3:0] re_offset;
    logic [1:0] rb_offset;
    prb_t prbs;
    symbol_mask_t symbols;
  } job_ptrs_port_t;

  typedef struct packed {
    logic enable;
    logic [3:0] groups;
    logic [2:0] samples;
    logic [1:0] cover_index;
    logic [15:0] nid;
    symbol_mask_t symbols;
  } job_ptrs_dfts_t;

  typedef logic signed [15:0] coef_t;
  typedef coef_t [FirSets-1:0][FirTaps-1:0] coef_bank_t;

  typedef struct packed {
    logic [31:0] tag;
    ring_index_t ring_index;
    logic [15:0] slot_seq;
    logic end_of_slot;
    logic irq;
    logic [4:0] slot_number;
    logic [CrbWidth-1:0] carrier_start;
    prb_t prb_start;
    prb_t prb_count;
    symbol_t symbol_start;
    symbol_t symbol_count;
    logic mapping_type_b;
    logic dmrs_type2;
    logic double_symbol;
    logic cdm_scramble_en;
    logic [1:0] cdm_no_data;
    logic [15:0] dmrs_scale;
    logic [2:0] num_layers;
    logic [2:0] num_antennas;
    logic [MaxLayers-1:0] layer_enable;
    logic [MaxAntennas-1:0] antenna_enable;
    job_layer_t [MaxLayers-1:0] layer;
    logic [MaxStreams-1:0] stream_enable;
    logic [MaxStreams-1:0][StreamBytesWidth-1:0] stream_bytes;
    logic dfts;
    logic [2:0] cov_group_log2;
    logic [31:0] diag_load;
    logic fir_bank;
    coef_bank_t fir_coef;
    logic [2:0] num_positions;
    symbol_t [MaxPositions-1:0] position_symbol;
    logic [MaxPositions-1:0][4:0] position_time2;
    logic [15:0] cfo_scale;
    job_symbol_t [SymbolsPerSlot-1:0] symbol_map;
    addr_t [MaxAntennas-1:0] grid_base;
    logic [31:0] symbol_stride;
    addr_t seq_base;
    logic [31:0] seq_stride;
    addr_t [MaxStreams-1:0] llr_base;
    logic ptrs;
    job_ptrs_port_t [MaxPtrsPorts-1:0] ptrs_port;
    symbol_mask_t ptrs_symbols;
    logic [MaxLayers-1:0] ptrs_take;
    ptrs_port_t [MaxLayers-1:0] ptrs_take_port;
    job_ptrs_dfts_t ptrs_dfts;
  } job_t;

  // cmd to dma and dmrs: one gather per symbol, or per pair for double-symbol dmrs
  typedef struct packed {
    pass_e pass;
    symbol_t symbol;
    logic pair;
    position_t position;
    logic last_of_pass;
    logic last_of_job;
  } gather_cmd_t;

  typedef struct packed {addr_t addr;} desc_req_t;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic last;
    logic error;
  } desc_beat_t;

  typedef struct packed {
    addr_t addr;
    logic [RecordBits-1:0] data;
  } record_req_t;

  // one-cycle pulses but idle; job_done marks the commit, record_error comes
  // together with record_done when the record's response is an error
  typedef struct packed {
    logic job_done;
    logic write_error;
    logic read_error;
    logic unexpected_response;
    logic record_done;
    logic record_error;
    logic idle;
  } dma_status_t;

  // dma to ls and eq: one RE position. A PassPtrs transfer is one PT-RS RE of
  // ptrs_port at allocation PRB prb, or, with last set, the end of the symbol's
  // PT-RS REs without an RE. layer_data clears the layers for which a data RE
  // is a PT-RS RE of their stream.
  typedef struct packed {
    cplx16_t [MaxAntennas-1:0] re;
    sc_t sc;
    prb_t prb;
    ptrs_port_t ptrs_port;
    logic [MaxLayers-1:0] layer_data;
    symbol_t symbol;
    logic second;
    position_t position;
    pass_e pass;
    logic first;
    logic last;
    logic last_of_pass;
    logic last_of_job;
  } grid_t;

  // dmrs to ls, one entry per grid entry of an estimation pass; a DFT-s-OFDM
  // pilot is seq_value, and its sign bits are zero
  typedef struct packed {
    logic present;
    logic neg_i;
    logic neg_q;
  } pilot_qpsk_t;

  typedef struct packed {
    pilot_qpsk_t [MaxLayers-1:0] layer;
    cplx16_t seq_value;
    sc_t sc;
    symbol_t symbol;
    logic second;
    logic last;
  } pilot_t;

  typedef struct packed {logic [BeatBits-1:0] data;} seq_fill_t;

  // dmrs to eq, in the order of the PassPtrs grid transfers: the uncovered
  // reference of one PT-RS RE, or, with last set, the end of the symbol
  typedef struct packed {
    logic neg_i;
    logic neg_q;
    ptrs_port_t port;
    symbol_t symbol;
    logic last;
  } ptrs_ref_t;

  // ls to fint: one pilot index, every layer at its own cdm group; prb counts
  // from the first PRB of the allocation
  typedef struct packed {
    cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] h;
    logic [PilotIndexWidth-1:0] index;
    prb_t prb;
    position_t position;
    pass_e pass;
    logic first;
    logic last;
    logic last_of_pass;
  } ls_t;

  typedef struct packed {phase24_t [MaxLayers-1:0] slope;} slope_t;

  // ls to fint to cov: raw dmrs RE with its pilots
  typedef struct packed {
    cplx16_t [MaxAntennas-1:0] y;
    pilot_qpsk_t [MaxLayers-1:0] pilot;
    cplx16_t seq_value;
    sc_t sc;
    symbol_t symbol;
    logic second;
    position_t position;
    logic last;
    logic last_of_pass;
  } resid_t;

  typedef struct packed {
    resid_t re;
    cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] h;
  } resid_est_t;

  // fint to tint: one estimate per PRB and position
  typedef struct packed {
    cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] h;
    prb_t prb;
    position_t position;
    logic last;
    logic last_of_est;
    slope_t slope;
  } chan_t;

  typedef struct packed {prb_t group;} cov_req_t;

  typedef struct packed {
    logic [MaxAntennas-1:0][31:0] diag;
    logic [5:0][63:0] offdiag;
  } cov_rsp_t;

  typedef struct packed {
    position_t segment;
    prb_t prb;
    logic first;
  } chan_req_t;

  typedef struct packed {
    logic [MaxLayers-1:0][47:0] rsrp;
    logic [MaxLayers-1:0][31:0] cfo;
    logic [MaxLayers-1:0][39:0] sinr;
  } report_sums_t;

  typedef struct packed {
    cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] h;
    phase16_t [MaxLayers-1:0] cfo;
    slope_t slope;
    report_sums_t sums;
    logic first;
  } chan_rsp_t;

  // wgt to eq, one PRB of one segment
  typedef struct packed {
    logic bank;
    prb_t prb;
    cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] w;
    logic [MaxLayers-1:0][5:0] w_exp;
    logic [MaxLayers-1:0][15:0] inv_beta;
    logic [MaxLayers-1:0][5:0] inv_beta_exp;
    logic [MaxLayers-1:0][23:0] sinr;
    phase16_t [MaxLayers-1:0] cfo;
    logic header;
    slope_t slope;
    logic [4:0] position_time2;
    report_sums_t sums;
    logic last;
  } weights_t;

  // eq to llr (or tdec), one RE position; sums and slope ride on the last
  typedef struct packed {
    cplx16_t [MaxLayers-1:0] x;
    logic [MaxLayers-1:0][23:0] sinr;
    symbol_t symbol;
    logic data;
    logic [MaxLayers-1:0] layer_data;
    logic last_of_symbol;
    logic last_of_job;
    report_sums_t sums;
    slope_t slope;
  } eq_t;

  // llr to dma: each enabled layer's qm bytes, packed per stream by ckd_dma
  typedef struct packed {
    logic [MaxLayers-1:0][MaxQm-1:0][7:0] llr;
    logic data;
    logic [MaxLayers-1:0] layer_data;
    logic last_of_job;
  } llr_t;

endpackage
