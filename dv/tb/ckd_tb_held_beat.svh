// read beats held in the gather lane buffers of ckd_dma, included in tb_top after ckd_tb_abort.svh

localparam int HeldEstimation = 0;
localparam int HeldDetection = 1;
// a beat must wait at least this long behind a stalled consumer at the end of detection
localparam int HeldStallCycles = 64;

typedef struct {
  int key;
  longint unsigned low;
  longint unsigned high;
} held_row_t;

typedef enum int {
  HeldInPass1,
  HeldInPass2,
  HeldAtEstimationEnd,
  HeldInDetection,
  HeldAtDetectionEnd
} held_point_e;

localparam int NumHeldPoints = 5;

function automatic string held_point_name(held_point_e point);
  case (point)
    HeldInPass1: return "estimation pass 1";
    HeldInPass2: return "estimation pass 2";
    HeldAtEstimationEnd: return "the last estimation burst";
    HeldInDetection: return "detection";
    default: return "the last detection burst";
  endcase
endfunction

// monitor state; a key is twice the case job plus the phase
bit held_checks = 0;
int held_job_offset = 0;
held_row_t held_rows[$];
longint unsigned held_total[int];
longint unsigned held_requested[int];
longint unsigned held_delivered[int];
longint unsigned held_cover[int];
int held_run[int];
int held_longest[int];
bit held_window_done[int];
int held_burst_keys[$];
longint unsigned held_unmatched = 0;
longint unsigned held_gate_cycles = 0;
longint unsigned held_idle_cycles = 0;
longint unsigned held_stale_records = 0;
int held_records = 0;

// stimulus state
bit held_stimulus = 0;
bit held_end_holds = 0;
bit held_gaps = 0;
bit held_gap_on = 0;
int held_gap_left = 0;
int held_read_hold = 0;
bit held_started[int];
bit held_half_started[int];
int held_write_key = -1;
longint unsigned held_write_start = 0;
longint unsigned held_write_release = 0;

function automatic bit lanes_hold_beat();
  foreach (dut.u_dma.u_gather.u_lanes.stored_q[lane])
  if (dut.u_dma.u_gather.u_lanes.stored_q[lane] != 0) return 1;
  return 0;
endfunction

function automatic string lane_counts();
  return $sformatf("%p", dut.u_dma.u_gather.u_lanes.stored_q);
endfunction

