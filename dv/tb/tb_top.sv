module tb_top;

  import ckd_pkg::*;
  import ckd_tb_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam time Period = 2 * HalfPeriod;
  localparam longint unsigned DefaultBudget = 200_000;

  // directed test memory map
  localparam longint unsigned DringBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned CringBase = 64'h0000_0001_1000_0000;
  localparam longint unsigned GridBase = 64'h0000_0002_0000_0000;
  localparam longint unsigned LlrBase = 64'h0000_0003_0000_0000;
  localparam longint unsigned LlrBytes = 64'h10_0000;

  localparam logic [31:0] IrqAll = 32'(2 ** NumIrqCauses - 1);

  logic clk = 0;
  logic rst_n = 1;
  logic mem_rst_n = 0;

  always #(HalfPeriod) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  logic irq;

  ckd_top dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .irq_o     (irq)
  );

  ckd_tb_axi_mem #(
      .MaxReads (CfgDefault.MaxReads),
      .MaxWrites(CfgDefault.MaxWrites)
  ) mem (
      .clk_i    (clk),
      .rst_ni   (mem_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  ckd_tb_lite_driver #(
      .HalfPeriod(HalfPeriod)
  ) lite (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lite_req_o(lite_req),
      .lite_rsp_i(lite_rsp)
  );

  ckd_tb_pilot_monitor pilots (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pilot_valid_i(dut.pilot_valid),
      .pilot_ready_i(dut.pilot_ready),
      .pilot_i      (dut.pilot),
      .job_i        (mem.current_job)
  );

  ckd_tb_coverage coverage (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .lite_req_i          (lite_req),
      .lite_rsp_i          (lite_rsp),
      .clk_en_i            (dut.clk_en),
      .reads_outstanding_i (mem.reads_outstanding),
      .writes_outstanding_i(mem.writes_outstanding)
  );

  // pilots of the last symbol of a slot, for the c_init corner
  function automatic void sample_last_symbol(int job, pilot_t pilot);
    if (!pilots.descs.exists(job)) return;
    for (int l = 0; l < MaxLayers; l++)
    if (pilot.layer[l].present) coverage.sample_pilot(pilots.descs[job], int'(pilot.symbol), l);
  endfunction

  always @(posedge clk) begin
    if (checks_on && rst_n && dut.pilot_valid && dut.pilot_ready &&
        int'(dut.pilot.symbol) == SymbolsPerSlot - 1)
      sample_last_symbol(mem.current_job + pilots.job_offset, dut.pilot);
  end

  // left without an initial value, so that the log shows what the initial-value seed gave it
  logic [63:0] initial_value;

  string test_name = "";
  string case_folder = "";
  string case_folder2 = "";
  int seed = 1;
  longint unsigned budget = DefaultBudget;

  // watchdog
  always @(posedge clk) begin
    if (cycle > budget) begin
      fail($sformatf("watchdog: test %s exceeded its budget of %0d cycles", test_name, budget));
      finish_test();
    end
  end

  task automatic finish_test();

    if (error_count == 0) $display("RESULT %s PASS", test_name);
    else $display("RESULT %s FAIL %0d errors", test_name, error_count);
    $finish;
  endtask

  task automatic wait_cycles(int count);

    repeat (count) @(posedge clk);
  endtask

  // reset of the block and of the memory model together
  task automatic apply_reset(int cycles);
    #(HalfPeriod / 2);
    rst_n = 0;
    mem_rst_n = 0;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      // the random initial state is cleared by the first clock edge in reset, so the
      // checks start after the second
      if (!checks_on && i >= 1) begin
        checks_on = 1;
        $asserton;
      end
    end
    #1;
    rst_n = 1;
    mem_rst_n = 1;
  endtask

  // register access; one process owns the driver, and the class keeps each call site small
  reg_port port = new();

  initial begin
    forever begin
      wait (port.pending);
      if (port.write) lite.write_strb(port.addr, port.data, port.strb, port.resp);
      else lite.read(port.addr, port.read_data, port.resp);
      port.pending = 0;
    end
  end

  task automatic lite_access(bit write, reg_addr_t addr, logic [31:0] data, logic [3:0] strb,
                             output logic [31:0] read_data, output logic [1:0] resp);
    port.access(write, 32'(addr), data, strb, read_data, resp);
  endtask

  task automatic reg_write(reg_addr_t addr, logic [31:0] data, logic [1:0] expected = RespOkay);
    port.write_check(32'(addr), data, expected);
  endtask

  task automatic reg_read(reg_addr_t addr, output logic [31:0] data,
                          input logic [1:0] expected = RespOkay);
    port.read_check(32'(addr), data, expected);
  endtask

  task automatic reg_expect(reg_addr_t addr, logic [31:0] expected, logic [31:0] mask, string what);
    port.expect_value(32'(addr), expected, mask, what);
  endtask

  function automatic reg_addr_t coef_addr(int bank, int set, int tap);
    return reg_addr_t'(RegCoefBase + bank * CoefBankStride + set * CoefSetStride + 4 * tap);
  endfunction

  function automatic reg_addr_t counter_addr(int unit);
    return reg_addr_t'(RegCounterBase + 4 * unit);
  endfunction

  // firmware state
  longint unsigned fw_dring_base;
  int fw_dring_size;
  longint unsigned fw_cring_base;
  int fw_cring_size;
  int fw_dring_prod;
  int fw_cring_cons;
  logic [31:0] irq_seen;
  logic [31:0] fw_irq_enable = 0;
  record_t records[$];

  task automatic setup_rings(longint unsigned dring, int dring_log2, longint unsigned cring,
                             int cring_log2);

    fw_dring_base = dring;
    fw_dring_size = 2 ** dring_log2;
    fw_cring_base = cring;
    fw_cring_size = 2 ** cring_log2;
    fw_dring_prod = 0;
    fw_cring_cons = 0;
    irq_seen = 0;
    records.delete();
    reg_write(RegDringBaseLo, dring[31:0]);
    reg_write(RegDringBaseHi, dring[63:32]);
    reg_write(RegDringLog2, 32'(dring_log2));
    reg_write(RegCringBaseLo, cring[31:0]);
    reg_write(RegCringBaseHi, cring[63:32]);
    reg_write(RegCringLog2, 32'(cring_log2));
    mem.cring_base = cring;
    mem.cring_entries = fw_cring_size;
  endtask

  function automatic void put_desc(int index, desc_t desc);
    mem.image.put_desc(fw_dring_base, index, desc);
  endfunction

  function automatic desc_t get_desc(int index);
    return mem.image.get_desc(fw_dring_base, index);
  endfunction

  task automatic submit(int count);

    fw_dring_prod = (fw_dring_prod + count) % fw_dring_size;
    reg_write(RegDringProd, 32'(fw_dring_prod));
  endtask

  function automatic record_t read_record(int index);
    return mem.image.get_record(fw_cring_base, index);
  endfunction

  // interrupt service and completion ring drain
  task automatic service();
    logic [31:0] status;
    logic [31:0] prod;
    reg_read(RegIrqStatus, status);
    if ((status & fw_irq_enable) != 0 && !irq)
      fail($sformatf("irq_o low with IRQ_STATUS %h and IRQ_ENABLE %h", status, fw_irq_enable));
    if (status != 0) begin
      irq_seen |= status;
      reg_write(RegIrqStatus, status);
    end
    reg_read(RegCringProd, prod);
    if (int'(prod) >= fw_cring_size) fail($sformatf("CRING_PROD %0d beyond the ring", prod));
    coverage.sample_cring_fill((int'(prod) - fw_cring_cons + fw_cring_size) % fw_cring_size,
                               fw_cring_size);
    while (fw_cring_cons != int'(prod) % fw_cring_size) begin
      record_t record = read_record(fw_cring_cons);
      coverage.sample_record(get_desc(int'(record.ring_index) % fw_dring_size), record, $clog2(
                             fw_dring_size), fw_cring_cons, $clog2(fw_cring_size));
      records.push_back(record);
      fw_cring_cons = (fw_cring_cons + 1) % fw_cring_size;
    end
    reg_write(RegCringCons, 32'(fw_cring_cons));
  endtask

  task automatic collect_records(int count, int max_cycles = 20000);

    longint unsigned start = cycle;
    while (records.size() < count) begin
      for (int i = 0; i < 200 && !irq; i++) @(posedge clk);
      service();
      if (cycle - start > longint'(max_cycles)) begin
        fail($sformatf("%0d of %0d records after %0d cycles", records.size(), count, max_cycles));
        return;
      end
    end
  endtask

  task automatic wait_idle(int max_cycles = 5000);

    logic [31:0] status;
    longint unsigned start = cycle;
    forever begin
      reg_read(RegStatus, status);
      if (status[StatusIdleBit]) begin
        if (mem.outstanding() != 0)
          fail($sformatf("STATUS.IDLE with %0d AXI transactions outstanding", mem.outstanding()));
        return;
      end
      if (cycle - start > longint'(max_cycles)) begin
        fail($sformatf("STATUS.IDLE not set within %0d cycles (STATUS %h)", max_cycles, status));
        return;
      end
      wait_cycles(20);
    end
  endtask

  task automatic wait_grid_reads(longint unsigned count, int max_cycles = 5000);

    longint unsigned start = cycle;
    while (mem.grid_read_count < count) begin
      @(posedge clk);
      if (cycle - start > longint'(max_cycles)) begin
        fail($sformatf("no grid read within %0d cycles", max_cycles));
        return;
      end
    end
  endtask

  // directed record check
  function automatic void expect_record(int position, desc_t desc, int ring_index, int status,
                                        int error);
    if (position >= records.size()) fail($sformatf("record %0d missing", position));
    else record_check::directed(position, records[position], desc, ring_index, status, error);
  endfunction

  function automatic logic [31:0] causes_of(desc_t desc, int status);
    logic [31:0] causes = 0;
    causes[IrqJobDoneBit]  = desc.irq;
    causes[IrqSlotDoneBit] = desc.end_of_slot;
    causes[IrqJobErrorBit] = status != StatusOk;
    return causes;
  endfunction

  task automatic check_irq_causes(logic [31:0] expected);

    service();
    if (irq_seen != expected)
      fail($sformatf("interrupt causes seen %h, expected %h", irq_seen, expected));
  endtask

  // a job that fails validation only on its slot number
  function automatic desc_t invalid_desc(logic [31:0] tag, logic [15:0] slot_seq = 0);
    desc_t desc = base_desc(tag, GridBase, LlrBase);
    desc.slot_number = 5'd20;
    desc.slot_seq = slot_seq;
    return desc;
  endfunction

  function automatic desc_t valid_desc(logic [31:0] tag, logic [15:0] slot_seq = 0);
    desc_t desc = base_desc(tag, GridBase, LlrBase);
    desc.slot_seq = slot_seq;
    return desc;
  endfunction

  task automatic enable();
    fw_irq_enable = IrqAll;
    reg_write(RegIrqEnable, IrqAll);
    reg_write(RegCtrl, 32'h1);
  endtask

  task automatic clear_status();

    reg_write(RegStatus, 32'h3E);
    reg_write(RegIrqStatus, IrqAll);
  endtask

  task automatic allow_llr(int job);

    region_t region;
    region.job = job;
    region.stream = 0;
    region.base = LlrBase;
    region.bytes = LlrBytes;
    mem.regions.push_back(region);
  endtask

  `include "ckd_tb_tests.svh"
  `include "ckd_tb_cases.svh"
  `include "ckd_tb_abort.svh"
  `include "ckd_tb_held_beat.svh"
  `include "ckd_tb_irq_wrap.svh"
  `include "ckd_tb_abort_sweep.svh"
  `include "ckd_tb_ptrs.svh"

  // a reset synchronizer that starts at zero never gives the flops behind it a reset
  // edge, and gated flops would keep their random state, so the block runs a few cycles
  // out of reset first and the first reset is always an edge
  task automatic power_on();
    $assertoff;
    repeat (4) @(posedge clk);
  endtask

  // The tests are spread over several initial blocks. Every task call is inlined, and one
  // block holding all of them became a single C++ coroutine that the compiler took half an
  // hour to optimize.
  localparam int TestGroups = 8;
  bit test_started = 0;
  int groups_done = 0;
  int groups_missed = 0;

  initial begin
    power_on();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_reset";
    void'($value$plusargs("CASE=%s", case_folder));
    void'($value$plusargs("CASE2=%s", case_folder2));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("BUDGET=%d", budget));
    void'($value$plusargs("MAX_JOB_CYCLES=%d", max_job_cycles));
    void'($urandom(seed));
    note($sformatf("test %s seed %0d case %s", test_name, seed, case_folder));
    note($sformatf("initial value %h", initial_value));

    // the first access of reset_access starts in the first cycle after reset
    if (test_name == "reset_access") test_reset_access();
    else begin
      apply_reset(5);
      wait_cycles(10);
      test_started = 1;
      wait (groups_done == TestGroups);
      if (groups_missed == TestGroups) fail($sformatf("unknown test %s", test_name));
    end
    wait_cycles(20);
    finish_test();
  end

  initial begin
    wait (test_started);
    case (test_name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access();
      "invalid_desc": test_invalid_desc();
      "ring_wrap": test_ring_wrap();
      "queue_full": test_queue_full();
      "slot_ready": test_slot_ready();
      "cring_full": test_cring_full();
      "abort_queued": test_abort_queued();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "abort_running": test_abort_running();
      "abort_miss": test_abort_miss();
      "abort_bus_error": test_abort_bus_error();
      "read_error": test_read_error();
      "fatal_fetch": test_fatal_fetch();
      "fatal_record": test_fatal_record();
      "fatal_fetch_race": test_fatal_fetch_race();
      "disable": test_disable();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "unexpected": test_unexpected();
      "reset_traffic": test_reset_traffic();
      "coef_busy": test_coef_busy();
      "gates_idle": test_gates_idle();
      "case": test_case();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "reset_solo": test_reset_solo();
      "coef_job": test_coef_job();
      "light_load": test_light_load();
      "abort_commit": test_abort_commit();
      "disable_running": test_disable_running();
      "abort_in_flight": test_abort_in_flight();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "seq_read_error": test_seq_read_error();
      "llr_write_error": test_llr_write_error();
      "prb_position": test_prb_position();
      "held_beat_job_end": test_held_beat_job_end();
      "held_beat_abort": test_held_beat_abort();
      "irq_wrap": test_irq_wrap();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "abort_sweep": test_abort_sweep(0);
      "abort_sweep_queued": test_abort_sweep(1);
      "flush_sweep": test_flush_sweep();
      "ptrs_validation": test_ptrs_validation();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "ptrs_order": test_ptrs_order();
      "ptrs_abort": test_ptrs_abort();
      default: groups_missed++;
    endcase
    groups_done++;
  end

  initial begin
    wait (test_started);
    case (test_name)
      "ptrs_round_trip": test_ptrs_round_trip();
      default: groups_missed++;
    endcase
    groups_done++;
  end

endmodule
