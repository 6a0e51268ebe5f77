// aborts swept over the whole run of a job and flushes between jobs of different sizes,
// included in tb_top after ckd_tb_abort.svh

typedef enum int {
  SweepFetch,
  SweepPass1,
  SweepPass1End,
  SweepPass2,
  SweepEstimationEnd,
  SweepWeights,
  SweepDetectionStart,
  SweepDetection,
  SweepDetectionEnd
} sweep_phase_e;

localparam int NumSweepPhases = 9;
localparam int DefaultSweepPoints = 28;
localparam int MinSweepAborts = 24;

// share of the points in each phase, in 1/28
localparam int SweepShare[NumSweepPhases] = '{2, 4, 3, 3, 3, 4, 2, 5, 2};

// cycles after the end of a phase that still count as its tail
localparam longint unsigned Pass1Tail = 64;
localparam longint unsigned EstimationTail = 96;
localparam longint unsigned DetectionLead = 16;
localparam longint unsigned DetectionHead = 64;
// the abort write takes a few cycles to land, so the last point keeps clear of the commit
localparam longint unsigned CommitGuard = 8;

// bus progress of a job, in cycles from its submit
typedef struct {
  longint unsigned fetch;
  longint unsigned first_grid_read;
  longint unsigned pass1_end;
  longint unsigned pass2_end;
  longint unsigned first_llr_write;
  longint unsigned last_llr_write;
  longint unsigned commit;
  longint unsigned record;
} sweep_timeline_t;

typedef struct {
  longint unsigned offset;
  sweep_phase_e phase;
} sweep_point_t;

function automatic string sweep_phase_name(sweep_phase_e phase);
  case (phase)
    SweepFetch: return "descriptor fetch";
    SweepPass1: return "pass 1";
    SweepPass1End: return "end of pass 1";
    SweepPass2: return "pass 2";
    SweepEstimationEnd: return "end of estimation";
    SweepWeights: return "weights";
    SweepDetectionStart: return "start of detection";
    SweepDetection: return "detection";
    default: return "end of detection";
  endcase
endfunction

// monitor of the AXI4 port; counts are cleared by sweep_watch_start
bit sweep_watching = 0;
longint unsigned sweep_origin = 0;
longint unsigned sweep_pass = 0;
longint unsigned sweep_grid_beats = 0;
longint unsigned sweep_llr_beats = 0;
longint unsigned sweep_last_response = 0;
longint unsigned sweep_first_record = 0;
sweep_timeline_t sweep_seen;
// grid beats and LLR write beats delivered by each cycle of the measured run
int sweep_grid_trace[$];
int sweep_llr_trace[$];

function automatic void sweep_watch_start(longint unsigned pass);
  sweep_origin = cycle;
  sweep_pass = pass;
  sweep_grid_beats = 0;
  sweep_llr_beats = 0;
  sweep_last_response = 0;
  sweep_first_record = 0;
  sweep_seen = '{default: 0};
  sweep_grid_trace.delete();
  sweep_llr_trace.delete();
  sweep_watching = 1;
endfunction

