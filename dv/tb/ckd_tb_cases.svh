// model cases, included in tb_top

case_config active_case;
int unsigned max_job_cycles = 0;
llr_line_t expected_llr[$];

function automatic bit load_llr(string folder);
  int file;
  string line;
  int line_number = 0;
  string path = {folder, "/expect_llr.hex"};
  expected_llr.delete();
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    return 0;
  end
  while ($fgets(
      line, file
  ) > 0) begin
    llr_line_t entry;
    line_number++;
    if (is_blank(line)) continue;
    if ($sscanf(
            line, "%h %h %h", entry.addr, entry.mask, entry.data
        ) != 3 || entry.addr % BeatBytes != 0) begin
      fail($sformatf("%s:%0d unparsable: %s", path, line_number, line));
      $fclose(file);
      return 0;
    end
    expected_llr.push_back(entry);
  end
  $fclose(file);
  return 1;
endfunction

function automatic desc_t case_desc(int job);
  return mem.image.get_desc(active_case.dring_base, job % (2 ** active_case.dring_log2));
endfunction

task automatic prepare_case(string folder, output bit ok);

  ok = 0;
  if (folder == "") begin
    fail("no +CASE folder given");
    return;
  end
  active_case = new(folder);
  if (!active_case.load()) return;
  if (!mem.load_hex({folder, "/mem.hex"})) return;
  if (!load_llr(folder)) return;
  if (!pilots.load(folder)) return;
  if (active_case.jobs >= 2 ** active_case.dring_log2) begin
    fail($sformatf(
         "%0d jobs do not fit a ring of %0d", active_case.jobs, 2 ** active_case.dring_log2));
    return;
  end
  for (int j = 0; j < active_case.jobs; j++) pilots.load_sequences(j, case_desc(j), mem.image);
  sample_phase_wraps(folder);
  ok = 1;
endtask

