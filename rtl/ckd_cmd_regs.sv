module ckd_cmd_regs
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lite_req_t = ckd_pkg::lite_req_t,
    parameter type lite_rsp_t = ckd_pkg::lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output logic      irq_o,

    output logic               enable_o,
    output logic               fatal_o,
    output logic        [15:0] slot_ready_o,
    output logic               abort_valid_o,
    output ring_index_t        abort_index_o,

    output addr_t       dring_base_o,
    output ring_index_t dring_mask_o,
    output ring_index_t dring_prod_o,
    output logic        dring_reset_o,
    input  ring_index_t dring_cons_i,
    output addr_t       cring_base_o,
    output ring_index_t cring_mask_o,
    output ring_index_t cring_cons_o,
    output logic        cring_reset_o,
    input  ring_index_t cring_prod_i,

    input logic                        idle_i,
    input logic [StatusQueueWidth-1:0] queue_count_i,
    input logic                        fatal_set_i,
    input logic                        abort_miss_set_i,
    input logic                        abort_late_set_i,
    input logic                        unexpected_set_i,
    input logic                        job_done_set_i,
    input logic                        slot_done_set_i,
    input logic                        job_error_set_i,

    // the locked bank is copied out for the running job
    input  logic       coef_lock_i,
    input  logic       coef_lock_bank_i,
    output coef_bank_t coef_o,
    output logic       coef_ready_o,

    input logic [NumUnits-1:0] clk_en_i
);

  localparam int unsigned DataWidth = 32;
  localparam int unsigned Log2Width = 4;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned DringBaseLsb = DringBaseAlignBits;
  localparam int unsigned CringBaseLsb = CringBaseAlignBits;
  localparam int unsigned WordLsb = 2;
  localparam int unsigned CoefWordsPerSet = CoefSetStride / 4;
  localparam int unsigned CoefWindowBits = $clog2(FirBanks * CoefBankStride);
  localparam int unsigned CounterWindowBits = 6;
  localparam int unsigned CoefTapBits = $clog2(CoefWordsPerSet);
  localparam int unsigned CoefSetBits = $clog2(FirSets);
  localparam int unsigned CoefBankBits = $clog2(FirBanks);
  localparam int unsigned CoefTapLsb = WordLsb;
  localparam int unsigned CoefSetLsb = CoefTapLsb + CoefTapBits;
  localparam int unsigned CoefBankLsb = CoefSetLsb + CoefSetBits;
  localparam int unsigned CounterIndexBits = 4;
  localparam int unsigned CoefAddrWidth = CoefBankBits + CoefSetBits + CoefTapBits;
  localparam int unsigned CoefWords = 2 ** CoefAddrWidth;
  localparam int unsigned CopyIndexWidth = CoefSetBits + CoefTapBits;

  if (unsigned'($clog2(Cfg.QueueDepth + 1)) > StatusQueueWidth) begin : g_queue_width_check
    $error("STATUS.QUEUE is too narrow for the queue depth");
  end

  typedef logic [DataWidth-1:0] word_t;
  typedef logic [CounterWidth-1:0] counter_t;

  // register offset kinds
  typedef enum logic [4:0] {
    KindNone,
    KindId,
    KindCtrl,
    KindStatus,
    KindIrqStatus,
    KindIrqEnable,
    KindAbort,
    KindSlotReady,
    KindDringBaseLo,
    KindDringBaseHi,
    KindDringLog2,
    KindDringProd,
    KindDringCons,
    KindCringBaseLo,
    KindCringBaseHi,
    KindCringLog2,
    KindCringProd,
    KindCringCons,
    KindCounterCtrl,
    KindCounter,
    KindCoef
  } kind_e;

  // Every branch assigns the kind and the function returns once, because Verilator counts no
  // line coverage on a branch that ends in a return.
  function automatic kind_e offset_kind(input logic [RegAddrWidth-1:WordLsb] word_address);
    reg_addr_t word_offset;
    kind_e kind;
    word_offset = {word_address, WordLsb'(0)};
    if (word_offset[RegAddrWidth-1:CoefWindowBits] ==
        RegCoefBase[RegAddrWidth-1:CoefWindowBits]) begin
      kind = KindCoef;
    end else if (word_offset[RegAddrWidth-1:CounterWindowBits] ==
                 RegCounterBase[RegAddrWidth-1:CounterWindowBits] &&
                 word_offset[CounterWindowBits-1:WordLsb] < CounterIndexBits'(NumUnits)) begin
      kind = KindCounter;
    end else begin
      case (word_offset)
        RegId: kind = KindId;
        RegCtrl: kind = KindCtrl;
        RegStatus: kind = KindStatus;
        RegIrqStatus: kind = KindIrqStatus;
        RegIrqEnable: kind = KindIrqEnable;
        RegAbort: kind = KindAbort;
        RegSlotReady: kind = KindSlotReady;
        RegDringBaseLo: kind = KindDringBaseLo;
        RegDringBaseHi: kind = KindDringBaseHi;
        RegDringLog2: kind = KindDringLog2;
        RegDringProd: kind = KindDringProd;
        RegDringCons: kind = KindDringCons;
        RegCringBaseLo: kind = KindCringBaseLo;
        RegCringBaseHi: kind = KindCringBaseHi;
        RegCringLog2: kind = KindCringLog2;
        RegCringProd: kind = KindCringProd;
        RegCringCons: kind = KindCringCons;
        RegCounterCtrl: kind = KindCounterCtrl;
        default: kind = KindNone;
      endcase
    end
    return kind;
  endfunction

  function automatic ring_index_t log2_mask(input logic [Log2Width-1:0] log2);
    ring_index_t mask;
    for (int unsigned bit_index = 0; bit_index < RingIndexWidth; bit_index++) begin
      mask[bit_index] = (bit_index < log2);
    end
    return mask;
  endfunction

  // register state
  logic                           active_q;
  logic                           enable_q;
  logic                           fatal_q;
  logic                           abort_miss_q;
  logic                           abort_late_q;
  logic                           unexpected_q;
  logic                           coef_busy_q;
  logic        [NumIrqCauses-1:0] irq_status_q;
  logic        [NumIrqCauses-1:0] irq_enable_q;
  logic                           irq_q;
  logic        [            15:0] slot_ready_q;
  logic        [ 63:DringBaseLsb] dring_base_q;
  logic        [   Log2Width-1:0] dring_log2_q;
  ring_index_t                    dring_prod_q;
  logic        [ 63:CringBaseLsb] cring_base_q;
  logic        [   Log2Width-1:0] cring_log2_q;
  ring_index_t                    cring_cons_q;
  counter_t    [    NumUnits-1:0] counter_q;

  ring_index_t                    dring_mask;
  ring_index_t                    cring_mask;

  assign dring_mask = log2_mask(dring_log2_q);
  assign cring_mask = log2_mask(cring_log2_q);

  // write channels
  logic                           aw_held_q;
  logic  [RegAddrWidth-1:WordLsb] aw_offset_q;
  logic                           w_held_q;
  word_t                          w_data_q;
  logic  [                   3:0] w_strb_q;
  logic                           b_valid_q;
  logic  [                   1:0] b_resp_q;
  logic                           write_fire;

  logic                           read_fire;
  logic                           read_pending_q;
  logic                           coef_clearing;
  logic                           write_waits;

  // A write waits while a read is taken or pending, so a read accepted in the
  // cycle a write would execute still returns the old value.
  assign write_fire = aw_held_q && w_held_q && (!b_valid_q || lite_req_i.b_ready) && !read_fire
      && !read_pending_q && !write_waits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (lite_req_i.aw_valid && lite_rsp_o.aw_ready) begin
        aw_held_q <= 1'b1;
      end else if (write_fire) begin
        aw_held_q <= 1'b0;
      end
      if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
        w_held_q <= 1'b1;
      end else if (write_fire) begin
        w_held_q <= 1'b0;
      end
      if (write_fire) begin
        b_valid_q <= 1'b1;
      end else if (lite_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lite_req_i.aw_valid && lite_rsp_o.aw_ready) begin
      aw_offset_q <= lite_req_i.aw.addr[RegAddrWidth-1:WordLsb];
    end
    if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
      w_data_q <= lite_req_i.w.data;
      w_strb_q <= lite_req_i.w.strb;
    end
  end

  // write decode
  kind_e write_kind;
  logic ring_config_open;
  logic write_ok;
  logic coef_refused;
  logic [CoefBankBits-1:0] write_bank;
  logic [CoefSetBits-1:0] write_set;
  logic [CoefTapBits-1:0] write_tap;

  assign write_kind = offset_kind(aw_offset_q);
  // coefficient writes wait until the ram is cleared after reset
  assign write_waits = coef_clearing && (write_kind == KindCoef);
  assign ring_config_open = !enable_q && idle_i;
  assign write_bank = aw_offset_q[CoefBankLsb+:CoefBankBits];
  assign write_set = aw_offset_q[CoefSetLsb+:CoefSetBits];
  assign write_tap = aw_offset_q[CoefTapLsb+:CoefTapBits];
  assign coef_refused = coef_lock_i && (write_bank == coef_lock_bank_i);

  always_comb begin
    write_ok = 1'b0;
    if (w_strb_q == 4'hF) begin
      case (write_kind)
        KindCtrl, KindStatus, KindIrqStatus, KindIrqEnable, KindAbort, KindSlotReady,
        KindDringProd, KindCringCons, KindCounterCtrl:
        write_ok = 1'b1;
        KindDringBaseLo, KindDringBaseHi, KindDringLog2, KindCringBaseLo, KindCringBaseHi,
        KindCringLog2:
        write_ok = ring_config_open;
        KindCoef: write_ok = !coef_refused;
        KindNone, KindId, KindDringCons, KindCringProd, KindCounter: write_ok = 1'b0;
        // verilator coverage_off
        // every kind is listed above, and the default is kept for the case lint rule
        default: write_ok = 1'b0;
        // verilator coverage_on
      endcase
    end
  end

  logic write_apply;
  assign write_apply = write_fire && write_ok;

  function automatic logic apply_to(input kind_e kind);
    return write_apply && (write_kind == kind);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_resp_q <= RespOkay;
    end else if (write_fire) begin
      b_resp_q <= write_ok ? RespOkay : RespSlvErr;
    end
  end

  // control and status
  logic [NumIrqCauses-1:0] irq_set;
  logic [NumIrqCauses-1:0] irq_clear;
  logic [5:1] status_clear;

  assign irq_set[IrqJobDoneBit] = job_done_set_i;
  assign irq_set[IrqSlotDoneBit] = slot_done_set_i;
  assign irq_set[IrqJobErrorBit] = job_error_set_i;
  assign irq_set[IrqFatalBit] = fatal_set_i;
  assign irq_clear = apply_to(KindIrqStatus) ? w_data_q[NumIrqCauses-1:0] : '0;
  assign status_clear = apply_to(KindStatus) ? w_data_q[5:1] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      fatal_q      <= 1'b0;
      abort_miss_q <= 1'b0;
      abort_late_q <= 1'b0;
      unexpected_q <= 1'b0;
      coef_busy_q  <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      slot_ready_q <= '0;
    end else begin
      // a 1 written to ENABLE while FATAL is set is ignored
      if (apply_to(KindCtrl) && !(w_data_q[CtrlEnableBit] && fatal_q)) begin
        enable_q <= w_data_q[CtrlEnableBit];
      end
      fatal_q <= (fatal_q && !status_clear[StatusFatalBit]) || fatal_set_i;
      abort_miss_q <= (abort_miss_q && !status_clear[StatusAbortMissBit]) || abort_miss_set_i;
      abort_late_q <= (abort_late_q && !status_clear[StatusAbortLateBit]) || abort_late_set_i;
      unexpected_q <= (unexpected_q && !status_clear[StatusUnexpectedBit]) || unexpected_set_i;
      coef_busy_q <= (coef_busy_q && !status_clear[StatusCoefBusyBit]) ||
          (write_fire && (w_strb_q == 4'hF) && (write_kind == KindCoef) && coef_refused);
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (apply_to(KindIrqEnable)) begin
        irq_enable_q <= w_data_q[NumIrqCauses-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
      if (apply_to(KindSlotReady)) begin
        slot_ready_q <= w_data_q[15:0];
      end
    end
  end

  // rings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dring_base_q <= '0;
      dring_log2_q <= '0;
      dring_prod_q <= '0;
      cring_base_q <= '0;
      cring_log2_q <= '0;
      cring_cons_q <= '0;
    end else begin
      if (apply_to(KindDringBaseLo)) begin
        dring_base_q[31:DringBaseLsb] <= w_data_q[31:DringBaseLsb];
      end
      if (apply_to(KindDringBaseHi)) begin
        dring_base_q[63:32] <= w_data_q;
      end
      if (apply_to(KindDringLog2)) begin
        dring_log2_q <= w_data_q[Log2Width-1:0];
      end
      if (apply_to(KindDringBaseLo) || apply_to(KindDringBaseHi) || apply_to(KindDringLog2)) begin
        dring_prod_q <= '0;
      end else if (apply_to(KindDringProd)) begin
        dring_prod_q <= w_data_q[RingIndexWidth-1:0] & dring_mask;
      end
      if (apply_to(KindCringBaseLo)) begin
        cring_base_q[31:CringBaseLsb] <= w_data_q[31:CringBaseLsb];
      end
      if (apply_to(KindCringBaseHi)) begin
        cring_base_q[63:32] <= w_data_q;
      end
      if (apply_to(KindCringLog2)) begin
        cring_log2_q <= w_data_q[Log2Width-1:0];
      end
      if (apply_to(KindCringBaseLo) || apply_to(KindCringBaseHi) || apply_to(KindCringLog2)) begin
        cring_cons_q <= '0;
      end else if (apply_to(KindCringCons)) begin
        cring_cons_q <= w_data_q[RingIndexWidth-1:0] & cring_mask;
      end
    end
  end

  assign dring_reset_o = apply_to(
      KindDringBaseLo
  ) || apply_to(
      KindDringBaseHi
  ) || apply_to(
      KindDringLog2
  );
  assign cring_reset_o = apply_to(
      KindCringBaseLo
  ) || apply_to(
      KindCringBaseHi
  ) || apply_to(
      KindCringLog2
  );

  // counters
  logic counter_clear;
  assign counter_clear = apply_to(KindCounterCtrl) && w_data_q[CounterClearBit];

  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[unit] <= '0;
      end else if (counter_clear) begin
        counter_q[unit] <= '0;
      end else if (clk_en_i[unit] && (counter_q[unit] != '1)) begin
        counter_q[unit] <= counter_q[unit] + 1'b1;
      end
    end
  end

  // Coefficient RAM, one word per coefficient at {bank, set, tap}. It is cleared after
  // reset, because the banks read as zero until firmware writes them, and a read in the
  // meantime returns zero without the RAM.
  logic [CoefAddrWidth:0] clear_index_q;
  logic coef_write;
  logic coef_read;
  logic coef_read_q;
  logic copy_read;
  logic ram_request;
  logic ram_write;
  logic [CoefAddrWidth-1:0] ram_addr;
  logic [15:0] ram_wdata;
  logic [15:0] ram_rdata;
  logic [CopyIndexWidth-1:0] copy_index_q;
  logic copy_issued_q;
  logic copy_capture_q;
  logic [CopyIndexWidth-1:0] copy_capture_index_q;
  logic copy_done_q;
  coef_bank_t job_coef_q;

  assign coef_clearing = !clear_index_q[CoefAddrWidth];
  assign coef_write = apply_to(KindCoef) && (write_tap < CoefTapBits'(FirTaps));
  assign coef_read = read_fire && !coef_clearing &&
      (lite_req_i.ar.addr[RegAddrWidth-1:CoefWindowBits] ==
       RegCoefBase[RegAddrWidth-1:CoefWindowBits]);
  assign copy_read = coef_lock_i && !copy_issued_q && !coef_clearing && !coef_write && !coef_read;
  assign ram_request = coef_clearing || coef_write || coef_read || copy_read;
  assign ram_write = coef_clearing || coef_write;
  assign ram_wdata = coef_clearing ? '0 : w_data_q[15:0];

  always_comb begin
    if (coef_clearing) begin
      ram_addr = clear_index_q[CoefAddrWidth-1:0];
    end else if (coef_write) begin
      ram_addr = {write_bank, write_set, write_tap};
    end else if (coef_read) begin
      ram_addr = lite_req_i.ar.addr[CoefWindowBits-1:WordLsb];
    end else begin
      ram_addr = {coef_lock_bank_i, copy_index_q};
    end
  end

  ckd_ram_sp #(
      .Words(CoefWords),
      .Width(16),
      .FlopBits(0)
  ) u_coef_ram (
      .clk_i  (clk_i),
      .req_i  (ram_request),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_index_q <= '0;
      coef_read_q   <= 1'b0;
    end else begin
      if (coef_clearing) begin
        clear_index_q <= clear_index_q + 1'b1;
      end
      if (read_fire) begin
        coef_read_q <= coef_read;
      end
    end
  end

  // copy of the locked bank, set by set, in the cycles the registers leave the RAM free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_index_q <= '0;
      copy_issued_q <= 1'b0;
      copy_capture_q <= 1'b0;
      copy_capture_index_q <= '0;
      copy_done_q <= 1'b0;
    end else begin
      copy_capture_q <= copy_read;
      copy_capture_index_q <= copy_index_q;
      if (!coef_lock_i) begin
        copy_index_q  <= '0;
        copy_issued_q <= 1'b0;
        copy_done_q   <= 1'b0;
      end else begin
        if (copy_read) begin
          if (copy_index_q == {CoefSetBits'(FirSets - 1), CoefTapBits'(FirTaps - 1)}) begin
            copy_issued_q <= 1'b1;
          end else if (copy_index_q[CoefTapBits-1:0] == CoefTapBits'(FirTaps - 1)) begin
            copy_index_q <= {copy_index_q[CopyIndexWidth-1:CoefTapBits] + 1'b1, CoefTapBits'(0)};
          end else begin
            copy_index_q <= copy_index_q + 1'b1;
          end
        end
        if (copy_capture_q && copy_issued_q) begin
          copy_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_capture_q) begin
      job_coef_q[copy_capture_index_q[CopyIndexWidth-1:CoefTapBits]][
          copy_capture_index_q[CoefTapBits-1:0]] <= coef_t'(ram_rdata);
    end
  end

  // read channel
  logic                           r_valid_q;
  word_t                          r_data_q;
  logic  [                   1:0] r_resp_q;
  logic  [RegAddrWidth-1:WordLsb] read_offset;
  kind_e                          read_kind;
  word_t                          read_data;
  logic                           read_mapped;

  assign read_fire = lite_req_i.ar_valid && lite_rsp_o.ar_ready;
  assign read_kind = offset_kind(read_offset);

  // read address register, so the read mux starts from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      read_offset <= lite_req_i.ar.addr[RegAddrWidth-1:WordLsb];
    end
  end

  always_comb begin
    logic [CoefTapBits-1:0] tap;
    logic [CounterIndexBits-1:0] unit;
    tap = read_offset[CoefTapLsb+:CoefTapBits];
    unit = read_offset[CounterWindowBits-1:WordLsb];
    read_data = '0;
    read_mapped = 1'b1;
    case (read_kind)
      KindId: read_data = IdValue;
      KindCtrl: read_data[CtrlEnableBit] = enable_q;
      KindStatus: begin
        read_data[StatusIdleBit] = idle_i;
        read_data[StatusFatalBit] = fatal_q;
        read_data[StatusAbortMissBit] = abort_miss_q;
        read_data[StatusAbortLateBit] = abort_late_q;
        read_data[StatusUnexpectedBit] = unexpected_q;
        read_data[StatusCoefBusyBit] = coef_busy_q;
        read_data[StatusQueueLsb+:StatusQueueWidth] = queue_count_i;
      end
      KindIrqStatus: read_data[NumIrqCauses-1:0] = irq_status_q;
      KindIrqEnable: read_data[NumIrqCauses-1:0] = irq_enable_q;
      KindSlotReady: read_data[15:0] = slot_ready_q;
      KindDringBaseLo: read_data[31:DringBaseLsb] = dring_base_q[31:DringBaseLsb];
      KindDringBaseHi: read_data = dring_base_q[63:32];
      KindDringLog2: read_data[Log2Width-1:0] = dring_log2_q;
      KindDringProd: read_data[RingIndexWidth-1:0] = dring_prod_q;
      KindDringCons: read_data[RingIndexWidth-1:0] = dring_cons_i;
      KindCringBaseLo: read_data[31:CringBaseLsb] = cring_base_q[31:CringBaseLsb];
      KindCringBaseHi: read_data = cring_base_q[63:32];
      KindCringLog2: read_data[Log2Width-1:0] = cring_log2_q;
      KindCringProd: read_data[RingIndexWidth-1:0] = cring_prod_i;
      KindCringCons: read_data[RingIndexWidth-1:0] = cring_cons_q;
      KindCounter: read_data = counter_q[unit];
      KindCoef: begin
        if ((tap < CoefTapBits'(FirTaps)) && coef_read_q) begin
          read_data[15:0] = ram_rdata;
        end
      end
      KindAbort, KindCounterCtrl: read_data = '0;
      KindNone: read_mapped = 1'b0;
      // verilator coverage_off
      // every kind is listed above, and the default is kept for the case lint rule
      default: read_mapped = 1'b0;
      // verilator coverage_on
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= RespOkay;
    end else if (read_pending_q) begin
      r_valid_q <= 1'b1;
      r_resp_q  <= read_mapped ? RespOkay : RespSlvErr;
    end else if (lite_req_i.r_ready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      r_data_q <= read_data;
    end
  end

  always_comb begin
    lite_rsp_o          = '0;
    lite_rsp_o.aw_ready = active_q && !aw_held_q;
    lite_rsp_o.w_ready  = active_q && !w_held_q;
    lite_rsp_o.b_valid  = b_valid_q;
    lite_rsp_o.b_resp   = b_resp_q;
    lite_rsp_o.ar_ready = active_q && !r_valid_q && !read_pending_q;
    lite_rsp_o.r_valid  = r_valid_q;
    lite_rsp_o.r_data   = r_data_q;
    lite_rsp_o.r_resp   = r_resp_q;
  end

  // outputs
  assign irq_o = irq_q;
  assign enable_o = enable_q;
  assign fatal_o = fatal_q;
  assign slot_ready_o = slot_ready_q;
  // An abort write is always accepted, so it is decoded without write_ok, which reads
  // idle_i. No path then runs from the ckd_dma status to the abort in one cycle.
  assign abort_valid_o = write_fire && (w_strb_q == 4'hF) && (write_kind == KindAbort);
  assign abort_index_o = w_data_q[RingIndexWidth-1:0];
  assign dring_base_o = {dring_base_q, DringBaseLsb'(0)};
  assign dring_mask_o = dring_mask;
  assign dring_prod_o = dring_prod_q;
  assign cring_base_o = {cring_base_q, CringBaseLsb'(0)};
  assign cring_mask_o = cring_mask;
  assign cring_cons_o = cring_cons_q;
  assign coef_o = job_coef_q;
  assign coef_ready_o = copy_done_q;

`ifndef SYNTHESIS
  b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q && !lite_req_i.b_ready |=> b_valid_q && $stable(
      b_resp_q
  ))
  else $error("ckd_cmd_regs: write response dropped");

  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && !lite_req_i.r_ready |=> r_valid_q && $stable(
      {r_data_q, r_resp_q}
  ))
  else $error("ckd_cmd_regs: read response dropped");

  index_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((dring_prod_q & ~dring_mask) == '0) && ((cring_cons_q & ~cring_mask) == '0))
  else $error("ckd_cmd_regs: ring index above its size");

  copy_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_capture_q |-> (copy_capture_index_q[CoefTapBits-1:0] < CoefTapBits'(FirTaps)))
  else $error("ckd_cmd_regs: coefficient copy past the last tap");

  no_write_to_locked_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coef_write && coef_lock_i |-> (write_bank != coef_lock_bank_i))
  else $error("ckd_cmd_regs: write to the bank being copied");

  enable_not_set_while_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_q && !enable_q |=> !enable_q)
  else $error("ckd_cmd_regs: enable set while fatal");
`endif

endmodule
