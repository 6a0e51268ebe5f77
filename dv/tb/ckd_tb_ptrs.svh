// pt-rs tests on model cases, included in tb_top after ckd_tb_abort.svh

// DMRS symbols of a case job, from the model's pilot transfers
function automatic symbol_mask_t case_dmrs_symbols(int job);
  symbol_mask_t mask = '0;
  if (pilots.expected.exists(job))
    foreach (pilots.expected[job][i]) mask[pilots.expected[job][i].symbol] = 1;
  return mask;
endfunction

function automatic void expected_ptrs_reads(int job, ref longint unsigned beats[$]);
  if (active_case.records[job].status != StatusOk) return;
  ptrs_read_beats(case_desc(job), case_dmrs_symbols(job), beats);
endfunction

function automatic string beat_text(const ref longint unsigned beats[$], input int index);
  return index < beats.size() ? $sformatf("%h", beats[index] * BeatBytes) : "none";
endfunction

function automatic void compare_ptrs_reads(string what, const ref longint unsigned want[$],
                                           const ref longint unsigned got[$], input int first);
  int count = got.size() - first;
  if (count != want.size())
    fail($sformatf("%s: %0d PT-RS reads, expected %0d", what, count, want.size()));
  for (int i = 0; i < want.size() && i < count; i++) begin
    if (got[first+i] != want[i]) begin
      fail($sformatf(
           "%s: PT-RS read %0d at beat %s, expected %s",
           what,
           i,
           beat_text(got, first + i),
           beat_text(want, i)
           ));
      break;
    end
  end
endfunction

// the PT-RS reads of case jobs first to last, in order, as the memory model saw them
function automatic void check_ptrs_reads(string what, int first, int last);
  longint unsigned want[$];
  for (int j = first; j <= last; j++) expected_ptrs_reads(j, want);
  compare_ptrs_reads(what, want, mem.ptrs_read_beats, 0);
  if (want.size() > 0) note($sformatf("%s: %0d PT-RS reads in order", what, want.size()));
endfunction

// phase wrap of the CPE interpolation, from the model's CPE per port and PT-RS symbol
// (ptrs_cpe.txt, lines of job, port, symbol and CPE in signed 16 bits), where the file exists
// DMRS position that a symbol belongs to: its own, else the nearest, the earlier on a tie
function automatic int segment_of(symbol_mask_t dmrs, int symbol);
  /* verilator no_inline_task */
  int best = -1;
  int best_distance = 4 * SymbolsPerSlot;
  int position = -1;
  for (int l = 0; l < SymbolsPerSlot; l++) begin
    int width;
    int distance;
    if (!dmrs[l] || (l > 0 && dmrs[l-1])) continue;
    position++;
    width = l + 1 < SymbolsPerSlot && dmrs[l+1] ? 2 : 1;
    if (symbol >= l && symbol < l + width) return position;
    distance = 2 * symbol - (2 * l + width - 1);
    if (distance < 0) distance = -distance;
    if (distance < best_distance) begin
      best_distance = distance;
      best = position;
    end
  end
  return best;
endfunction

