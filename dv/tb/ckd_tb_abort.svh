// aborts and bus errors on model cases, included in tb_top after ckd_tb_cases.svh

typedef enum int {
  AbortAtFetch,
  AbortInPass1,
  AbortInPass2,
  AbortInWeights,
  AbortInDetection
} abort_point_e;

localparam int NumAbortPoints = 5;

typedef struct {
  logic [7:0] llr[$];
  record_t record;
} job_output_t;

function automatic string abort_point_name(abort_point_e point);
  case (point)
    AbortAtFetch: return "descriptor fetch";
    AbortInPass1: return "estimation pass 1";
    AbortInPass2: return "estimation pass 2";
    AbortInWeights: return "weights";
    default: return "detection";
  endcase
endfunction

// beats that one estimation pass reads: each DMRS row of each antenna, in whole beats
function automatic longint unsigned pass_beats(int job);
  desc_t desc = case_desc(job);
  bit symbols[int];
  longint unsigned total = 0;
  foreach (pilots.expected[job][i]) symbols[pilots.expected[job][i].symbol] = 1;
  for (int a = 0; a < int'(desc.num_antennas); a++) begin
    foreach (symbols[l]) begin
      longint unsigned first;
      longint unsigned last;
      first = longint'(desc.grid_base[a]) + longint'(l) * longint'(desc.symbol_stride) +
          4 * SubcarriersPerPrb * longint'(desc.prb_start);
      last = first + 4 * SubcarriersPerPrb * longint'(desc.prb_count) - 1;
      total += last / BeatBytes - first / BeatBytes + 1;
    end
  end
  return total;
endfunction

function automatic longint unsigned case_llr_bytes(int job);
  longint unsigned total = 0;
  foreach (active_case.records[job].bytes[s]) total += active_case.records[job].bytes[s];
  return total;
endfunction

function automatic bit in_regions_of(int job, longint unsigned addr);
  foreach (active_case.regions[r]) begin
    if (active_case.regions[r].job == job && addr >= active_case.regions[r].base &&
        addr < active_case.regions[r].base + active_case.regions[r].bytes)
      return 1;
  end
  return 0;
endfunction

// every case LLR region cleared from the image, so that each run writes its own bytes
function automatic void wipe_llr();
  foreach (active_case.regions[r]) begin
    longint unsigned first = active_case.regions[r].base / BeatBytes;
    longint unsigned last = (active_case.regions[r].base + active_case.regions[r].bytes +
                             BeatBytes - 1) / BeatBytes;
    for (longint unsigned key = first; key < last; key++) mem.image.beats.delete(key);
  end
endfunction

// the LLR image of one case job, written by run job `runtime_job`, within 1 LSB of the model
function automatic void check_llr_of(int job, int runtime_job);
  int wrong = 0;
  int missing = 0;
  foreach (expected_llr[i]) begin
    longint unsigned key = expected_llr[i].addr / BeatBytes;
    if (!in_regions_of(job, expected_llr[i].addr)) continue;
    for (int b = 0; b < BeatBytes; b++) begin
      logic signed [7:0] got;
      logic signed [7:0] want;
      int difference;
      if (!expected_llr[i].mask[b]) continue;
      got = mem.image.read_byte(expected_llr[i].addr + longint'(b));
      want = expected_llr[i].data[8*b+:8];
      difference = int'(got) - int'(want);
      if (!mem.image.written_mask.exists(
              key
          ) || !mem.image.written_mask[key][b] || mem.image.written_job[key] != runtime_job) begin
        if (missing++ < 5)
          fail($sformatf(
               "job %0d: LLR byte %h never written", job, expected_llr[i].addr + longint'(b)));
      end else if (difference > 1 || difference < -1) begin
        if (wrong++ < 10)
          fail($sformatf(
               "job %0d: LLR byte %h is %0d, expected %0d",
               job,
               expected_llr[i].addr + longint'(b),
               got,
               want
               ));
      end
    end
  end
  if (wrong + missing > 0)
    fail($sformatf("job %0d LLR image: %0d wrong, %0d missing bytes", job, wrong, missing));
endfunction

function automatic job_output_t capture_output(int job, record_t record);
  job_output_t out;
  foreach (active_case.regions[r]) begin
    if (active_case.regions[r].job != job) continue;
    for (longint unsigned i = 0; i < active_case.regions[r].bytes; i++)
    out.llr.push_back(mem.image.read_byte(active_case.regions[r].base + i));
  end
  out.record = record;
  return out;
endfunction

// byte for byte, except the ring index, which each run checks against its own slot, and
// job_cycles, which is a time
function automatic void compare_with_solo(string what, job_output_t got, job_output_t solo);
  record_t left = got.record;
  record_t right = solo.record;
  int differ = 0;
  left.ring_index  = '0;
  right.ring_index = '0;
  left.job_cycles  = '0;
  right.job_cycles = '0;
  if (left != right)
    fail($sformatf("%s: record %h differs from the solo run's %h", what, left, right));
  if (got.llr.size() != solo.llr.size()) begin
    fail($sformatf("%s: %0d LLR bytes, %0d in the solo run", what, got.llr.size(), solo.llr.size()
         ));
    return;
  end
  foreach (got.llr[i]) begin
    if (got.llr[i] != solo.llr[i] && differ++ < 5)
      fail($sformatf("%s: LLR byte %0d is %h, %h in the solo run", what, i, got.llr[i], solo.llr[i]
           ));
  end
  if (differ > 0) fail($sformatf("%s: %0d LLR bytes differ from the solo run", what, differ));
endfunction

localparam longint unsigned WaitLimit = 200_000;

// waits for a condition polled each cycle
`define CKD_WAIT(condition, what) \
  begin \
    longint unsigned wait_start = cycle; \
    while (!(condition)) begin \
      @(posedge clk); \
      if (cycle - wait_start > WaitLimit) begin \
        fail($sformatf("timed out waiting for %s", what)); \
        break; \
      end \
    end \
  end

// a fresh start of the rings with the case's descriptors in place; run job j covers case job
// j + offset, and only the listed case jobs may write LLRs
task automatic restart_rings(int offset, int first_job, int last_job);
  reg_write(RegCtrl, 32'h0);
  wait_idle(int'(budget));
  mem.release_holds();
  wipe_llr();
  mem.clear_tracking();
  foreach (active_case.regions[r]) begin
    region_t region = active_case.regions[r];
    if (region.job < first_job || region.job > last_job) continue;
    region.job -= offset;
    mem.regions.push_back(region);
  end
  mem.check_writes = 1;
  for (int j = first_job; j <= last_job; j++) mem.job_may_touch[j-offset] = 1;
  pilots.restart(offset);
  setup_rings(active_case.dring_base, active_case.dring_log2, active_case.cring_base,
              active_case.cring_log2);
  clear_status();
  reg_write(RegSlotReady, 32'(active_case.slot_ready));
  reg_write(RegCounterCtrl, 32'h1);
  enable();
endtask

task automatic expect_clean_status(string what);
  logic [31:0] data;
  reg_read(RegStatus, data);
  if (data[StatusAbortMissBit] || data[StatusAbortLateBit] || data[StatusUnexpectedBit] ||
      data[StatusFatalBit])
    fail($sformatf("%s: STATUS %h", what, data));
endtask

// the second job of the case alone, from the state after reset
task automatic run_solo(int job, output job_output_t solo);
  desc_t first = case_desc(0);
  restart_rings(job, job, job);
  put_desc(0, case_desc(job));
  submit(1);
  collect_records(1, int'(budget));
  wait_idle(int'(budget));
  put_desc(0, first);
  if (records.size() < 1) return;
  record_check::from_model(job, records[0], active_case.records[job], case_desc(job), 0);
  check_llr_of(job, 0);
  if (pilots.delivered(job) != pilots.expected_count(job))
    fail($sformatf(
         "solo job %0d: %0d pilot transfers, expected %0d",
         job,
         pilots.delivered(
             job
         ),
         pilots.expected_count(
             job
         )
         ));
  expect_clean_status("solo run");
  solo = capture_output(job, records[0]);
  note($sformatf(
       "solo run of job %0d: %s in %0d cycles",
       job,
       status_name(
           records[0].status
       ),
       records[0].job_cycles
       ));
endtask

// job 0 of the case aborted at a point of the given phase with bursts held in flight, then
// job 1, which must match the model and its solo run
task automatic run_abort_pair(abort_point_e point, job_output_t solo);
  desc_t first = case_desc(0);
  desc_t second = case_desc(1);
  longint unsigned pass = pass_beats(0);
  longint unsigned total = case_llr_bytes(0);
  longint unsigned fetches;
  longint unsigned abort_cycle;
  logic [31:0] causes;
  int grid_reads;
  int other_reads;
  int writes;
  bit next_late;
  string what = $sformatf("abort in %s", abort_point_name(point));

  restart_rings(0, 0, 1);
  note($sformatf("%s, pass of %0d beats", what, pass));

  // the next job's descriptor fetch is either done early or held in flight over the abort
  next_late = point == AbortAtFetch || point == AbortInWeights || $urandom_range(1, 0) == 1;
  case (point)
    AbortAtFetch: mem.hold_grid_from = 0;
    AbortInPass1: mem.hold_grid_from = $urandom_range(pass - 1, 1);
    AbortInPass2: mem.hold_grid_from = pass + $urandom_range(pass - 1, 1);
    AbortInWeights: mem.hold_grid_from = 2 * pass;
    default: ;
  endcase
  fetches = mem.desc_read_count;
  submit(1);
  if (next_late) begin
    `CKD_WAIT(mem.desc_read_count > fetches && mem.reads_in_flight(ReadIdDesc) == 0,
                  "the first descriptor fetch")
    mem.hold_read_ids[ReadIdDesc] = 1;
  end
  submit(1);
  if (next_late) `CKD_WAIT(mem.reads_in_flight(ReadIdDesc) > 0, "the second descriptor fetch")

  case (point)
    AbortAtFetch: wait_cycles($urandom_range(40, 0));
    AbortInPass1, AbortInPass2: begin
      `CKD_WAIT(mem.held_reads() > 0, "a held grid read")
      wait_cycles($urandom_range(60, 0));
    end
    AbortInWeights: begin
      logic [31:0] solves = 0;
      `CKD_WAIT(mem.grid_beats_requested >= 2 * pass && mem.reads_in_flight(ReadIdGrid
                ) == mem.held_reads(), "the end of pass 2")
      while (solves == 0 && cycle < budget) begin
        reg_read(counter_addr(UnitWgt), solves);
        wait_cycles(8);
      end
      wait_cycles($urandom_range(400, 0));
    end
    default: begin
      longint unsigned point_bytes = longint'($urandom_range(int'(total / 2), int'(total / 8)));
      `CKD_WAIT(mem.llr_bytes_written >= point_bytes && mem.reads_in_flight(ReadIdGrid) >= 2,
                "LLR writes with grid reads in flight")
      mem.hold_writes = 1;
      mem.hold_read_ids[ReadIdGrid] = 1;
      `CKD_WAIT(mem.writes_outstanding > 0, "an LLR write in flight")
      wait_cycles($urandom_range(40, 0));
    end
  endcase

  reg_write(RegAbort, 32'd0);
  abort_cycle = cycle;
  grid_reads = mem.reads_in_flight(ReadIdGrid);
  other_reads = mem.reads_in_flight(ReadIdDesc) + mem.reads_in_flight(ReadIdSeq);
  writes = mem.writes_outstanding;
  note($sformatf(
       "%s: %0d grid reads, %0d other reads and %0d writes in flight, %0d LLR bytes written",
       what,
       grid_reads,
       other_reads,
       writes,
       mem.llr_bytes_written
       ));
  if (grid_reads + other_reads == 0) fail($sformatf("%s: no read burst in flight", what));
  if (point == AbortInDetection && writes == 0)
    fail($sformatf("%s: no write burst in flight", what));
  if (mem.record_count != 0) fail($sformatf("%s: the job had finished before the abort", what));

  // the responses come back only after the abort, and no grid read or LLR write burst may
  // follow it
  wait_cycles($urandom_range(200, 0));
  mem.release_holds();
  `CKD_WAIT(mem.record_count >= 1, "the record of the aborted job")
  foreach (mem.grid_read_starts[i]) begin
    if (mem.grid_read_starts[i] > abort_cycle) begin
      fail($sformatf(
           "%s: a grid read presented %0d cycles after the abort write had its response",
           what,
           mem.grid_read_starts[i] - abort_cycle
           ));
      break;
    end
  end
  foreach (mem.llr_write_starts[i]) begin
    if (mem.llr_write_starts[i] > abort_cycle) begin
      fail($sformatf(
           "%s: an LLR write burst presented %0d cycles after the abort write had its response",
           what,
           mem.llr_write_starts[i] - abort_cycle
           ));
      break;
    end
  end

  collect_records(2, int'(budget));
  wait_idle(int'(budget));
  if (records.size() < 2) return;
  expect_record(0, first, 0, StatusAborted, 0);
  record_check::from_model(1, records[1], active_case.records[1], second, 1);
  check_llr_of(1, 1);
  check_record_order(2);
  if (pilots.delivered(0) > pilots.expected_count(0))
    fail($sformatf(
         "aborted job: %0d pilot transfers, more than %0d",
         pilots.delivered(
             0
         ),
         pilots.expected_count(
             0
         )
         ));
  if (pilots.delivered(1) != pilots.expected_count(1))
    fail($sformatf(
         "%s: next job has %0d pilot transfers, expected %0d",
         what,
         pilots.delivered(
             1
         ),
         pilots.expected_count(
             1
         )
         ));
  expect_clean_status(what);
  causes = causes_of(first, StatusAborted) | causes_of(second, active_case.records[1].status);
  check_irq_causes(causes);
  compare_with_solo($sformatf("next job after an %s", what), capture_output(1, records[1]), solo);
  note($sformatf("%s done, next job in %0d cycles", what, records[1].job_cycles));
endtask

task automatic test_abort_in_flight();
  bit ok;
  job_output_t solo;
  int points[$];
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs != 2 || active_case.records[0].status != StatusOk ||
      active_case.records[1].status != StatusOk) begin
    fail($sformatf("%s must hold two jobs that complete OK", case_folder));
    return;
  end
  if (pass_beats(0) < 2 || case_llr_bytes(0) < 8 * BeatBytes) begin
    fail($sformatf("%s: the first job is too small to abort in every phase", case_folder));
    return;
  end
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));

  run_solo(1, solo);

  // every phase once, in an order drawn from the seed
  for (int p = 0; p < NumAbortPoints; p++) points.push_back(p);
  points.shuffle();
  foreach (points[i]) run_abort_pair(abort_point_e'(points[i]), solo);
endtask

// a bus error on the sequence reads of the first DFT-s-OFDM job of the case
task automatic test_seq_read_error();
  bit ok;
  int target = -1;
  desc_t desc;
  longint unsigned symbols;
  bit seen[int];
  logic [31:0] causes = 0;
  prepare_case(case_folder, ok);
  if (!ok) return;
  for (int j = 0; j < active_case.jobs && target < 0; j++)
    if (case_desc(j).dfts && active_case.records[j].status == StatusOk) target = j;
  if (target < 0 || target == active_case.jobs - 1) begin
    fail($sformatf("%s needs a DFT-s-OFDM job followed by another job", case_folder));
    return;
  end
  desc = case_desc(target);
  foreach (pilots.expected[target][i]) seen[pilots.expected[target][i].symbol] = 1;
  symbols = longint'(seen.num());
  mem.inject_error(longint'(desc.seq_base),
                   longint'(desc.seq_base) + symbols * longint'(desc.seq_stride), 1, 0, RespSlvErr);
  start_case();
  collect_records(active_case.jobs, int'(budget));
  wait_idle(int'(budget));
  if (mem.seq_read_count == 0) fail("no sequence read was issued");
  if (mem.error_rules[0].count != 0) fail("the sequence read error was never returned");
  for (int j = 0; j < active_case.jobs && j < records.size(); j++) begin
    desc_t job_desc = case_desc(j);
    if (j == target) begin
      expect_record(j, job_desc, j, StatusBusError, 0);
      causes |= causes_of(job_desc, StatusBusError);
      continue;
    end
    record_check::from_model(j, records[j], active_case.records[j], job_desc, j);
    causes |= causes_of(job_desc, active_case.records[j].status);
    check_llr_of(j, j);
    if (pilots.delivered(j) != pilots.expected_count(j))
      fail($sformatf(
           "job %0d: %0d pilot transfers, expected %0d",
           j,
           pilots.delivered(
               j
           ),
           pilots.expected_count(
               j
           )
           ));
  end
  check_irq_causes(causes);
  check_record_order(active_case.jobs);
endtask

// an error response on one LLR write burst of a job in the middle of the case: the job
// still writes every LLR byte and completes as BUS_ERROR, and the other jobs match the model
task automatic test_llr_write_error();
  bit ok;
  int target = -1;
  logic [31:0] causes = 0;
  prepare_case(case_folder, ok);
  if (!ok) return;
  for (int j = 1; j < active_case.jobs - 1 && target < 0; j++)
    if (active_case.records[j].status == StatusOk && case_llr_bytes(j) > 0) target = j;
  if (target < 0) begin
    fail($sformatf("%s needs a job with LLRs between two other jobs", case_folder));
    return;
  end
  foreach (active_case.regions[r]) begin
    if (active_case.regions[r].job != target) continue;
    mem.inject_error(active_case.regions[r].base,
                     active_case.regions[r].base + active_case.regions[r].bytes, 1, 1, RespSlvErr);
  end
  start_case();
  collect_records(active_case.jobs, int'(budget));
  wait_idle(int'(budget));
  if (mem.error_rules[0].count != 0) fail("the LLR write error was never returned");
  for (int j = 0; j < active_case.jobs && j < records.size(); j++) begin
    desc_t job_desc = case_desc(j);
    if (j == target) begin
      expect_record(j, job_desc, j, StatusBusError, 0);
      causes |= causes_of(job_desc, StatusBusError);
    end else begin
      record_check::from_model(j, records[j], active_case.records[j], job_desc, j);
      causes |= causes_of(job_desc, active_case.records[j].status);
    end
    check_llr_of(j, j);
    if (pilots.delivered(j) != pilots.expected_count(j))
      fail($sformatf(
           "job %0d: %0d pilot transfers, expected %0d",
           j,
           pilots.delivered(
               j
           ),
           pilots.expected_count(
               j
           )
           ));
  end
  check_irq_causes(causes);
  check_record_order(active_case.jobs);
endtask
