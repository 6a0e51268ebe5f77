// interrupt mask, register reads while jobs run and ring wrap, included in tb_top

localparam longint unsigned WrapDringBase = 64'h0000_0005_0000_0000;
localparam longint unsigned WrapCringBase = 64'h0000_0005_1000_0000;
localparam int WrapRingLog2 = 2;
// a fetch is in flight, and so counted in STATUS, well before this many cycles after a doorbell
localparam longint unsigned DoorbellSettle = 64;
localparam logic [31:0] SlotDoneCause = 32'(1) << IrqSlotDoneBit;
localparam logic [31:0] JobErrorCause = 32'(1) << IrqJobErrorBit;
localparam logic [31:0] JobCauses = SlotDoneCause | JobErrorCause | (32'(1) << IrqJobDoneBit);

desc_t wrap_descs[$];
bit irq_watch = 0;
bit masked_cause_seen = 0;
logic [31:0] polled_irq_status = 0;
logic [31:0] polled_counter[NumUnits];

function automatic bit slot_done_written();
  for (int i = 0; i < mem.record_order.size() && i < wrap_descs.size(); i++)
  if (wrap_descs[i].end_of_slot) return 1;
  return 0;
endfunction

// with only SLOT_DONE enabled, irq_o stays low until such a record has been written
task automatic watch_masked_irq();
  while (irq_watch) begin
    @(posedge clk);
    if (irq_watch && irq && !slot_done_written()) begin
      fail($sformatf(
           "irq_o high with %0d records written and no SLOT_DONE record", mem.record_order.size()));
      break;
    end
  end
endtask

// every register that firmware reads while jobs run, against what it already knows
task automatic poll_registers(int submitted, longint unsigned last_submit);
  logic [31:0] irq_status;
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] unit_count;
  logic [31:0] cmd_count;
  int outstanding = submitted - records.size();
  int queue;
  int written;
  int unfetched;
  int unit = $urandom_range(NumUnits - 1, 1);
  bit irq_before = irq;
  bit settled;

  // interrupt status and line
  reg_read(RegIrqStatus, irq_status);
  if (irq_before && (irq_status & fw_irq_enable) == 0)
    fail($sformatf(
         "irq_o high before a read of IRQ_STATUS %h with IRQ_ENABLE %h", irq_status, fw_irq_enable
         ));
  if ((polled_irq_status & ~irq_status) != 0)
    fail($sformatf("IRQ_STATUS %h lost bits of %h without a clear", irq_status, polled_irq_status));
  polled_irq_status = irq_status;
  if ((irq_status & fw_irq_enable) != 0) begin
    wait_cycles(2);
    if (!irq)
      fail($sformatf("irq_o low with IRQ_STATUS %h and IRQ_ENABLE %h", irq_status, fw_irq_enable));
  end else if (irq_status != 0) begin
    masked_cause_seen = 1;
  end

  // queue and ring indices
  settled = cycle > last_submit + DoorbellSettle;
  reg_read(RegStatus, status);
  queue = int'(status[StatusQueueLsb+:StatusQueueWidth]);
  if (status[StatusUnexpectedBit:StatusFatalBit] != '0 || status[StatusCoefBusyBit])
    fail($sformatf("STATUS %h with an error bit while jobs run", status));
  if (queue > outstanding)
    fail($sformatf("STATUS.QUEUE %0d with %0d jobs without a record", queue, outstanding));
  if (status[StatusIdleBit] && queue != 0)
    fail($sformatf("STATUS %h is idle with jobs queued", status));
  reg_read(RegCringProd, value);
  written = (int'(value) - fw_cring_cons + fw_cring_size) % fw_cring_size;
  if (written > outstanding)
    fail($sformatf(
         "CRING_PROD %0d is %0d records ahead with %0d jobs without a record",
         value,
         written,
         outstanding
         ));
  reg_read(RegDringCons, value);
  unfetched = (fw_dring_prod - int'(value) + fw_dring_size) % fw_dring_size;
  if (unfetched + written > outstanding)
    fail($sformatf(
         "DRING_CONS %0d leaves %0d unfetched, with %0d records and %0d jobs open",
         value,
         unfetched,
         written,
         outstanding
         ));
  if (status[StatusIdleBit] && settled && (written != outstanding || unfetched != 0))
    fail($sformatf(
         "STATUS.IDLE with %0d of %0d open jobs recorded and %0d unfetched",
         written,
         outstanding,
         unfetched
         ));
  reg_expect(RegId, IdValue, '1, "ID while jobs run");

  // the unit counter first, so that the ckd_cmd count read after it is never below it
  reg_read(counter_addr(unit), unit_count);
  reg_read(counter_addr(UnitCmd), cmd_count);
  if (unit_count < polled_counter[unit])
    fail($sformatf("COUNTER[%0d] fell from %0d to %0d", unit, polled_counter[unit], unit_count));
  if (cmd_count <= polled_counter[UnitCmd])
    fail($sformatf("COUNTER[0] did not advance from %0d (%0d)", polled_counter[UnitCmd], cmd_count
         ));
  if (unit_count > cmd_count)
    fail($sformatf("COUNTER[%0d] %0d above the ckd_cmd count %0d", unit, unit_count, cmd_count));
  polled_counter[unit] = unit_count;
  polled_counter[UnitCmd] = cmd_count;
endtask

// records up to CRING_PROD, without clearing IRQ_STATUS
task automatic drain_records();
  logic [31:0] prod;
  reg_read(RegCringProd, prod);
  while (fw_cring_cons != int'(prod) % fw_cring_size) begin
    record_t record = read_record(fw_cring_cons);
    if (records.size() < wrap_descs.size())
      coverage.sample_record(wrap_descs[records.size()], record, WrapRingLog2, fw_cring_cons,
                             WrapRingLog2);
    records.push_back(record);
    fw_cring_cons = (fw_cring_cons + 1) % fw_cring_size;
  end
  reg_write(RegCringCons, 32'(fw_cring_cons));
endtask

task automatic expect_irq(bit level, string what);
  wait_cycles(3);
  if (irq != level) fail($sformatf("irq_o %0d %s", irq, what));
endtask

task automatic test_irq_wrap();
  bit ok;
  int submitted = 0;
  longint unsigned last_submit = 0;
  longint unsigned start;
  logic [31:0] causes = 0;
  prepare_case(case_folder, ok);
  if (!ok) return;
  wrap_descs.delete();
  for (int j = 0; j < active_case.jobs; j++) begin
    wrap_descs.push_back(case_desc(j));
    causes |= causes_of(wrap_descs[j], active_case.records[j].status);
  end
  if (active_case.jobs < 2 ** (WrapRingLog2 + 1) - 1 || causes != JobCauses) begin
    fail(
        $sformatf(
        "%s must wrap a ring of %0d twice and raise every job cause", case_folder, 2 ** WrapRingLog2
        ));
    return;
  end

  // the case's memory checks and coefficients, with rings of four entries elsewhere
  mem.clear_tracking();
  foreach (active_case.regions[r]) mem.regions.push_back(active_case.regions[r]);
  mem.check_writes = 1;
  foreach (active_case.records[j]) mem.job_may_touch[j] = active_case.records[j].status == StatusOk;
  foreach (active_case.records[j]) if (mem.job_may_touch[j]) add_grid_windows(j);
  mem.grid_windows_any_job = 1;
  mem.check_grid_reads = 1;
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));
  setup_rings(WrapDringBase, WrapRingLog2, WrapCringBase, WrapRingLog2);
  reg_write(RegSlotReady, 32'(active_case.slot_ready));
  reg_write(RegCounterCtrl, 32'h1);
  foreach (polled_counter[u]) polled_counter[u] = 0;
  polled_irq_status = 0;
  masked_cause_seen = 0;
  fw_irq_enable = SlotDoneCause;
  reg_write(RegIrqEnable, SlotDoneCause);
  reg_write(RegCtrl, 32'h1);
  irq_watch = 1;
  fork
    watch_masked_irq();
  join_none

  // firmware keeps at most three jobs in the ring and polls instead of waiting for irq_o
  start = cycle;
  while (records.size() < active_case.jobs) begin
    while (submitted < active_case.jobs && submitted - records.size() < fw_dring_size - 1) begin
      put_desc(submitted % fw_dring_size, wrap_descs[submitted]);
      submitted++;
      submit(1);
      last_submit = cycle;
    end
    poll_registers(submitted, last_submit);
    drain_records();
    if (cycle - start > budget) begin
      fail($sformatf("%0d of %0d records", records.size(), active_case.jobs));
      break;
    end
    wait_cycles($urandom_range(150, 10));
  end
  irq_watch = 0;
  wait_cycles(2);

  // every cause is latched, although only SLOT_DONE reaches irq_o
  if (!masked_cause_seen) fail("no poll saw a masked cause without SLOT_DONE");
  reg_expect(RegIrqStatus, causes, '1, "IRQ_STATUS after the last record");
  expect_irq(1, "with SLOT_DONE pending and enabled");
  reg_write(RegIrqEnable, 32'h0);
  expect_irq(0, "with IRQ_ENABLE cleared");
  reg_write(RegIrqEnable, JobErrorCause);
  expect_irq(1, "with JOB_ERROR pending and enabled");
  reg_write(RegIrqStatus, JobErrorCause);
  expect_irq(0, "after JOB_ERROR was cleared, the other causes masked");
  reg_expect(RegIrqStatus, causes & ~JobErrorCause, '1, "IRQ_STATUS after clearing JOB_ERROR");
  reg_write(RegIrqEnable, IrqAll);
  expect_irq(1, "with every cause enabled");
  reg_write(RegIrqStatus, IrqAll);
  expect_irq(0, "after every cause was cleared");
  reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after clearing every cause");

  // the jobs against the model
  wait_idle();
  for (int j = 0; j < active_case.jobs && j < records.size(); j++) begin
    record_check::from_model(j, records[j], active_case.records[j], wrap_descs[j],
                             j % fw_dring_size);
    note($sformatf(
         "job %0d: %s in %0d cycles", j, status_name(records[j].status), records[j].job_cycles));
  end
  check_record_order(active_case.jobs);
  mem.image.check_llr(expected_llr);
  check_pilots();
  check_read_stalls();
endtask