function automatic void sample_phase_wraps(string folder);
  int file;
  string line;
  // keyed by job and port, then by symbol
  int cpe[int][int];
  file = $fopen({folder, "/ptrs_cpe.txt"}, "r");
  if (file == 0) return;
  while ($fgets(
      line, file
  ) > 0) begin
    int job;
    int port;
    int symbol;
    int value;
    if (is_blank(line)) continue;
    if ($sscanf(line, "%d %d %d %d", job, port, symbol, value) != 4) begin
      fail($sformatf("%s/ptrs_cpe.txt unparsable: %s", folder, line));
      break;
    end
    cpe[job*MaxPtrsPorts+port][symbol] = value;
  end
  $fclose(file);

  // a data symbol between two reference points of its segment whose CPEs lie more than half
  // a turn apart takes the shorter way across the wrap
  foreach (cpe[key]) begin
    symbol_mask_t dmrs = case_dmrs_symbols(key / MaxPtrsPorts);
    int points[$];
    int values[$];
    for (int l = 0; l < SymbolsPerSlot; l++) begin
      if (dmrs[l]) begin
        points.push_back(l);
        values.push_back(0);
      end else if (cpe[key].exists(l)) begin
        points.push_back(l);
        values.push_back(cpe[key][l]);
      end
    end
    for (int i = 0; i + 1 < points.size(); i++) begin
      int difference = values[i+1] - values[i];
      bit wraps = difference > 32768 || difference < -32768;
      if (points[i+1] - points[i] < 2) continue;
      if (segment_of(dmrs, points[i]) != segment_of(dmrs, points[i+1])) continue;
      coverage.sample_phase_wrap(int'(wraps));
    end
  end
endfunction

// each case job alone, then every job in one run, which must match the solo runs
task automatic test_ptrs_order();
  bit ok;
  job_output_t solo[$];
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs < 2) begin
    fail($sformatf("%s needs two jobs or more", case_folder));
    return;
  end
  foreach (active_case.records[j]) begin
    if (active_case.records[j].status != StatusOk) begin
      fail($sformatf("%s: job %0d does not complete OK in the model", case_folder, j));
      return;
    end
  end
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));

  for (int j = 0; j < active_case.jobs; j++) begin
    job_output_t out;
    longint unsigned want[$];
    run_solo(j, out);
    solo.push_back(out);
    expected_ptrs_reads(j, want);
    compare_ptrs_reads($sformatf("solo run of job %0d", j), want, mem.ptrs_read_beats, 0);
  end

  restart_rings(0, 0, active_case.jobs - 1);
  submit(active_case.jobs);
  collect_records(active_case.jobs, int'(budget));
  wait_idle(int'(budget));
  if (records.size() < active_case.jobs) return;
  for (int j = 0; j < active_case.jobs; j++) begin
    string what = $sformatf("job %0d after %s", j, j == 0 ? "reset" : $sformatf(
                            "a job %s PT-RS", has_ptrs(case_desc(j - 1)) ? "with" : "without"));
    record_check::from_model(j, records[j], active_case.records[j], case_desc(j), j);
    check_llr_of(j, j);
    compare_with_solo(what, capture_output(j, records[j]), solo[j]);
    note($sformatf("%s: %s in %0d cycles", what, status_name(records[j].status),
                   records[j].job_cycles));
  end
  check_record_order(active_case.jobs);
  check_ptrs_reads("jobs in one run", 0, active_case.jobs - 1);
  check_pilots();
  expect_clean_status("jobs in one run");
endtask

typedef enum int {
  PtrsAbortInFetch,
  PtrsAbortInTransfer,
  PtrsReadError
} ptrs_abort_e;

localparam int NumPtrsAbortPoints = 3;

function automatic string ptrs_abort_name(ptrs_abort_e point);
  case (point)
    PtrsAbortInFetch: return "abort in a PT-RS fetch";
    PtrsAbortInTransfer: return "abort in a PT-RS transfer";
    default: return "PT-RS read error";
  endcase
endfunction

// job 0 of the case ends at the point, then job 1 must match the model and its solo run
task automatic run_ptrs_abort(ptrs_abort_e point, job_output_t solo);
  desc_t first = case_desc(0);
  desc_t second = case_desc(1);
  longint unsigned want_first[$];
  longint unsigned want_second[$];
  longint unsigned abort_cycle = 0;
  int first_status = point == PtrsReadError ? StatusBusError : StatusAborted;
  int taken;
  logic [31:0] causes;
  string what = ptrs_abort_name(point);

  expected_ptrs_reads(0, want_first);
  expected_ptrs_reads(1, want_second);
  restart_rings(0, 0, 1);

  case (point)
    PtrsAbortInFetch: begin
      // a read of a later symbol is held, so the fetch stays open across the abort
      mem.hold_ptrs_from = longint'($urandom_range(want_first.size() - 1, 0));
      submit(2);
      `CKD_WAIT(mem.held_reads() > 0 && mem.reads_in_flight(ReadIdPtrs) > 0, "a held PT-RS read")
      wait_cycles($urandom_range(60, 0));
      note($sformatf("%s: PT-RS reads held from read %0d", what, mem.hold_ptrs_from));
    end
    PtrsAbortInTransfer: begin
      // once the reads of a drawn PT-RS RE have returned and detection runs, write responses are
      // held, so the job cannot commit before the abort
      longint unsigned point_reads = longint'($urandom_range(want_first.size(), 1));
      submit(2);
      `CKD_WAIT(mem.ptrs_reads_done >= point_reads && mem.llr_bytes_written > 0,
                "PT-RS reads returned during detection")
      mem.hold_writes = 1;
      wait_cycles($urandom_range(30, 0));
      note($sformatf("%s: %0d of %0d PT-RS reads returned", what, mem.ptrs_reads_done,
                     want_first.size()));
    end
    default: begin
      mem.inject_read_error_on_id(ReadIdPtrs, 1, RespSlvErr);
      submit(2);
    end
  endcase

  if (point != PtrsReadError) begin
    if (mem.record_count != 0) fail($sformatf("%s: the job had finished before the abort", what));
    reg_write(RegAbort, 32'd0);
    abort_cycle = cycle;
    note($sformatf(
         "%s: %0d PT-RS reads, %0d grid reads and %0d writes in flight, %0d LLR bytes written",
         what,
         mem.reads_in_flight(ReadIdPtrs),
         mem.reads_in_flight(ReadIdGrid),
         mem.writes_outstanding,
         mem.llr_bytes_written
         ));
    if (point == PtrsAbortInFetch && mem.reads_in_flight(ReadIdPtrs) == 0)
      fail($sformatf("%s: no PT-RS read in flight", what));
    wait_cycles($urandom_range(200, 0));
    mem.release_holds();
  end

  `CKD_WAIT(mem.record_count >= 1, "the record of the first job")
  if (point != PtrsReadError) begin
    foreach (mem.grid_read_starts[i])
      if (mem.grid_read_starts[i] > abort_cycle) begin
        fail($sformatf("%s: a grid read presented after the abort", what));
        break;
      end
  end

  collect_records(2, int'(budget));
  wait_idle(int'(budget));
  if (records.size() < 2) return;
  expect_record(0, first, 0, first_status, 0);
  record_check::from_model(1, records[1], active_case.records[1], second, 1);
  check_llr_of(1, 1);
  check_record_order(2);
  if (point == PtrsReadError && mem.error_rules.size() > 0 && mem.error_rules[0].count != 0)
    fail($sformatf("%s: the error response was never returned", what));
  mem.error_rules.delete();

  // the first job's reads are a prefix of its own list, and the next job's reads follow them
  taken = mem.ptrs_read_beats.size() - want_second.size();
  if (taken < 0 || taken > want_first.size()) begin
    fail($sformatf(
         "%s: %0d PT-RS reads in all, with %0d for the next job and at most %0d for the first",
         what,
         mem.ptrs_read_beats.size(),
         want_second.size(),
         want_first.size()
         ));
  end else begin
    longint unsigned prefix[$];
    for (int i = 0; i < taken; i++) prefix.push_back(want_first[i]);
    for (int i = 0; i < taken && point != PtrsReadError; i++)
      if (mem.ptrs_read_starts[i] > abort_cycle) begin
        fail($sformatf("%s: PT-RS read %0d of the aborted job presented after the abort", what, i));
        break;
      end
    begin
      longint unsigned first_reads[$];
      for (int i = 0; i < taken; i++) first_reads.push_back(mem.ptrs_read_beats[i]);
      compare_ptrs_reads({what, ", first job"}, prefix, first_reads, 0);
    end
    compare_ptrs_reads({what, ", next job"}, want_second, mem.ptrs_read_beats, taken);
  end
  if (pilots.delivered(1) != pilots.expected_count(1))
    fail($sformatf("%s: next job has %0d pilot transfers, expected %0d", what, pilots.delivered(1),
                   pilots.expected_count(1)));
  expect_clean_status(what);
  causes = causes_of(first, first_status) | causes_of(second, active_case.records[1].status);
  check_irq_causes(causes);
  compare_with_solo($sformatf("next job after a %s", what), capture_output(1, records[1]), solo);
  note($sformatf("%s done, %0d PT-RS reads of the first job, next job in %0d cycles", what, taken,
                 records[1].job_cycles));
endtask

task automatic test_ptrs_abort();
  bit ok;
  job_output_t solo;
  longint unsigned want[$];
  int points[$];
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs != 2 || active_case.records[0].status != StatusOk ||
      active_case.records[1].status != StatusOk) begin
    fail($sformatf("%s must hold two jobs that complete OK", case_folder));
    return;
  end
  expected_ptrs_reads(0, want);
  if (want.size() < 2 || !has_ptrs(case_desc(1))) begin
    fail($sformatf("%s: both jobs need PT-RS, the first with two reads or more", case_folder));
    return;
  end
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));

  run_solo(1, solo);
  want.delete();
  expected_ptrs_reads(1, want);
  compare_ptrs_reads("solo run of job 1", want, mem.ptrs_read_beats, 0);

  for (int p = 0; p < NumPtrsAbortPoints; p++) points.push_back(p);
  points.shuffle();
  foreach (points[i]) run_ptrs_abort(ptrs_abort_e'(points[i]), solo);
endtask

// the case at a fixed read latency, without backpressure, for the cycle figure
localparam int RoundTrip = 64;

task automatic test_ptrs_round_trip();
  bit ok;
  longint unsigned gated_cycles;
  prepare_case(case_folder, ok);
  if (!ok) return;

  // data is offered one cycle after the latency has passed, so the first beat of a read on an
  // idle R channel is taken RoundTrip cycles after its address
  mem.latency_min   = RoundTrip - 1;
  mem.latency_max   = RoundTrip - 1;
  mem.ready_percent = 100;
  mem.valid_percent = 100;
  start_case();
  finish_case(gated_cycles);
  foreach (records[j])
    note($sformatf(
         "job %0d: %0d cycles at a read round trip of %0d cycles", j, records[j].job_cycles,
         RoundTrip));
  for (int id = 0; id < 2 ** AxiIdWidth; id++) begin
    if (mem.round_trip_count[id] == 0) continue;
    note($sformatf(
         "read ID %0d: %0d reads, round trip %0d to %0d cycles, mean %0.1f",
         id,
         mem.round_trip_count[id],
         mem.round_trip_min[id],
         mem.round_trip_max[id],
         real'(mem.round_trip_sum[id]) / real'(mem.round_trip_count[id])
         ));
    if (mem.round_trip_min[id] != RoundTrip)
      fail($sformatf(
           "read ID %0d: shortest round trip %0d cycles, not %0d", id, mem.round_trip_min[id],
           RoundTrip));
  end
endtask

// descriptor rules of the PT-RS fields, each at its limit and past it, with the code of the
// interface's validation table; jobs that must pass run on an all-zero grid and are checked for
// their status only
typedef struct {
  desc_t desc;
  int status;
  int error;
} ptrs_entry_t;

localparam longint unsigned SeqBase = GridBase + 64'h100_0000;

function automatic desc_t with_port(desc_t desc, int port, int layer, int freq_density,
                                    int time_density, int re_offset, int rb_offset);
  desc.ptrs_port[port].enable = 1;
  desc.ptrs_port[port].layer = 2'(layer);
  desc.ptrs_port[port].freq_density = 3'(freq_density);
  desc.ptrs_port[port].time_density = 3'(time_density);
  desc.ptrs_port[port].re_offset = 4'(re_offset);
  desc.ptrs_port[port].rb_offset = 3'(rb_offset);
  return desc;
endfunction

function automatic desc_t with_take(desc_t desc, int layer, int port);
  desc.ptrs_take[layer].take = 1;
  desc.ptrs_take[layer].port = ptrs_port_t'(port);
  return desc;
endfunction

function automatic desc_t dfts_desc(int groups, int samples, int time_density, int prbs);
  desc_t desc = valid_desc(0);
  desc.dfts = 1;
  desc.prb_count = prb_t'(prbs);
  desc.seq_base = SeqBase;
  desc.seq_stride = 32'(4 * 6 * prbs);
  desc.ptrs_dfts.enable = 1;
  desc.ptrs_dfts.groups = 4'(groups);
  desc.ptrs_dfts.samples = 4'(samples);
  desc.ptrs_dfts.time_density = 3'(time_density);
  desc.ptrs_nid = 16'd1001;
  return desc;
endfunction

// two layers of one stream on CDM groups 0 and 1, or of two streams
function automatic desc_t two_layers(bit two_streams);
  desc_t desc = valid_desc(0);
  desc.num_layers = 3'd2;
  desc.num_antennas = 3'd2;
  desc.layer[1] = desc.layer[0];
  desc.layer[1].cdm_group = 2'd1;
  desc.layer[1].delta = 3'd1;
  if (two_streams) begin
    desc.layer[1].stream = 2'd1;
    desc.llr_base[1] = LlrBase + LlrBytes;
  end
  return desc;
endfunction

task automatic test_ptrs_validation();
  ptrs_entry_t entries[$];
  ptrs_entry_t entry;
  desc_t base = valid_desc(0);
  desc_t desc;
  int count;
  int valid = 0;
  logic [31:0] causes = 0;

  // waveform
  entry.status = StatusInvalid;
  entry.error = ErrPtrsWaveform;
  entry.desc = with_port(base, 0, 0, 2, 1, 0, 0);
  entry.desc.ptrs_dfts.enable = 1;
  entries.push_back(entry);
  for (int p = 0; p < MaxPtrsPorts; p++) begin
    entry.desc = with_port(dfts_desc(2, 2, 1, 4), p, 0, 2, 1, 0, 0);
    entry.desc.ptrs_dfts.enable = 0;
    entries.push_back(entry);
  end
  entry.desc = with_take(dfts_desc(2, 2, 1, 4), 0, 0);
  entries.push_back(entry);
  entry.desc = with_port(dfts_desc(8, 2, 4, 1), 2, 3, 7, 0, 13, 7);
  entries.push_back(entry);

  // port layer and sharing
  entry.error = ErrPtrsPortLayer;
  entry.desc = with_port(base, 0, 1, 2, 1, 0, 0);
  entries.push_back(entry);
  entry.desc = with_port(two_layers(0), 3, 2, 2, 1, 0, 0);
  entries.push_back(entry);
  entry.error = ErrPtrsPortShared;
  entry.desc = with_port(with_port(two_layers(0), 0, 1, 2, 1, 1, 0), 1, 1, 4, 2, 3, 0);
  entries.push_back(entry);

  // densities
  entry.error = ErrPtrsFreqDensity;
  for (int i = 0; i < 6; i++) begin
    int values[6] = '{0, 1, 3, 5, 6, 7};
    entry.desc = with_port(base, 0, 0, values[i], 1, 0, 0);
    entries.push_back(entry);
  end
  entry.desc = with_port(base, 0, 0, 3, 3, 0, 7);
  entries.push_back(entry);
  entry.error = ErrPtrsTimeDensity;
  for (int i = 0; i < 5; i++) begin
    int values[5] = '{0, 3, 5, 6, 7};
    entry.desc = with_port(base, 0, 0, 2, values[i], 0, 0);
    entries.push_back(entry);
  end
  for (int i = 0; i < 4; i++) begin
    int values[4] = '{0, 3, 4, 7};
    entry.desc = dfts_desc(2, 2, values[i], 4);
    entries.push_back(entry);
  end
  entry.desc = dfts_desc(8, 2, 4, 1);
  entries.push_back(entry);

  // k_ref^RB below N_RB mod K, or below K where that is zero
  entry.error = ErrPtrsRbOffset;
  for (int i = 0; i < 5; i++) begin
    int prbs[5] = '{1, 2, 3, 4, 273};
    for (int k = 2; k <= 4; k += 2) begin
      int rest = prbs[i] % k;
      entry.desc = with_port(base, 0, 0, k, 1, 0, rest != 0 ? rest : k);
      entry.desc.prb_count = prb_t'(prbs[i]);
      entries.push_back(entry);
    end
  end
  entry.desc = with_port(base, 0, 0, 4, 1, 0, 7);
  entries.push_back(entry);

  // k_ref^RE on a DMRS subcarrier of the layer, within the PRB
  entry.error = ErrPtrsReOffset;
  for (int i = 0; i < 5; i++) begin
    int values[5] = '{1, 11, 12, 14, 15};
    entry.desc = with_port(base, 0, 0, 2, 1, values[i], 0);
    entries.push_back(entry);
  end
  for (int i = 0; i < 3; i++) begin
    int values[3] = '{0, 10, 13};
    entry.desc = with_port(two_layers(0), 0, 1, 2, 1, values[i], 0);
    entries.push_back(entry);
  end
  for (int i = 0; i < 5; i++) begin
    int values[5] = '{2, 3, 8, 12, 15};
    entry.desc = with_port(base, 0, 0, 2, 1, values[i], 0);
    entry.desc.dmrs_type2 = 1;
    entries.push_back(entry);
  end

  // subcarrier of two ports of one stream
  entry.error = ErrPtrsReShared;
  desc = two_layers(0);
  desc.layer[1].cdm_group = 2'd0;
  desc.layer[1].delta = 3'd0;
  desc.layer[1].wf_neg = 1;
  entry.desc = with_port(with_port(desc, 0, 0, 2, 1, 4, 0), 1, 1, 4, 2, 4, 1);
  entries.push_back(entry);

  // take
  entry.error = ErrPtrsTake;
  entry.desc = with_take(base, 0, 0);
  entries.push_back(entry);
  entry.desc = with_take(with_port(base, 0, 0, 2, 1, 0, 0), 0, 1);
  entries.push_back(entry);
  entry.desc = with_take(with_take(with_port(two_layers(1), 0, 0, 2, 1, 0, 0), 0, 0), 1, 0);
  entries.push_back(entry);
  entry.desc = with_take(with_port(with_port(two_layers(1), 0, 0, 2, 1, 0, 0), 2, 1, 2, 1, 1, 0),
                         0, 2);
  entries.push_back(entry);

  // DFT-s-OFDM group pattern and allocation
  entry.error = ErrPtrsPattern;
  for (int i = 0; i < 9; i++) begin
    int groups[9] = '{8, 3, 0, 2, 2, 15, 1, 8, 4};
    int samples[9] = '{2, 2, 0, 0, 3, 15, 4, 8, 1};
    entry.desc = dfts_desc(groups[i], samples[i], 1, 4);
    entries.push_back(entry);
  end
  entry.error = ErrPtrsAllocation;
  entry.desc = dfts_desc(4, 4, 1, 1);
  entries.push_back(entry);
  entry.desc = dfts_desc(8, 4, 2, 2);
  entries.push_back(entry);
  entry.desc = dfts_desc(8, 4, 1, 3);
  entries.push_back(entry);

  // at the limits
  entry.status = StatusOk;
  entry.error = 0;
  entry.desc = with_port(base, 0, 0, 4, 4, 10, 0);
  entries.push_back(entry);
  entry.desc = with_port(base, 0, 0, 2, 2, 0, 1);
  entries.push_back(entry);
  entry.desc = with_port(with_port(two_layers(1), 1, 1, 4, 1, 11, 3), 0, 0, 2, 4, 0, 1);
  entries.push_back(entry);
  entry.desc = with_take(with_take(with_port(two_layers(0), 3, 1, 2, 1, 1, 0), 0, 3), 1, 3);
  entries.push_back(entry);
  entry.desc = with_take(with_port(base, 0, 0, 2, 1, 0, 0), 2, 1);
  entries.push_back(entry);
  entry.desc = with_port(base, 0, 0, 2, 1, 11, 0);
  entry.desc.dmrs_type2 = 1;
  entry.desc.cdm_no_data = 2'd3;
  entry.desc.layer[0].cdm_group = 2'd2;
  entry.desc.layer[0].delta = 3'd4;
  entries.push_back(entry);
  entry.desc = base;
  entry.desc.ptrs_dfts = dfts_desc(8, 4, 2, 4).ptrs_dfts;
  entry.desc.ptrs_dfts.enable = 0;
  entry.desc.ptrs_port[1].layer = 2'd3;
  entry.desc.ptrs_port[1].freq_density = 3'd5;
  entries.push_back(entry);
  for (int i = 0; i < 5; i++) begin
    int groups[5] = '{2, 2, 4, 4, 8};
    int samples[5] = '{2, 4, 2, 4, 4};
    int prbs[5] = '{1, 1, 1, 2, 4};
    entry.desc = dfts_desc(groups[i], samples[i], 1 + i % 2, prbs[i]);
    entries.push_back(entry);
  end

  count = entries.size();
  setup_rings(DringBase, 7, CringBase, 7);
  mem.check_writes = 1;
  foreach (entries[j]) begin
    entries[j].desc.tag = 32'h5E00_0000 + 32'(j);
    entries[j].desc.slot_seq = 16'(j);
    entries[j].desc.irq = j % 4 == 0;
    put_desc(j, entries[j].desc);
    mem.job_may_touch[j] = entries[j].status == StatusOk;
    if (entries[j].status == StatusOk) begin
      region_t region;
      region.job = j;
      region.base = LlrBase;
      region.bytes = 2 * LlrBytes;
      region.stream = 0;
      mem.regions.push_back(region);
    end
    causes |= causes_of(entries[j].desc, entries[j].status);
  end
  reg_write(RegSlotReady, 32'(count));
  enable();
  submit(count);
  collect_records(count, int'(budget));
  foreach (entries[j]) expect_record(j, entries[j].desc, j, entries[j].status, entries[j].error);
  check_irq_causes(causes);
  wait_idle();
  foreach (entries[j]) valid += int'(entries[j].status == StatusOk);
  note($sformatf("%0d descriptors, %0d of them valid", count, valid));
endtask