always @(posedge clk) begin
  if (sweep_watching && rst_n) begin
    longint unsigned now;
    now = cycle - sweep_origin;
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.id == AxiIdWidth'(ReadIdGrid)) begin
      sweep_grid_beats++;
      if (sweep_grid_beats == sweep_pass) sweep_seen.pass1_end = now;
      if (sweep_grid_beats == 2 * sweep_pass) sweep_seen.pass2_end = now;
    end
    if (axi_req.ar_valid && axi_req.ar.id == AxiIdWidth'(ReadIdDesc) && sweep_seen.fetch == 0)
      sweep_seen.fetch = now;
    if (axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id == AxiIdWidth'(ReadIdGrid) &&
        sweep_seen.first_grid_read == 0)
      sweep_seen.first_grid_read = now;
    if (axi_req.w_valid && axi_rsp.w_ready) sweep_llr_beats++;

    // the first record written ends the job's own part of the run
    if (sweep_first_record == 0) begin
      if (axi_rsp.b_valid && axi_req.b_ready) sweep_last_response = now;
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if (mem.in_cring(longint'(axi_req.aw.addr))) begin
          sweep_first_record = now;
          sweep_seen.commit  = sweep_last_response;
          sweep_seen.record  = now;
        end else begin
          if (sweep_seen.first_llr_write == 0) sweep_seen.first_llr_write = now;
          sweep_seen.last_llr_write = now;
        end
      end
    end
    sweep_grid_trace.push_back(int'(sweep_grid_beats));
    sweep_llr_trace.push_back(int'(sweep_llr_beats));
  end
end

function automatic void sweep_watch_stop();
  sweep_watching = 0;
endfunction

// the random stream of the memory model and the register driver restarts here, so every run
// of the job sees the bus timing of the measured run up to its abort
task automatic sweep_replay(int stream);
  @(posedge clk);
  void'($urandom(seed * 7919 + stream));
endtask

function automatic bit timeline_ok(sweep_timeline_t t);
  return t.fetch > 0 && t.first_grid_read > t.fetch && t.pass1_end > t.first_grid_read &&
      t.pass2_end > t.pass1_end && t.first_llr_write > t.pass2_end &&
      t.last_llr_write >= t.first_llr_write && t.commit > t.last_llr_write && t.record > t.commit;
endfunction

// points spread over each phase window, one per equal slice at a drawn cycle within it
function automatic void sweep_points(sweep_timeline_t t, int count, ref sweep_point_t points[$]);
  longint unsigned low[NumSweepPhases];
  longint unsigned high[NumSweepPhases];
  int share[NumSweepPhases];
  int given = 0;
  longint unsigned detection_start = t.first_llr_write > DetectionLead ?
      t.first_llr_write - DetectionLead : 0;

  // the job is queued once its descriptor fetch is issued, so no point lies before that
  low[SweepFetch] = t.fetch + 1;
  high[SweepFetch] = t.first_grid_read;
  low[SweepPass1] = t.first_grid_read;
  high[SweepPass1] = t.pass1_end;
  low[SweepPass1End] = t.pass1_end;
  high[SweepPass1End] = t.pass1_end + Pass1Tail;
  low[SweepPass2] = t.pass1_end + Pass1Tail;
  high[SweepPass2] = t.pass2_end;
  low[SweepEstimationEnd] = t.pass2_end;
  high[SweepEstimationEnd] = t.pass2_end + EstimationTail;
  low[SweepWeights] = t.pass2_end + EstimationTail;
  high[SweepWeights] = detection_start;
  low[SweepDetectionStart] = detection_start;
  high[SweepDetectionStart] = t.first_llr_write + DetectionHead;
  low[SweepDetection] = t.first_llr_write + DetectionHead;
  high[SweepDetection] = t.last_llr_write;
  low[SweepDetectionEnd] = t.last_llr_write;
  high[SweepDetectionEnd] = t.commit - CommitGuard;

  for (int p = 0; p < NumSweepPhases; p++) begin
    share[p] = count * SweepShare[p] / 28;
    if (share[p] == 0) share[p] = 1;
    given += share[p];
  end
  for (int p = 0; given < count; p = (p + 1) % NumSweepPhases) begin
    share[p]++;
    given++;
  end

  points.delete();
  for (int p = 0; p < NumSweepPhases; p++) begin
    longint unsigned width;
    if (high[p] <= low[p]) high[p] = low[p] + 1;
    width = (high[p] - low[p] + longint'(share[p]) - 1) / longint'(share[p]);
    for (int i = 0; i < share[p]; i++) begin
      sweep_point_t point;
      longint unsigned start = low[p] + longint'(i) * width;
      longint unsigned span = start + width > high[p] ? high[p] - start : width;
      if (start >= high[p]) break;
      point.offset = start + longint'($urandom_range(int'(span) - 1, 0));
      point.phase  = sweep_phase_e'(p);
      points.push_back(point);
    end
  end
endfunction

// the LLR image and record of one case job bit-exact with the model
function automatic void check_exact_of(string what, int job, int runtime_job);
  expect_record_t want = active_case.records[job];
  record_t got = runtime_job < records.size() ? records[runtime_job] : '0;
  int wrong = 0;
  if (runtime_job >= records.size()) return;
  foreach (expected_llr[i]) begin
    if (!in_regions_of(job, expected_llr[i].addr)) continue;
    for (int b = 0; b < BeatBytes; b++) begin
      logic [7:0] value;
      if (!expected_llr[i].mask[b]) continue;
      value = mem.image.read_byte(expected_llr[i].addr + longint'(b));
      if (value != expected_llr[i].data[8*b+:8] && wrong++ < 5)
        fail($sformatf(
             "%s: job %0d LLR byte %h (stream offset %0d) is %0d, model %0d",
             what,
             job,
             expected_llr[i].addr + longint'(b),
             stream_offset_of(
                 job, expected_llr[i].addr + longint'(b)
             ),
             $signed(
                 value
             ),
             $signed(
                 expected_llr[i].data[8*b+:8]
             )
             ));
    end
  end
  if (wrong > 0) fail($sformatf("%s: job %0d has %0d LLR bytes off the model", what, job, wrong));
  for (int l = 0; l < MaxLayers; l++) begin
    if (int'(got.report.layer[l].sinr) != want.sinr[l] ||
        int'(got.report.layer[l].rsrp) != want.rsrp[l] ||
        int'(got.report.layer[l].timing) != want.timing[l] ||
        int'(got.report.layer[l].cfo) != want.cfo[l])
      fail($sformatf(
           "%s: job %0d layer %0d reports sinr %0d rsrp %0d timing %0d cfo %0d, model %0d %0d %0d %0d",
           what,
           job,
           l,
           int'(got.report.layer[l].sinr),
           int'(got.report.layer[l].rsrp),
           int'(got.report.layer[l].timing),
           int'(got.report.layer[l].cfo),
           want.sinr[l],
           want.rsrp[l],
           want.timing[l],
           want.cfo[l]
           ));
  end
endfunction

function automatic string stream_offset_of(int job, longint unsigned addr);
  foreach (active_case.regions[r]) begin
    if (active_case.regions[r].job == job && addr >= active_case.regions[r].base &&
        addr < active_case.regions[r].base + active_case.regions[r].bytes)
      return $sformatf(
          "%0d:%0d", active_case.regions[r].stream, addr - active_case.regions[r].base
      );
  end
  return "none";
endfunction

// one case job's LLRs and pilots, as a model case checks them and bit-exact
function automatic void check_job_output(string what, int job, int runtime_job);
  check_llr_of(job, runtime_job);
  check_exact_of(what, job, runtime_job);
  if (pilots.delivered(job) != pilots.expected_count(job))
    fail($sformatf(
         "%s: job %0d has %0d pilot transfers, expected %0d",
         what,
         job,
         pilots.delivered(
             job
         ),
         pilots.expected_count(
             job
         )
         ));
endfunction

function automatic void check_sweep_job(string what, int job, int runtime_job);
  if (runtime_job >= records.size()) begin
    fail($sformatf("%s: no record for job %0d", what, job));
    return;
  end
  record_check::from_model(job, records[runtime_job], active_case.records[job], case_desc(job),
                           runtime_job);
  check_job_output(what, job, runtime_job);
endfunction

// the watchdog covers one run at a time
function automatic void sweep_arm(longint unsigned cycles);
  budget = cycle + cycles;
endfunction

// job 0 alone and then job 1, either queued behind it or submitted after its record
task automatic sweep_measure(bit queued, job_output_t solo, output sweep_timeline_t timeline);
  string what = queued ? "measured pair, next job queued" : "measured pair";
  restart_rings(0, 0, 1);
  sweep_replay(queued);
  sweep_watch_start(pass_beats(0));
  submit(queued ? 2 : 1);

  // no register access until the record, because each one draws from the random stream
  `CKD_WAIT(mem.record_count >= 1, "the record of job 0")
  collect_records(1, int'(budget));
  if (!queued) begin
    wait_idle(int'(budget));
    submit(1);
  end
  collect_records(2, int'(budget));
  wait_idle(int'(budget));
  sweep_watch_stop();
  timeline = sweep_seen;
  if (records.size() < 2) return;
  check_sweep_job(what, 0, 0);
  check_sweep_job(what, 1, 1);
  check_record_order(2);
  expect_clean_status(what);
  compare_with_solo(what, capture_output(1, records[1]), solo);
  note($sformatf(
       "%s: fetch %0d, first grid read %0d, pass 1 ends %0d, pass 2 ends %0d, LLR writes %0d to %0d, commit %0d, record %0d",
       what,
       timeline.fetch,
       timeline.first_grid_read,
       timeline.pass1_end,
       timeline.pass2_end,
       timeline.first_llr_write,
       timeline.last_llr_write,
       timeline.commit,
       timeline.record
       ));
  if (!timeline_ok(timeline))
    fail($sformatf("%s: the bus activity of job 0 does not show every phase", what));
endtask

// job 0 aborted at one point of the measured run, then job 1 against the model and its solo run
task automatic sweep_abort(bit queued, sweep_point_t point, int number, job_output_t solo,
                           const ref int grid_trace[$], const ref int llr_trace[$],
                           inout int aborted, inout int late, inout int replayed);
  desc_t first = case_desc(0);
  desc_t second = case_desc(1);
  longint unsigned abort_cycle;
  longint unsigned record_cycle;
  longint unsigned earliest;
  int grid_at;
  int llr_at;
  bit was_late;
  logic [31:0] status;
  logic [31:0] causes;
  string what = $sformatf(
      "point %0d (%s, cycle %0d)", number, sweep_phase_name(point.phase), point.offset
  );

  restart_rings(0, 0, 1);
  sweep_replay(queued);
  sweep_watch_start(pass_beats(0));
  submit(queued ? 2 : 1);
  while (cycle - sweep_origin < point.offset) @(posedge clk);
  #1;
  grid_at = int'(sweep_grid_beats);
  llr_at  = int'(sweep_llr_beats);
  reg_write(RegAbort, 32'd0);
  abort_cycle = cycle;

  // the trace index and the count read here may sit one cycle apart
  earliest = point.offset > 0 ? point.offset - 1 : 0;
  for (longint unsigned t = earliest; t <= point.offset + 1; t++) begin
    if (t < grid_trace.size() && grid_trace[t] == grid_at && llr_trace[t] == llr_at) begin
      replayed++;
      break;
    end
  end

  `CKD_WAIT(mem.record_count >= 1, "the record of job 0")
  if (sweep_first_record == 0) fail($sformatf("%s: the record write was not seen", what));
  record_cycle = sweep_first_record + sweep_origin;
  foreach (mem.grid_read_starts[i]) begin
    if (mem.grid_read_starts[i] > abort_cycle && mem.grid_read_starts[i] < record_cycle) begin
      fail($sformatf(
           "%s: a grid read presented %0d cycles after the abort",
           what,
           mem.grid_read_starts[i] - abort_cycle
           ));
      break;
    end
  end
  foreach (mem.llr_write_starts[i]) begin
    if (mem.llr_write_starts[i] > abort_cycle && mem.llr_write_starts[i] < record_cycle) begin
      fail($sformatf(
           "%s: an LLR write burst presented %0d cycles after the abort",
           what,
           mem.llr_write_starts[i] - abort_cycle
           ));
      break;
    end
  end

  collect_records(1, int'(budget));
  if (records.size() < 1) return;
  was_late = records[0].status == StatusOk;
  if (was_late) begin
    reg_read(RegStatus, status);
    if (!status[StatusAbortLateBit])
      fail($sformatf("%s: job 0 completed OK without STATUS.ABORT_LATE (STATUS %h)", what, status));
    reg_write(RegStatus, 32'(1 << StatusAbortLateBit));
    record_check::from_model(0, records[0], active_case.records[0], first, 0);
    late++;
  end else begin
    expect_record(0, first, 0, StatusAborted, 0);
    aborted++;
  end

  if (!queued) begin
    wait_idle(int'(budget));
    wait_cycles($urandom_range(300, 0));
    submit(1);
  end
  collect_records(2, int'(budget));
  wait_idle(int'(budget));
  sweep_watch_stop();
  if (records.size() < 2) return;
  check_sweep_job(what, 1, 1);
  check_record_order(2);
  expect_clean_status(what);
  causes = causes_of(first, was_late ? StatusOk : StatusAborted) |
      causes_of(second, active_case.records[1].status);
  check_irq_causes(causes);
  compare_with_solo(what, capture_output(1, records[1]), solo);
  note($sformatf(
       "%s: abort with %0d grid beats and %0d LLR beats in, job 0 %s, job 1 in %0d cycles",
       what,
       grid_at,
       llr_at,
       status_name(
           records[0].status
       ),
       records[1].job_cycles
       ));
endtask

task automatic test_abort_sweep(bit queued);
  bit ok;
  job_output_t solo;
  sweep_timeline_t timeline;
  sweep_point_t points[$];
  int grid_trace[$];
  int llr_trace[$];
  int count = DefaultSweepPoints;
  int aborted = 0;
  int late = 0;
  int replayed = 0;
  int phase_count[NumSweepPhases];
  longint unsigned run_cycles;

  void'($value$plusargs("POINTS=%d", count));
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs != 2 || active_case.records[0].status != StatusOk ||
      active_case.records[1].status != StatusOk) begin
    fail($sformatf("%s must hold two jobs that complete OK", case_folder));
    return;
  end
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));

  run_solo(1, solo);
  if (records.size() < 1) return;
  check_exact_of("solo run", 1, 0);
  sweep_measure(queued, solo, timeline);
  if (error_count > 0 || !timeline_ok(timeline)) return;
  grid_trace = sweep_grid_trace;
  llr_trace  = sweep_llr_trace;
  run_cycles = timeline.record + longint'(records[1].job_cycles);

  sweep_points(timeline, count, points);
  foreach (phase_count[p]) phase_count[p] = 0;
  foreach (points[i]) phase_count[points[i].phase]++;
  note($sformatf("%0d abort points, per phase %p", points.size(), phase_count));

  foreach (points[i]) begin
    sweep_arm(4 * run_cycles + 50_000);
    sweep_abort(queued, points[i], i, solo, grid_trace, llr_trace, aborted, late, replayed);
    if (error_count >= error_limit) break;
  end
  note($sformatf(
       "%0d points: %0d aborted, %0d late, %0d replayed the measured bus activity up to the abort",
       points.size(),
       aborted,
       late,
       replayed
       ));
  if (aborted < (count < MinSweepAborts ? count : MinSweepAborts))
    fail($sformatf("only %0d of %0d points aborted the job", aborted, points.size()));
endtask

// every job of the case back to back, queued so that each starts in the flush of the one
// before, then one at a time with the block idle in between; each job bit-exact with the model
task automatic test_flush_sweep();
  bit ok;
  int jobs;
  longint unsigned gated_cycles;
  prepare_case(case_folder, ok);
  if (!ok) return;
  jobs = active_case.jobs;
  for (int j = 0; j < jobs; j++) begin
    if (active_case.records[j].status != StatusOk) begin
      fail($sformatf("%s: job %0d does not complete OK in the model", case_folder, j));
      return;
    end
  end
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));

  for (int round = 0; round < 2; round++) begin
    string what = round == 0 ? "queued" : "one at a time";
    restart_rings(0, 0, jobs - 1);
    sweep_replay(round);
    if (round == 0) begin
      submit(jobs);
      collect_records(jobs, int'(budget));
    end else begin
      for (int j = 0; j < jobs; j++) begin
        submit(1);
        collect_records(j + 1, int'(budget));
        wait_idle(int'(budget));
        wait_cycles($urandom_range(500, 0));
      end
    end
    wait_idle(int'(budget));
    read_counters(gated_cycles);
    check_case_records();
    for (int j = 0; j < jobs && j < records.size(); j++) check_job_output(what, j, j);
    expect_clean_status(what);
    note($sformatf("%s: %0d jobs checked", what, jobs));
  end
endtask