// grid bytes of a job's PRB range and symbols, one window per antenna and symbol
function automatic void add_grid_windows(int job);
  desc_t desc = case_desc(job);
  longint unsigned first = 4 * SubcarriersPerPrb * longint'(desc.prb_start);
  longint unsigned bytes = 4 * SubcarriersPerPrb * longint'(desc.prb_count);
  int last = int'(desc.symbol_start) + int'(desc.symbol_count);
  for (int a = 0; a < int'(desc.num_antennas) && a < MaxAntennas; a++) begin
    for (int l = int'(desc.symbol_start); l < last; l++) begin
      longint unsigned low = longint'(desc.grid_base[a]) + longint'(l) * longint'(desc.symbol_stride)
          + first;
      mem.add_grid_window(job, low, low + bytes);
    end
  end
endfunction

task automatic start_case(bit submit_all = 1);

  mem.clear_tracking();
  foreach (active_case.regions[r]) mem.regions.push_back(active_case.regions[r]);
  mem.check_writes = 1;
  foreach (active_case.records[j])
    mem.job_may_touch[j] = active_case.records[j].status == StatusOk ||
        active_case.records[j].status == StatusBusError;

  // jobs overlap in the pipeline, so a case allows the windows of all its jobs
  foreach (active_case.records[j]) if (mem.job_may_touch[j]) add_grid_windows(j);
  mem.grid_windows_any_job = 1;
  mem.check_grid_reads = 1;
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              32'(active_case.coefs[i].value));
  setup_rings(active_case.dring_base, active_case.dring_log2, active_case.cring_base,
              active_case.cring_log2);
  reg_write(RegSlotReady, 32'(active_case.slot_ready));
  reg_write(RegCounterCtrl, 32'h1);
  enable();
  if (submit_all) submit(active_case.jobs);
endtask

task automatic check_case_records();
  logic [31:0] causes = 0;
  for (int j = 0; j < active_case.jobs && j < records.size(); j++) begin
    desc_t desc = get_desc(j % fw_dring_size);
    causes |= causes_of(desc, active_case.records[j].status);
    record_check::from_model(j, records[j], active_case.records[j], desc, j % fw_dring_size);
    if (max_job_cycles > 0 && records[j].job_cycles > max_job_cycles)
      fail($sformatf("job %0d took %0d cycles, above %0d", j, records[j].job_cycles, max_job_cycles
           ));
    note($sformatf(
         "job %0d: %s in %0d cycles", j, status_name(records[j].status), records[j].job_cycles));
  end
  check_irq_causes(causes);
  check_record_order(active_case.jobs);
endtask

// completions in queue order, as the memory model saw the records written
function automatic void check_record_order(int count);
  if (mem.record_order.size() != count)
    fail($sformatf("%0d records written, expected %0d", mem.record_order.size(), count));
  foreach (mem.record_order[i]) begin
    if (mem.record_order[i] != i % fw_dring_size) begin
      fail($sformatf(
           "record %0d written for ring index %0d, expected %0d: completions out of queue order",
           i,
           mem.record_order[i],
           i % fw_dring_size
           ));
      break;
    end
  end
endfunction

task automatic check_pilots();

  foreach (pilots.expected[job]) begin
    if (pilots.delivered(job) != pilots.expected_count(job))
      fail($sformatf(
           "job %0d: %0d pilot transfers, expected %0d",
           job,
           pilots.delivered(
               job
           ),
           pilots.expected_count(
               job
           )
           ));
  end
endtask

task automatic read_counters(output longint unsigned gated_cycles);

  logic [31:0] value;
  string line = "counters:";
  gated_cycles = 0;
  for (int u = 0; u < NumUnits; u++) begin
    reg_read(counter_addr(u), value);
    line = {line, $sformatf(" %0d", value)};
    if (u != int'(UnitCmd)) gated_cycles += longint'(value);
  end
  note(line);
endtask

// records and written LLR beats as the memory model holds them, for +DUMP=<file>
function automatic void dump_case();
  string path;
  int file;
  if (!$value$plusargs("DUMP=%s", path)) return;
  file = $fopen(path, "w");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  foreach (records[j]) $fdisplay(file, "record %0d %h", j, records[j]);
  foreach (mem.image.written_mask[key])
  $fdisplay(
      file, "llr %h %h %h", key * BeatBytes, mem.image.written_mask[key], mem.image.beats[key]
  );
  $fclose(file);
endfunction

// every beat of the memory model, for +IMAGE=<file>
function automatic void dump_image();
  string path;
  int file;
  if (!$value$plusargs("IMAGE=%s", path)) return;
  file = $fopen(path, "w");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  foreach (mem.image.beats[key]) $fdisplay(file, "%h %h", key * BeatBytes, mem.image.beats[key]);
  $fclose(file);
endfunction

task automatic finish_case(output longint unsigned gated_cycles);

  collect_records(active_case.jobs, int'(budget));
  wait_idle();
  read_counters(gated_cycles);
  check_case_records();
  mem.image.check_llr(expected_llr);
  check_pilots();
  dump_case();
  dump_image();
  check_read_stalls();
  check_ptrs_reads("case", 0, active_case.jobs - 1);
endtask

// a read burst is issued only with room for all of its data, so read data never waits long
localparam int ReadStallLimit = 64;

function automatic void check_read_stalls();
  note($sformatf(
       "longest read data stall: %0d cycles on descriptors, %0d on grid, %0d on sequences, %0d on PT-RS",
       mem.read_stall_max[ReadIdDesc],
       mem.read_stall_max[ReadIdGrid],
       mem.read_stall_max[ReadIdSeq],
       mem.read_stall_max[ReadIdPtrs]
       ));
  foreach (mem.read_stall_max[id]) begin
    if (mem.read_stall_max[id] > ReadStallLimit)
      fail($sformatf(
           "read data of ID %0d waited %0d cycles for RREADY, above %0d",
           id,
           mem.read_stall_max[id],
           ReadStallLimit
           ));
  end
endfunction

task automatic test_case();

  bit ok;
  longint unsigned gated_cycles;
  prepare_case(case_folder, ok);
  if (!ok) return;
  start_case();
  finish_case(gated_cycles);
endtask

// a coefficient write while the queue is empty, then the jobs that use it
task automatic test_coef_job();
  bit ok;
  longint unsigned gated_cycles;
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.coefs.size() == 0) begin
    fail($sformatf("%s has no coefficient lines", case_folder));
    return;
  end
  foreach (active_case.coefs[i])
    reg_write(coef_addr(
              active_case.coefs[i].bank, active_case.coefs[i].set, active_case.coefs[i].tap),
              ~32'(active_case.coefs[i].value));
  start_case();
  finish_case(gated_cycles);
endtask

// a reset in mid-traffic, then the same jobs must match their solo run
task automatic test_reset_solo();
  bit ok;
  longint unsigned gated_cycles;
  prepare_case(case_folder, ok);
  if (!ok) return;
  start_case();
  // the case issues only a few grid bursts, so the reset point is drawn in cycles after the first
  wait_grid_reads(1, 50000);
  wait_cycles($urandom_range(400, 0));
  note($sformatf("reset with %0d transactions outstanding", mem.outstanding()));
  apply_reset(3);
  wait_cycles(5);
  pilots.restart(0);
  start_case();
  finish_case(gated_cycles);
endtask

// light load against the full-band case, from the unit counters
task automatic test_light_load();
  bit ok;
  longint unsigned full_cycles;
  longint unsigned light_cycles;
  real ratio;
  prepare_case(case_folder, ok);
  if (!ok) return;
  start_case();
  finish_case(full_cycles);
  reg_write(RegCtrl, 32'h0);
  wait_idle();
  mem.image.beats.delete();
  prepare_case(case_folder2, ok);
  if (!ok) return;
  start_case();
  finish_case(light_cycles);
  if (full_cycles == 0) begin
    fail("no enabled unit-cycles in the full-band case");
    return;
  end
  ratio = real'(light_cycles) / real'(full_cycles);
  note($sformatf(
       "light load uses %0d of %0d enabled unit-cycles, ratio %0.4f",
       light_cycles,
       full_cycles,
       ratio
       ));
  if (ratio >= 0.15) fail($sformatf("light-load ratio %0.4f is not below 0.15", ratio));
endtask

task automatic wait_llr_written(longint unsigned bytes);
  longint unsigned start = cycle;
  while (mem.llr_bytes_written < bytes) begin
    @(posedge clk);
    if (cycle - start > budget) begin
      fail($sformatf("%0d of %0d LLR bytes written", mem.llr_bytes_written, bytes));
      return;
    end
  end
endtask

// aborts just before the commit of a job and at or after it
task automatic test_abort_commit();
  bit ok;
  longint unsigned total = 0;
  longint unsigned gated_cycles;
  logic [31:0] data;
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs != 1 || active_case.records[0].status != StatusOk) begin
    fail($sformatf("%s must hold exactly one job that completes OK", case_folder));
    return;
  end
  foreach (active_case.records[0].bytes[s]) total += active_case.records[0].bytes[s];

  // every LLR beat written but the last write response held, so the job has not committed
  start_case();
  wait_llr_written(total);
  mem.hold_writes = 1;
  wait_cycles(40);
  if (mem.outstanding() == 0) fail("no write response held back before the commit");
  reg_write(RegAbort, 32'd0);
  wait_cycles(20);
  mem.hold_writes = 0;
  collect_records(1);
  if (records.size() > 0 && records[0].status != StatusAborted)
    fail($sformatf("abort before the commit ended as %s", status_name(records[0].status)));
  reg_read(RegStatus, data);
  if (data[StatusAbortLateBit] || data[StatusAbortMissBit])
    fail($sformatf("abort before the commit set STATUS %h", data));
  reg_write(RegCtrl, 32'h0);
  wait_idle();

  // every write response back and the record held off, so the job has committed
  pilots.restart(0);
  start_case();
  wait_llr_written(total);
  mem.ready_percent = 0;
  while (mem.outstanding() != 0) @(posedge clk);
  wait_cycles(20);
  if (mem.record_count != 0) fail("the record was written while the write channel was closed");
  reg_write(RegAbort, 32'd0);
  reg_read(RegStatus, data);
  if (!data[StatusAbortLateBit] || data[StatusAbortMissBit])
    fail($sformatf("abort after the commit left STATUS %h", data));
  mem.ready_percent = 70;
  finish_case(gated_cycles);
endtask

// enable cleared while the first job runs: it finishes, the queue is dropped and refetched
task automatic test_disable_running();
  bit ok;
  longint unsigned gated_cycles;
  logic [31:0] data;
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs < 2 || active_case.records[0].status != StatusOk) begin
    fail($sformatf("%s needs two jobs or more, the first completing OK", case_folder));
    return;
  end
  start_case();
  wait_grid_reads(1, int'(budget));
  wait_cycles(100);
  reg_read(RegDringCons, data);
  if (int'(data) != active_case.jobs)
    fail($sformatf("DRING_CONS %0d before the disable, expected %0d", data, active_case.jobs));
  reg_write(RegCtrl, 32'h0);
  wait_idle(int'(budget));
  service();
  if (records.size() != 1)
    fail($sformatf("%0d records after the disable, expected 1", records.size()));
  reg_expect(RegDringCons, 32'd1, '1, "DRING_CONS rewound by the disable");
  reg_expect(RegCringProd, 32'd1, '1, "CRING_PROD after the disable");
  reg_write(RegCtrl, 32'h1);
  finish_case(gated_cycles);
endtask

// one job at a time, so that each job's cycles and unit counters stand alone
localparam longint unsigned PositionMargin = 64;
localparam int IdleWindow = 500;

function automatic void compare_position(string what, int job, longint unsigned own,
                                         longint unsigned first);
  if (own > first + PositionMargin || first > own + PositionMargin)
    fail($sformatf(
         "%s: %0d in job %0d and %0d in job 0, more than %0d apart",
         what,
         own,
         job,
         first,
         PositionMargin
         ));
endfunction

task automatic test_prb_position();
  bit ok;
  longint unsigned measures[$];
  logic [31:0] value;
  localparam int Measures = NumUnits + 2;
  prepare_case(case_folder, ok);
  if (!ok) return;
  if (active_case.jobs < 2) begin
    fail($sformatf("%s needs two jobs or more", case_folder));
    return;
  end

  // fixed latency and no backpressure, so the jobs differ only in what the block reads
  mem.latency_min   = 8;
  mem.latency_max   = 8;
  mem.ready_percent = 100;
  mem.valid_percent = 100;
  start_case(0);
  mem.grid_windows_any_job = 0;

  for (int j = 0; j < active_case.jobs; j++) begin
    longint unsigned counts[NumUnits];
    longint unsigned beats = mem.grid_beats_requested;
    longint unsigned selects;
    desc_t desc = case_desc(j);

    // no macro is selected while the block is idle
    wait_idle();
    wait_cycles(100);
    selects = sram_selects;
    wait_cycles(IdleWindow);
    if (sram_selects != selects)
      fail($sformatf(
           "%0d macro selects in %0d idle cycles before job %0d",
           sram_selects - selects,
           IdleWindow,
           j
           ));

    reg_write(RegCounterCtrl, 32'h1);
    selects = sram_selects;
    submit(1);
    collect_records(j + 1, int'(budget));
    wait_idle();
    wait_cycles(100);
    for (int u = 0; u < NumUnits; u++) begin
      reg_read(counter_addr(u), value);
      counts[u] = longint'(value);
    end
    measures.push_back(j < records.size() ? longint'(records[j].job_cycles) : 0);
    measures.push_back(sram_selects - selects);
    foreach (counts[u]) measures.push_back(counts[u]);
    note($sformatf(
         "job %0d at PRB %0d: %0d cycles, %0d grid beats, %0d macro selects, counters %p",
         j,
         desc.prb_start,
         measures[j*Measures],
         mem.grid_beats_requested - beats,
         measures[j*Measures+1],
         counts
         ));
  end

  // same work at every position
  for (int j = 1; j < active_case.jobs; j++) begin
    compare_position("job cycles", j, measures[j*Measures], measures[0]);
    compare_position("macro selects", j, measures[j*Measures+1], measures[1]);
    for (int u = 1; u < NumUnits; u++)
    compare_position($sformatf("enabled cycles of unit %0d", u), j, measures[j*Measures+2+u],
                     measures[2+u]);
  end

  check_case_records();
  mem.image.check_llr(expected_llr);
  check_pilots();
  dump_case();
endtask