// grid rows of every case job, split into DMRS rows, read twice, and data rows
function automatic bit held_setup();
  held_rows.delete();
  held_total.delete();
  for (int j = 0; j < active_case.jobs; j++) begin
    desc_t desc = case_desc(j);
    bit dmrs[int];
    int last = int'(desc.symbol_start) + int'(desc.symbol_count);
    foreach (pilots.expected[j][i]) dmrs[pilots.expected[j][i].symbol] = 1;
    if (int'(desc.cdm_no_data) < (desc.dmrs_type2 ? 3 : 2) || desc.dfts) begin
      fail($sformatf("case job %0d: the held-beat tests need CP-OFDM without data in DMRS", j));
      return 0;
    end
    held_total[2*j+HeldEstimation] = 0;
    held_total[2*j+HeldDetection]  = 0;
    for (int a = 0; a < int'(desc.num_antennas); a++) begin
      for (int l = int'(desc.symbol_start); l < last; l++) begin
        held_row_t row;
        longint unsigned beats;
        row.low = longint'(desc.grid_base[a]) + longint'(l) * longint'(desc.symbol_stride) +
            4 * SubcarriersPerPrb * longint'(desc.prb_start);
        row.high = row.low + 4 * SubcarriersPerPrb * longint'(desc.prb_count);
        row.key = 2 * j + (dmrs.exists(l) ? HeldEstimation : HeldDetection);
        beats = (row.high - 1) / BeatBytes - row.low / BeatBytes + 1;
        held_total[row.key] += dmrs.exists(l) ? 2 * beats : beats;
        held_rows.push_back(row);
      end
    end
  end
  return 1;
endfunction

// counts cleared between runs, with no grid read in flight
function automatic void held_reset(int offset);
  held_job_offset = offset;
  held_burst_keys.delete();
  held_unmatched = 0;
  held_records = 0;
  held_write_key = -1;
  held_write_release = 0;
  held_read_hold = 0;
  held_gap_on = 0;
  foreach (held_total[key]) begin
    held_requested[key] = 0;
    held_delivered[key] = 0;
    held_cover[key] = 0;
    held_run[key] = 0;
    held_longest[key] = 0;
    held_window_done[key] = 0;
    held_started[key] = 0;
    held_half_started[key] = 0;
  end
endfunction

function automatic int held_key_of(longint unsigned addr);
  foreach (held_rows[r])
  if (addr < held_rows[r].high && addr + BeatBytes > held_rows[r].low) return held_rows[r].key;
  return -1;
endfunction

function automatic void held_monitor();
  bit held = lanes_hold_beat();

  // grid bursts and their beats, which return in order on the grid ID
  if (axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == AxiIdWidth'(ReadIdGrid)) begin
    int key = held_key_of(longint'(axi_req.ar.addr));
    held_burst_keys.push_back(key);
    if (key >= 0) held_requested[key] += longint'(axi_req.ar.len) + 1;
    else held_unmatched++;
  end
  if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.id == AxiIdWidth'(ReadIdGrid) &&
      held_burst_keys.size() > 0) begin
    if (held_burst_keys[0] >= 0) held_delivered[held_burst_keys[0]]++;
    if (axi_rsp.r.last) void'(held_burst_keys.pop_front());
  end

  // a closed gate over a held beat
  if (held && !dut.clk_en[UnitDma]) begin
    if (held_gate_cycles == 0)
      fail($sformatf(
           "ckd_dma clock gate closed with read beats held in its lane buffers (%s)",
           lane_counts()
           ));
    held_gate_cycles++;
  end
  if (held && dut.u_dma.u_gather.idle_o) held_idle_cycles++;

  // cover: a beat held after the last grid burst of a job's phase was accepted
  foreach (held_total[key]) begin
    if (held_window_done[key] || held_total[key] == 0 || held_requested[key] < held_total[key])
      continue;
    if (held) begin
      held_cover[key]++;
      held_run[key]++;
      if (held_run[key] > held_longest[key]) held_longest[key] = held_run[key];
    end else begin
      held_run[key] = 0;
      if (held_delivered[key] >= held_total[key]) held_window_done[key] = 1;
    end
  end

  // once a job's record is written, no beat of it may stay behind for the next job
  if (mem.record_count < held_records) held_records = mem.record_count;
  if (mem.record_count > held_records) begin
    int job = held_records + held_job_offset;
    bit later = held_unmatched > 0;
    foreach (held_requested[key]) if (key / 2 > job && held_requested[key] > 0) later = 1;
    if (!later && held_burst_keys.size() == 0 && held) begin
      if (held_stale_records == 0)
        fail($sformatf(
             "read beats left in the lane buffers after the record of case job %0d (%s)",
             job,
             lane_counts()
             ));
      held_stale_records++;
    end
    held_records++;
  end
endfunction

// gaps in the grid read data, a hold at the end of each estimation pass, and the write
// channel closed from the last detection burst until well after its data arrived
function automatic void held_drive();
  if (held_gaps) begin
    if (held_gap_left > 0) held_gap_left--;
    else begin
      held_gap_on   = !held_gap_on;
      held_gap_left = held_gap_on ? $urandom_range(60, 4) : $urandom_range(80, 8);
    end
  end else held_gap_on = 0;

  if (held_end_holds) begin
    foreach (held_total[key]) begin
      if (held_total[key] == 0) continue;
      if (key % 2 == HeldEstimation && !held_half_started[key] &&
          held_requested[key] >= held_total[key] / 2) begin
        held_half_started[key] = 1;
        held_read_hold = $urandom_range(250, 60);
      end
      if (held_started[key] || held_requested[key] < held_total[key]) continue;
      held_started[key] = 1;
      if (key % 2 == HeldEstimation) held_read_hold = $urandom_range(250, 60);
      else begin
        held_read_hold = $urandom_range(150, 20);
        held_write_key = key;
        held_write_start = cycle;
        held_write_release = 0;
        mem.hold_write_channel = 1;
      end
    end
  end

  if (held_write_key >= 0) begin
    if (held_write_release == 0 && held_delivered[held_write_key] >= held_total[held_write_key])
      held_write_release = cycle + longint'($urandom_range(900, 400));
    if ((held_write_release != 0 && cycle >= held_write_release) ||
        cycle - held_write_start > 6000) begin
      mem.hold_write_channel = 0;
      held_write_key = -1;
    end
  end

  if (held_read_hold > 0) held_read_hold--;
  mem.hold_read_ids[ReadIdGrid] = held_gap_on || held_read_hold > 0;
endfunction

always @(posedge clk) begin
  if (held_checks && rst_n && checks_on) held_monitor();
  if (held_stimulus) held_drive();
end

function automatic void held_stop();
  held_stimulus = 0;
  held_gaps = 0;
  held_read_hold = 0;
  held_gap_on = 0;
  held_write_key = -1;
  mem.release_holds();
endfunction

function automatic void held_summary();
  for (int j = 0; j < active_case.jobs; j++) begin
    int est = 2 * j + HeldEstimation;
    int det = 2 * j + HeldDetection;
    note($sformatf(
         "case job %0d: grid beats %0d/%0d estimation, %0d/%0d detection requested, beat held %0d cycles (longest %0d) at the end of estimation and %0d (longest %0d) at the end of detection",
         j,
         held_requested[est],
         held_total[est],
         held_requested[det],
         held_total[det],
         held_cover[est],
         held_longest[est],
         held_cover[det],
         held_longest[det]
         ));
  end
  note($sformatf(
       "held beats: %0d cycles under a closed ckd_dma gate, %0d cycles with the gather idle, %0d records with beats left behind",
       held_gate_cycles,
       held_idle_cycles,
       held_stale_records
       ));
  if (held_unmatched > 0)
    fail($sformatf("%0d grid bursts outside the rows of the case jobs", held_unmatched));
endfunction

// both jobs of the case back to back, with a beat held at the end of each job's grid reads
task automatic test_held_beat_job_end();
  bit ok;
  longint unsigned gated_cycles;
  longint unsigned estimation_cover = 0;
  longint unsigned detection_cover = 0;
  int detection_longest = 0;
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs < 2) begin
    fail($sformatf("%s needs two jobs or more", case_folder));
    return;
  end
  foreach (active_case.records[j])
    if (active_case.records[j].status != StatusOk) begin
      fail($sformatf("%s: every job must complete OK", case_folder));
      return;
    end
  if (!held_setup()) return;
  held_reset(0);

  mem.valid_percent = 60;
  held_checks = 1;
  held_gaps = 1;
  held_end_holds = 1;
  held_stimulus = 1;
  start_case();
  collect_records(active_case.jobs, int'(budget));
  held_stop();
  finish_case(gated_cycles);
  held_summary();

  // every grid beat of the spec's count, and the scenario seen in both phases
  foreach (held_total[key]) begin
    if (held_delivered[key] != held_total[key])
      fail($sformatf(
           "case job %0d: %0d grid beats of %s returned, expected %0d",
           key / 2,
           held_delivered[key],
           key % 2 == HeldEstimation ? "estimation" : "detection",
           held_total[key]
           ));
    if (key % 2 == HeldEstimation) estimation_cover += held_cover[key];
    else begin
      detection_cover += held_cover[key];
      if (held_longest[key] > detection_longest) detection_longest = held_longest[key];
    end
  end
  if (estimation_cover == 0)
    fail("no read beat held in a lane after the last estimation burst of a job");
  if (detection_cover == 0)
    fail("no read beat held in a lane after the last detection burst of a job");
  if (detection_longest < HeldStallCycles)
    fail($sformatf(
         "a read beat waited at most %0d cycles behind the closed write channel, expected %0d",
         detection_longest,
         HeldStallCycles
         ));
endtask

// waits for a beat held in a lane with grid reads in flight, nudging the read data on
task automatic wait_held_beat(output bit held);
  held = 0;
  for (int attempt = 0; attempt < 40 && !held; attempt++) begin
    wait_cycles($urandom_range(60, 20));
    held = lanes_hold_beat() && mem.reads_in_flight(ReadIdGrid) > 0;
    if (!held) begin
      held_read_hold = 0;
      wait_cycles($urandom_range(12, 1));
      held_read_hold = 1_000_000;
    end
  end
endtask

// job 0 aborted with a beat held in a lane under read and write backpressure, then job 1
task automatic run_held_abort(held_point_e point, job_output_t solo);
  desc_t first = case_desc(0);
  desc_t second = case_desc(1);
  longint unsigned estimation = held_total[HeldEstimation];
  longint unsigned detection = held_total[HeldDetection];
  longint unsigned target;
  longint unsigned abort_cycle;
  logic [31:0] causes;
  int key;
  bit held;
  string what = $sformatf("abort at %s", held_point_name(point));

  restart_rings(0, 0, 1);
  held_reset(0);
  held_gaps = 1;
  held_stimulus = 1;
  case (point)
    HeldInPass1: target = longint'($urandom_range(int'(estimation / 2) - 1, 1));
    HeldInPass2: target = estimation / 2 + longint'($urandom_range(int'(estimation / 2) - 1, 1));
    HeldAtEstimationEnd: target = estimation;
    HeldInDetection: target = longint'($urandom_range(int'(detection) - 1, int'(detection / 8)));
    default: target = detection;
  endcase
  key = point < HeldInDetection ? HeldEstimation : HeldDetection;
  submit(2);

  `CKD_WAIT(held_requested[key] >= target, "the grid burst of the abort point")
  held_gaps = 0;
  held_read_hold = 1_000_000;
  mem.hold_write_channel = 1;
  wait_held_beat(held);
  if (!held) fail($sformatf("%s: no read beat held in a lane with grid reads in flight", what));
  note($sformatf(
       "%s: lanes %s, %0d of %0d beats requested, %0d grid reads in flight, %0d LLR bytes written",
       what,
       lane_counts(),
       held_requested[key],
       held_total[key],
       mem.reads_in_flight(ReadIdGrid),
       mem.llr_bytes_written
       ));

  reg_write(RegAbort, 32'd0);
  abort_cycle = cycle;
  if (mem.record_count != 0) fail($sformatf("%s: the job had finished before the abort", what));

  wait_cycles($urandom_range(200, 0));
  held_stop();
  `CKD_WAIT(mem.record_count >= 1, "the record of the aborted job")
  foreach (mem.grid_read_starts[i]) begin
    if (mem.grid_read_starts[i] > abort_cycle) begin
      fail($sformatf("%s: a grid read presented %0d cycles after the abort", what,
                     mem.grid_read_starts[i] - abort_cycle));
      break;
    end
  end
  foreach (mem.llr_write_starts[i]) begin
    if (mem.llr_write_starts[i] > abort_cycle) begin
      fail($sformatf("%s: an LLR write burst presented %0d cycles after the abort", what,
                     mem.llr_write_starts[i] - abort_cycle));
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
  if (held_delivered[2+HeldEstimation] != held_total[2+HeldEstimation] ||
      held_delivered[2+HeldDetection] != held_total[2+HeldDetection])
    fail($sformatf(
         "%s: next job read %0d and %0d grid beats, expected %0d and %0d",
         what,
         held_delivered[2+HeldEstimation],
         held_delivered[2+HeldDetection],
         held_total[2+HeldEstimation],
         held_total[2+HeldDetection]
         ));
  if (pilots.delivered(1) != pilots.expected_count(1))
    fail($sformatf(
         "%s: next job has %0d pilot transfers, expected %0d",
         what,
         pilots.delivered(1),
         pilots.expected_count(1)
         ));
  expect_clean_status(what);
  causes = causes_of(first, StatusAborted) | causes_of(second, active_case.records[1].status);
  check_irq_causes(causes);
  compare_with_solo($sformatf("next job after an %s", what), capture_output(1, records[1]), solo);
  note($sformatf("%s done, next job in %0d cycles", what, records[1].job_cycles));
endtask

task automatic test_held_beat_abort();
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
  if (!held_setup()) return;
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));
  mem.valid_percent = 60;
  held_checks = 1;

  held_reset(1);
  run_solo(1, solo);

  for (int p = 0; p < NumHeldPoints; p++) points.push_back(p);
  points.shuffle();
  foreach (points[i]) run_held_abort(held_point_e'(points[i]), solo);
  held_summary();
endtask
