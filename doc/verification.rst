Verification
============

The block is checked against one transaction-level reference model, written
in NumPy from the specification without reference to the RTL. Its fixed-point
mode follows the numerics chapter bit for bit, and its double-precision mode
runs the same algorithm in floating point. At make time the model writes, for
every case in ``dv/tests/cases``, the memory image with descriptors and grid,
the expected LLR images, the expected completion records and the expected
pilot stream of ckd_dmrs. The top-level testbench runs the RTL on those images
and compares. Unit benches take their expected values from the model or from a
small independent Python reference of the numerics chapter, never from the
design. SymbiYosys proves at reduced sizes the ordering, ownership and
progress properties that simulation reaches least easily, and a table of
one-line RTL faults, each applied to a copy and run against its bench,
measures what the benches detect.

Plan
----

.. table:: Levels and make targets

   ==============  ====================================================  ==========================
   Level           What runs                                             Make target
   ==============  ====================================================  ==========================
   Model           pytest on ``dv/model/tests``                          ``make model-test``
   Unit benches    one Verilator bench per folder of ``dv/unit``         ``make unit-test``
   Top level       the directed tests and every model case               ``make tb-test``
   Abort sweep     the abort and flush sweeps at 120 points, seeds 1     ``make tb-abort-sweep``
                   to 8
   Initial values  every model case under two seeds of random initial    ``make tb-init``
                   values
   Accuracy        the use case 2 channels through the RTL, held to the  ``make accuracy-test``,
                   float model                                           ``make accuracy``,
                                                                         ``make llr-ratio``
   Coverage        the top-level tests on a coverage build               ``make coverage``
   Formal          SymbiYosys proofs on reduced configurations, and the  ``make formal-ci``,
                   top-level proof harness under Verilator               ``make formal``,
                                                                         ``make formal-sim``
   Mutants         one-line RTL faults, each run against its bench       ``make mutants``
   Netlist         synthesized netlists in the top-level testbench, and  ``make gate-sim``
                   a reset check from X under Icarus
   ==============  ====================================================  ==========================

``make test`` runs the model tests, every unit bench, ``tb-test``,
``tb-init``, ``accuracy-test``, ``coverage``, ``formal-ci``, ``formal-sim``
and ``mutants``. The full accuracy sweep, the LLR magnitude table, toggle
coverage, the proofs outside ``formal-ci`` and ``gate-sim`` run only when
named, and so does ``tb-abort-sweep``. Assertions are on in every simulation. A test fails when it crashes, times
out or prints no result line, and a missing case folder fails the run.

Reference model
~~~~~~~~~~~~~~~

``make model-test`` runs pytest on ``dv/model/tests``. The Gold sequence is
checked against py3gpp's pseudo-random sequence generator, including N_ID
65535 at slot 19 symbol 13 with λ = 1 and the largest CRB, and the DMRS
position table against the rules of TS 38.211 section 6.4.1.1.3. The tests
also cover the c_init corners, the descriptor and record offsets, every
validation code and the priority between codes, the shared operators, the LLR
gain mantissa and exponent at the edges of the numerics chapter, and the
transform decoder against ``numpy.fft``. The reciprocal is tested on every
input. ``test_recip_exact_at_powers_of_two`` requires recip(m) · 2^(−15−b) to
equal 2^−k for k = 0 to 23, and ``test_recip_error_bound`` holds every output
to 2^31/x within −4.5 and +1.5 LSB and a relative error below 7.1e-5.

``test_fixed_against_float`` holds the fixed-point model to the float model
on every SNR point of the four accuracy definitions with the limits of use case 2:
SINR within 0.5 dB, and LLR signs in agreement on at least 99.5 % of the bits
of every layer whose raw bit error rate in the float model is below 1 %.
``test_four_layer_points_below_the_ber_limit`` fails when a four-layer
definition puts fewer than four layers under that error rate.
``test_shared_cdm_group_with_timing_offset`` runs the DR-4 criterion (two
layers in one CDM group at a 1 µs timing offset keep their SINR within 1 dB of
the zero-offset case) in both modes, and
``test_double_symbol_cfo_against_sent_symbols`` the DR-13 check. The accuracy
checker itself must fail on images with flipped signs, missing bytes and a
wrong SINR (``test_flipped_signs_missing_bytes_and_sinr_fail``).

Top-level testbench
~~~~~~~~~~~~~~~~~~~

The testbench under ``dv/tb`` holds the block, an AXI memory model, a firmware
driver over AXI4-Lite, the LLR image and record checkers and a pilot monitor.
``dv/tb/run_tests.py`` runs the directed tests on their seeds (see `Directed
tests`_) and each model case as ``case_<name>`` on seed 1 (see `Model
cases`_). A test named in ``dv/tests/known_failing.txt`` with its reason is
reported as a known failure, and the list is empty.

The memory model holds a sparse image of 32-byte beats. Each channel has its
own random latency and backpressure, drawn from the test's seed. Reads of
different IDs may complete out of order, and error responses and responses
with nothing outstanding can be injected. A test can hold the read responses
of one ID, hold the grid bursts from a given beat count of the job on, hold
write responses, and close the write channel by holding AWREADY and WREADY
low (``hold_write_channel``), so that bursts are in flight when an abort
lands. A test fails on any of these:

* a write outside the running job's LLR regions and the completion ring
* an LLR byte written twice in a job
* a burst that crosses 4 KB, is not INCR or has a partial beat size
* a VALID dropped or a payload changed before its READY, or a VALID during
  reset
* more reads or writes outstanding than the interface chapter (AXI4 manager)
  allows
* any grid read of a job that must not touch memory
* read data that waits more than 64 cycles for RREADY (DR-10)
* a grid read beat outside every grid window of the case
* completion records written out of queue order
* a cycle watchdog with no progress

A grid window is taken per job, used antenna *a* and allocation symbol *l*,
from ``grid_base[a] + l * symbol_stride + 48 * prb_start`` over
``48 * prb_count`` bytes. A beat passes when it holds at least one byte of a
window, so the partial beats at either end are allowed. Jobs overlap in the
pipeline, so a model case allows the windows of all its jobs, and only
``prb_position`` holds each read to the running job's own windows.

LLR bytes must be within ±1 LSB of the model, record reports within ±1 LSB,
and status, error code, tag and byte counts exact. The image check fails on
any byte of the expected image that was never written and on any byte written
outside it. The pilot monitor compares every transfer of the ckd_dmrs pilot
stream with the model's stream of the same job (symbol, subcarrier, second
symbol, and the present and sign bits of every layer), and for a DFT-s-OFDM
job also the 16-bit complex value from the case's sequence image.
``ckd_tb_sram_probe`` binds a counter to the chip select of every single-port
macro model and to both ports of every register-file model.

The testbench starts from random initial state. A reset synchronizer that
starts from random state sees no reset edge, so the testbench runs a few
cycles, then asserts reset, and turns its checks and the RTL assertions on two
cycles into the reset. Verilator simulates two states, so an assertion on
unknown values cannot fire in it. ``make tb-init`` therefore runs every model
case twice on the ``tb-test`` build with ``+verilator+rand+reset+2`` under the
seeds 11 and 12 (``TB_INIT_SEEDS``), while the stimulus seed, and with it
every memory latency, stays the same. The build's ``--x-assign unique
--x-initial unique`` let the seed set every variable that the design leaves
uninitialized. Each run is held to the model, and the records with every LLR
beat (``+DUMP``) and the whole memory image (``+IMAGE``) of the two runs must
be byte-identical. The records include ``job_cycles``, so a job whose timing
depends on an initial value fails. The testbench prints one variable that it
leaves without an initial value, and a pair whose two runs print the same
value fails, so a seed that no longer reaches the initial values is caught.
The target gives three results per case, one for each run and one for the
comparison.

Unit benches
~~~~~~~~~~~~

Each bench builds under Verilator with assertions on and prints one result
line per seed. Every bench that holds state starts from random initial state
(``+verilator+rand+reset+2``). The regs bench checks the register header
against ``ckd_pkg`` and has no state. The benches of ckd_cmd, ckd_dma and the datapath
units drive random valid and ready on their streams and flush and reset the
unit in mid-traffic. Each bench that serves lanes runs jobs with fewer
antennas and layers than the maximum, so the lane assertions of `Low-power
rules`_ are exercised, and the ``idle_holds_no_work`` assertion of every unit
that has one is on. The checks of each bench are listed under `Unit bench
checks`_.

Formal proofs
~~~~~~~~~~~~~

Every property is an immediate assertion in a wrapper under ``dv/formal``.
Where it is a property of the RTL alone, the same property is a concurrent
assertion at the end of the RTL module and runs in every simulation (see
`Proof properties in simulation`_). A proof passes only when SymbiYosys
reports PASS. A proof that times out, runs out of memory or stops short of its
depth fails, and a bounded proof states its depth.

``make formal-ci`` runs the ``dmrs_jump``, ``dma``, ``cmd``, ``ls``,
``fint``, ``dmrs_gate`` and ``dma_grid`` proofs with their default tasks, and
the top-level tasks gate_inv and est_chain without the est_chain witness
covers. ``make formal`` runs the default tasks of every folder, which adds
gate_rest, est_order, the four witness covers, the gate proof and the
completion bound. The light job tasks, the ``phase`` task and est_lemmas run
only when named. Results are
given under `Proof results`_.

The top-level proofs run ckd_top as it is built, inside the harness of
`Top-level harness`_. Each clock gate becomes a clock enable of the flip-flops
and memory write ports behind it, so every model has one clock. Each model is
then reduced by cut points, and a proof on the reduced model holds for the
design while a counterexample may be spurious. Properties that span several
units are proven with lemmas that each unit proof establishes alone and the
top level assumes (`Unit lemmas`_).

Mutants
~~~~~~~

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to
a copy of the RTL and runs the bench named in its row. The table holds the
unit, control or datapath, the file and line, the operator, the old text, the
new text, the bench, an optional ``eqy`` proof column and an optional waiver.
The rows are deliberate test bugs, never a switch in the product.

``dv/mutants/draw.py`` draws lines with shuf, from a random source derived
from its seed. A candidate is a statement line of a unit's RTL outside the
port list and the assertions, and counts as control when it names a
handshake, state, counter, flag or address. The fault is the first operator
of the list below that applies to the line. Later draws only append rows, and
a row leaves the table only when its line is gone or it no longer builds.

======================  =================================================
Operator                Replacement
======================  =================================================
eq-ne, ne-eq            ``==`` and ``!=`` swapped
and-or, or-and          ``&&`` and ``||`` swapped
lt-le, gt-ge, ge-gt     ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
not-drop, inv-drop      a ``!`` or ``~`` removed
true-false, false-true  ``1'b1`` and ``1'b0`` swapped
add-sub, sub-add        binary ``+`` and ``-`` swapped
ashr-shr                ``>>>`` to ``>>``
xor-or                  ``^`` to ``|``
======================  =================================================

``dv/mutants/run.py`` copies ``rtl/`` for each row, replaces the old text
nearest the recorded line with the new text, and builds and runs the bench
with ``ROOT`` at the copy. A row is killed only when its bench fails and the
output holds the line of a failing check, a failing assertion or an expired
cycle watchdog, which is written to ``build/mutants/results.tsv``. A bench
that fails without such a line is ``no-check``, and a run past 900 s is
undecided. A row with ``eqy`` in its proof column whose bench passes is
compared by eqy with the unchanged module, read with read_slang with the
default parameters of the shipped build. Each partition is proved by SAT
induction, or by SymbiYosys with bitwuzla where SAT takes more than 10 s, and
a proof past 1,800 s is undecided. ``make mutants`` fails on any survivor
without a waiver and on any ``no-check``, undecided, gone or non-building row.
At most two rows may carry a waiver. ``MUTANT_JOBS`` sets the parallel jobs
(half the cores by default).

Coverage
~~~~~~~~

``make coverage`` builds the top-level testbench a second time with
``--coverage-line --coverage-user`` (and ``--coverage-toggle`` with
``COV_TOGGLE=1``), runs the tests of ``make tb-test`` on it with their seeds,
and merges the databases into ``build/cov/merged.dat``, with annotated sources
in ``build/cov/annotated``. ``dv/coverage_summary.py`` writes the table per
group to ``build/cov/summary.txt``. The functional figures come from the
database, because Verilator's ``get_coverage()`` returns zero.

The target fails if a test fails, if less than 90 % of the line or of the
branch points are hit in the RTL as a whole or in any of the groups ckd_cmd,
ckd_dma, ckd_dmrs, ckd_ls, ckd_fint, ckd_tint, ckd_cov, ckd_wgt, ckd_eq,
ckd_tdec, ckd_llr and the leaf library, if a group has no point, or if a
functional bin is not hit and not listed with its reason in
``dv/tb/coverage_waivers.txt``. A unit's group holds every file named after
it, and the leaf library the other ``ckd_`` files except ``ckd_top.sv``, which
is counted in the whole only. ``dv/tb/coverage.vlt`` keeps the testbench and
the macro models out of line and toggle coverage. Each figure is per module,
summed over instances. A line point is a block of statements and a branch
point one arm of an ``if`` or ``case``. Toggle coverage leaves out signals
wider than 256 bits and is reported, not checked. The unit benches are not in
the figures.

Exclusions are Verilator coverage pragmas, each with its reason in the
source:

* the layout functions of ``ckd_ram_sp`` and the table functions of
  ckd_cmd_decode, ckd_llr_report and ckd_sincos, which run only at
  elaboration
* two ``default`` arms of ckd_cmd_regs that follow a complete list of kinds
* the lower clamp of the timing report in ckd_llr, unreachable because the
  slope is at most 2^23 − 1.

The covergroups are in ``dv/tb/ckd_tb_coverage.sv``, and the response group in
the memory model. ``job_cg`` samples the descriptor of every OK record:
layers with antennas, streams, DMRS type, single or double symbol, mapping
type, the twelve columns of the position table, l0, waveform, DFT-s-OFDM size
by prime factors and the largest size, CDM groups without data, CDM-group
scrambling, PRB range and count, N_grid^start (0, inside, 2,199), slot number
(0, inside, 19), covariance group, FIR bank, allocation ends and packed rows.
``layer_cg`` samples each used layer (modulation per waveform and layer, CDM
group, w_f and w_t, n_SCID, c_init mode, N_ID 65535, stream). ``record_cg``
takes the status and the sixteen validation codes, ``ring_cg`` and
``cring_fill_cg`` the ring indices, wraps, sizes and fill states,
``status_cg`` and ``irq_cg`` every status bit, queue state and interrupt
cause, ``gates_cg`` the sets of open clock gates, ``cinit_cg`` the c_init
corner of the requirements, and ``response_cg`` every error and unexpected
response with SLVERR and DECERR. ``abort_cg`` samples each accepted abort on
the unit clock enables: no job, fetch or drain, estimation, solves without
ckd_llr, detection, and each of these with bursts in flight. A group that is
never sampled writes meaningless counts, so every group is sampled once at
time zero with values that fall in no bin. Crosses with excluded combinations
are written as one coverpoint over a combined value, because Verilator
ignores ``binsof``.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make gate-sim`` runs the synthesized netlists outside CI. The ASAP7 cell
models come from the ``verilog/stdcell`` folder of the flow platform and the
macro models from ``dv/macros``. A netlist that is missing, or older than one
of its RTL sources, fails the target, which never runs synthesis itself.
``GATE_PARTS`` selects one run per entry. ``top`` (the default) is the whole
ckd_top netlist, a unit (``cmd``) is that unit's netlist with the rest of
ckd_top in RTL, ``glue`` is the top's own logic (the reset synchronizer, the
clock gates and the response readies), and entries joined by ``-`` put those
netlists together.

Under Verilator a unit netlist replaces its RTL file, with dummy parameters
that take the overrides of the ckd_top instance, and a ckd_top netlist is
renamed and wrapped by ``dv/gate/ckd_top_netlist_wrap.sv``. Verilator runs a
flat view of the netlist, in which yosys has replaced every ASAP7 cell by the
function of its TT Liberty cell. Only the clock gate cell keeps its platform
model and the macros their ``dv/macros`` models. The platform cell models are
built from primitives with specify blocks, and under Verilator the ckd_cmd
netlist on them ran at about 90 cycles per second and did not finish the
first job in 6,000 cycles. ``dv/gate/ckd_gate_dma_gather.sv`` stands in for
the ckd_dma nets that the held-beat tests read by name, and reads as empty
lanes. ``GATE_SYNTH_DIR`` selects the synthesis folder that holds the
netlists. For Icarus, yosys (read_slang) writes the RTL part as plain Verilog
(``make gate-rtl``), one file per unit with every memory mapped to registers
and logic, and the target fails if any initial value remains. Each run makes
three checks:

* The model case ``one_prb`` (``dv/tests/cases/gate``: a one-PRB CP-OFDM
  QPSK job on two antennas and a one-PRB DFT-s-OFDM pi/2-BPSK job) runs in the
  top-level testbench under Verilator on the flat view and is held to the
  model's LLR image and records as in the RTL run (``gate-sim-<part>-tb``).
* Icarus runs the netlist on the platform cell models and on the flat view,
  each alone, on the same random inputs for 3,000 cycles with a reset pulse
  about every 1,000 cycles, and the two output traces must agree bit for bit
  (``gate-sim-<part>-views``, ``dv/gate/gate_views_tb.py``).
* ``dv/gate/gate_reset_tb.v`` starts the block from X under Icarus on the
  platform cell models (``gate-sim-<part>-reset``). Every flop, latch and
  macro output starts at X, and at least one control output must still be X
  4 cycles after power-on, so the check cannot pass on an initialised
  netlist. rst_ni is then held low for 8 cycles with the clock running. From
  the first cycle after its release, AWVALID, WVALID, BREADY, ARVALID and
  RREADY, the AXI4-Lite AWREADY, WREADY, BVALID, ARREADY and RVALID, and
  irq_o must be 0 or 1 at every falling edge for 2,000 cycles
  (``GATE_RESET_CYCLES``). In that first cycle a read of ID and a write of 5
  to IRQ_ENABLE start together. Both must return OKAY, ID must read the
  package's value and IRQ_ENABLE must read back 5.

Results are given under `Netlist runs`_.

Top-level tests
---------------

``make tb-test`` runs 129 tests: 30 runs of the directed tests, 36 runs of
the tests built on model cases and the 63 model cases. Seeds are those of
``dv/tb/run_tests.py``, and a test with several seeds runs as
``<test>.<seed>``.

Directed tests
~~~~~~~~~~~~~~

.. table:: Directed tests

   ========================  ======  ======================================================
   Test                      Seeds   Checks
   ========================  ======  ======================================================
   ``reset_access``          1, 2    AXI4-Lite access in the first cycle after reset (DR-5)
   ``reg_reset``             1       reset values
   ``reg_access``            1, 2    access types, SLVERR cases, indices zeroed by a ring
                                     register write (DR-12)
   ``invalid_desc``          1, 2    every validation code and the priority between codes,
                                     with no memory touched
   ``ring_wrap``             1, 2    ring wrap
   ``queue_full``            1       a full queue
   ``cring_full``            1       a full completion ring
   ``slot_ready``            1       SLOT_READY gating with serial-number wrap
   ``abort_queued``          1       an abort of a queued job (DR-7)
   ``abort_running``         1, 2    an abort of a running job (DR-7)
   ``abort_miss``            1       an abort of an index not in the queue (DR-7)
   ``abort_bus_error``       1       an abort swept against an injected read error, both
                                     outcomes and their order (DR-7)
   ``read_error``            1       a grid read error ends the job with BUS_ERROR
   ``fatal_fetch``           1, 2    a fatal descriptor fetch error and the rewind (DR-5,
                                     DR-12)
   ``fatal_record``          1       a fatal record write error (DR-5)
   ``fatal_fetch_race``      1, 2    a descriptor fetch error swept in single cycles across
                                     the record of the job ahead of it. Whether or not the
                                     record is written, DRING_CONS and CRING_PROD must agree
                                     with it and ``no_record_after_fatal`` must hold.
   ``disable``               1       CTRL.ENABLE cleared with jobs queued, rewind of
                                     DRING_CONS and re-enable (DR-12)
   ``unexpected``            1       an injected response with nothing outstanding (DR-5)
   ``reset_traffic``         1, 2    reset in mid-traffic with the memory model reset
                                     alongside (DR-5)
   ``coef_busy``             1       a coefficient write to the running job's bank
   ``gates_idle``            1       every gate but that of ckd_cmd closed within 64 cycles
                                     of the last write response
   ========================  ======  ======================================================

.. table:: Tests built on model cases

   ========================  ==========  ======================  ====================================================
   Test                      Seeds       Case                    Checks
   ========================  ==========  ======================  ====================================================
   ``reset_solo``            1           ``cp_qpsk_type_a``      a reset in mid-traffic, then a job that must match
                                                                 its solo run (DR-5)
   ``coef_job``              1           ``cp_qpsk_type_a``      a coefficient bank write with the queue empty, then
                                                                 a job that uses it (DR-1)
   ``light_load``            1           ``full_band_uc1``,      enabled unit-cycles of the use case 3 job against
                                         ``light_qpsk_24prb``    the use case 1 job, limit 15 %
   ``abort_commit``          1           ``cp_qpsk_type_a``      aborts with the last write response held, before
                                                                 the commit and after every response has returned
                                                                 (DR-7)
   ``disable_running``       1           ``back_to_back``        CTRL.ENABLE cleared with a job running, rewind and
                                                                 re-enable (DR-12)
   ``abort_in_flight``       1 to 4      ``abort_full_band``     use case 5, described below
   ``abort_in_flight_dfts``  1, 2        ``abort_dfts``          the same with a 30-PRB DFT-s-OFDM 64QAM job aborted
                                                                 in each phase and a two-layer type 2 job after it
   ``seq_read_error``        1           ``dfts_back_to_back``   an error on the sequence reads of the first
                                                                 DFT-s-OFDM job ends that job as BUS_ERROR, and
                                                                 every other job matches the model
   ``llr_write_error``       1, 2        ``back_to_back``        an error on one LLR write burst of the second job.
                                                                 That job still writes every LLR byte of the
                                                                 model's image and completes as BUS_ERROR with zero
                                                                 byte counts and reports, and every other job
                                                                 matches the model.
   ``prb_position``          1           ``prb_position_24``     the three jobs one at a time, with a fixed read
                                                                 latency of 8 cycles and no backpressure. Job
                                                                 cycles, the enabled cycles of every unit but
                                                                 ckd_cmd and the macro selects of the whole block
                                                                 must each agree with the first job within 64. Grid
                                                                 reads must lie inside the running job's windows,
                                                                 and no macro may be selected in the 500 idle
                                                                 cycles before each job.
   ``held_beat_job_end``     1, 2, 58    ``held_beat``           held read beats at the end of a job, described
                                                                 below
   ``held_beat_abort``       1, 2        ``held_beat``           held read beats under an abort, described below
   ``irq_wrap``              1, 2        ``irq_wrap_jobs``       rings of four entries that wrap with running jobs,
                                                                 register reads while jobs run and the interrupt
                                                                 mask, described below
   ``abort_sweep``           1 to 3      ``abort_sweep``         job 0 aborted at 28 points over its whole run, then
                                                                 job 1 against the model and its solo run, described
                                                                 below
   ``abort_sweep_queued``    1 to 3      ``abort_sweep``         the same with job 1 queued before the abort
   ``flush_sweep``           1 to 3      ``flush_sizes``         six jobs that differ in every field that sizes a
                                                                 pipeline, back to back and then one at a time with
                                                                 0 to 500 idle cycles between, each against the model
   ========================  ==========  ======================  ====================================================

In ``abort_in_flight`` the second job is first run alone from reset. The use
case 1 job is then aborted five times without a reset between, once in each
phase, in an order and at points drawn from the seed: while the next job's
descriptor fetch is held, in estimation pass 1 and pass 2 with grid bursts
held, in the weight solves, and in detection with grid reads and LLR writes
held. A read burst, and in detection a write burst, must be in flight when the
abort lands. The aborted job must complete ABORTED, no grid read or LLR write
burst may be presented after the abort write's response, and the write monitor
runs through the drain. The next job (two layers, type 2 double-symbol DMRS,
mapping type B, 16QAM) must match the model and, byte for byte, its solo run
(LLR image and record, except the ring index and ``job_cycles``).

``held_beat_job_end`` runs the two jobs of ``held_beat`` back to back. Grid
read data comes in bursts with random gaps at 60 % RVALID and is held for 60
to 250 cycles at the end of each estimation pass. The write channel is closed
from the last detection burst of each job until 400 to 900 cycles after its
data arrived. LLR images, records, pilots and record order are held to the
model, and each phase must return exactly the grid beats of its rows. A lane
monitor fails the test if the clock enable of ckd_dma is low while a gather
lane holds a read beat, or if a beat is left in a lane when a job's record is
written with no later grid read issued. The test also fails unless a lane
holds a beat after the last grid burst of a job's estimation and of its
detection has been accepted, and a beat waits 64 cycles behind the closed
write channel.

``held_beat_abort`` aborts job 0 once at each of five points (pass 1, pass 2,
the last estimation burst, mid-detection and the last detection burst) in an
order drawn from the seed. At each point grid read data is held and the write
channel closed, and the test fails unless a lane holds a beat with reads in
flight. The aborted job must complete ABORTED, no grid read or LLR burst may
follow the abort, and the write and lane monitors run. Job 1 must match the
model and, byte for byte, its solo run.

``abort_sweep`` first runs job 1 alone from reset, then job 0 alone, whose
bus activity gives its timeline: descriptor fetch, first grid read, the end of
each estimation pass (counted in grid beats), the first and last LLR burst and
the commit. The random streams of the memory model and the register driver are
reseeded before every run, so each aborted run replays that activity up to its
abort. One point is drawn in each equal slice of nine windows (2 in the
descriptor fetch, 4 in pass 1, 3 in the 64 cycles after it, 3 in pass 2, 3 in
the 96 cycles after estimation, 4 in the weights, 2 at the start of detection,
5 in detection and 2 from the last LLR burst to 8 cycles before the commit).
At each point job 0 must complete ABORTED, or OK with ABORT_LATE, and no grid
read or LLR burst may follow the abort. Job 1 follows after 0 to 300 idle
cycles and must match the model and its solo run byte for byte, with status
and interrupt causes clean. The test fails unless 24 points or more abort the
job. ``make tb-abort-sweep`` runs the three sweeps at 120 points (118 or 119
placed, because a short window cannot hold its full share) and seeds 1 to 8.

``irq_wrap`` runs the seven jobs of ``irq_wrap_jobs`` through descriptor and
completion rings of four entries each. Firmware refills the rings as records
arrive, so both wrap with jobs that write LLRs, and IRQ_ENABLE holds
SLOT_DONE only. A monitor fails the test if irq_o rises before a SLOT_DONE
record is written, and the test fails unless some poll sees a masked cause
set without SLOT_DONE. Every 10 to 150 cycles firmware reads IRQ_STATUS,
STATUS, CRING_PROD, DRING_CONS, ID, one unit counter and the ckd_cmd counter.
irq_o must follow IRQ_STATUS and IRQ_ENABLE, IRQ_STATUS keeps every bit it
has set, QUEUE, CRING_PROD and DRING_CONS stay within the jobs submitted and
not yet recorded, counters never fall, and no unit counter passes that of
ckd_cmd. STATUS.IDLE seen 64 cycles or more after a doorbell means every job
has its record. After the last record IRQ_STATUS must hold JOB_DONE,
SLOT_DONE and JOB_ERROR, and irq_o must follow four changes of IRQ_ENABLE and
IRQ_STATUS. Records, LLR images, pilots and record order are held to the
model.

An abort point in estimation is placed by counting grid beats, one pass being
every beat of the job's DMRS rows on every antenna. The count is exact only
when no two DMRS rows share a beat, which holds for the abort cases.

Model cases
~~~~~~~~~~~

Each case in ``dv/tests/cases`` runs as ``case_<name>`` with a cycle budget of
50,000 plus 150,000 per job, and ``case_full_band_uc1`` is also held to 90,000
cycles from the descriptor fetch. A case lists its jobs and can add sweeps,
which give a list of values for some fields and add one job for every
combination. It can also set the ring bases and sizes, the ``SLOT_READY`` value and one
FIR tap set per bank (``fir_taps``). A job can set every reserved descriptor
bit (``reserved_ones``) and its sequence base and stride, and a channel can add
one flat interferer (``interference_db``). With the default ring bases a case holds at most 255 jobs, and the
generator refuses a case whose rings overlap.

==============================  ==============================================================
Case                            Exercises
==============================  ==============================================================
``cp_qpsk_type_a``,             single-layer CP-OFDM, every modulation, mapping types A and
``cp_16qam_type_b``,            B, one to four positions
``cp_64qam_three_positions``,
``cp_256qam_four_positions``
``data_in_dmrs``                data on the CDM groups with data in DMRS symbols
``carrier_edges``               one PRB at either carrier edge with a nonzero N_grid^start
                                (DR-8)
``full_band_packed``            273 PRBs, packed rows, antenna bases at different offsets
                                modulo 32 (DR-9)
``full_band_uc1``               use case 1
``light_qpsk_24prb``            use case 3, the light job
``mixed_slot_16``               use case 4: 16 jobs mixing DMRS types, mapping type B,
                                double-symbol DMRS and DFT-s-OFDM with pi/2-BPSK, completions
                                in queue order
``abort_full_band``,            the job pairs of the two abort tests, run without an abort
``abort_dfts``
``held_beat``                   two CP-OFDM jobs on four antennas with antenna offsets of 0,
                                4, 12 and 28 and of 24, 8, 20 and 4 bytes at odd first PRBs:
                                16 PRBs with four 256QAM layers and mapping type A, then 11
                                PRBs with three layers in 256QAM and 64QAM and mapping type B
``timing_1us_256qam``           a 1 µs timing offset with 256QAM (DR-2)
``cdm_pairs_timing_1us``        layers sharing a CDM group at timing offsets of 0.9 to 1 µs of
                                either sign: type 1 with two and four layers, one pair with
                                unequal offsets, type 2, and double-symbol DMRS with four
                                layers in one group (DR-4)
``cfo_three_positions``         CFO with three DMRS positions (DR-3)
``double_symbol_cfo``           double-symbol DMRS with CFO (DR-13)
``type2_double_four_layers``    type 2 double-symbol DMRS with four layers under time covers
``cinit_corner``                slot 19, DMRS in symbol 13 (mapping type B at symbols 9 to
                                13), CDM-group scrambling with λ = 1 swapping n_SCID onto N_ID
                                = 65535, and λ = 2 with type 2 at the upper carrier edge with
                                N_grid^start = 2,199
``dmrs_table_type_a``,          one one-PRB QPSK job for every mapping type, single or double
``dmrs_table_type_b``           symbol, l0, additional position count and allocation, 384
                                jobs in all, with beat-aligned rows. The model decides which
                                complete as ``DMRS_CONFIG``.
``back_to_back``                back-to-back jobs of different kinds
``antennas_1_2_4``              1, 2 and 4 antennas
``three_layers``                three layers on three and on four antennas, one and two layers
                                on three antennas, in rings of 128 entries
``lanes_4x4_then_2x1``          a 4-antenna 4-layer job followed by a 2-antenna one-layer job
                                (DR-6)
``lanes_2x2``                   a 4-antenna 4-layer job, then 2 antennas with 2 layers in one
                                CDM group, 1 antenna with 1 layer, and 2 antennas with 2
                                layers in two groups and two streams, so lanes close and
                                reopen between jobs
``prb_position_24``             one 24-PRB job (four antennas, two 16QAM layers) at PRB 0, 124
                                and 249 of a 273-PRB carrier, with N_grid^start 249, 125 and
                                0, so the DMRS and the placed grid are the same and the model
                                gives the three jobs the same LLRs and reports
``zero_grid``                   an all-zero grid
``saturated_grid``              a saturated grid
``invalid_every_code``          one job per validation code
``large_rings``                 rings of 2^15 entries with bases above 4 GB, and slot sequence
                                numbers just below the 16-bit wrap
``stream_mapping``              streams whose layers are not adjacent or not ascending, four
                                layers on four streams with four modulations, three layers
                                with two on one stream, type 2 with data in DMRS symbols
``unused_fields``               every reserved descriptor bit set, unaligned bases on unused
                                antennas and streams, and invalid fields on layers above
                                num_layers, every job completing OK
``scale_load_corners``          dmrs_scale 0, 1, 8,192, 32,769, 40,000 and 65,535, and
                                diag_load from 0 to 2^32 − 1, so the loaded diagonal
                                saturates at 2^31 − 1
``cov_groups_multi``            covariance groups of 8 and 16 PRBs with a short last group,
                                and a 12-PRB group that crosses a 16-PRB carrier boundary
``short_allocations``           allocations of one, two and five symbols with two to four
                                layers and data in DMRS symbols, and a two-symbol DFT-s-OFDM
                                pi/2-BPSK job
``address_limits``              grid rows across 4 GB and near 2^48, LLR streams ending at or
                                starting just below 4 KB, 8 GB, 16 GB and 2^47, strides of
                                0x10004 and 0xFFFF_FFFC, and a sequence on the last word of a
                                beat above 4 GB
``dmrs_layer_sweep``            every DMRS type, single or double symbol, CDM groups without
                                data, two position counts and ten layer sets on four antennas,
                                120 jobs, the model deciding which complete as CDM_GROUP
``dfts_size_rest``              the 20 transform sizes that the other cases leave out, and 48
                                PRBs ending at PRB 273
``interference_irc``            an interferer 0 to 12 dB above a layer, on two to four
                                antennas, which only the interference rejection removes
``cfo_timing_extremes``         CFO up to ±3.5 kHz with four positions, timing offsets up to
                                3 µs (type 1) and 2 µs (type 2)
``fir_saturation``              a coefficient bank whose taps drive the FIR output into 16-bit
                                saturation
``irq_wrap_jobs``,              the jobs of ``irq_wrap``, ``abort_sweep`` and
``abort_sweep``,                ``flush_sweep``, run without an abort
``flush_sizes``
``dfts_bpsk_qpsk``              DFT-s-OFDM jobs in pi/2-BPSK and QPSK
``dfts_low_snr``                DFT-s-OFDM at low SNR, so that its LLRs are not clipped
``dfts_sizes``                  transforms of 12·N points for N = 1, 8, 9, 25, 18, 10, 15 and
                                60, with every modulation, mapping type B, l0 = 3, one to four
                                positions and 1, 2 and 4 antennas
``dfts_size_sweep``             four-symbol mapping type B allocations of 2, 3, 16, 27, 32,
                                36, 45, 64, 75, 81, 100, 125, 128, 135, 225, 243, 250 and 256
                                PRBs
``dfts_3240``                   a 270-PRB job, the 3,240-point transform
``dfts_double_symbol``          double-symbol DMRS with mapping type A and no or one
                                additional position, mapping type B with pi/2-BPSK, then a
                                CP-OFDM job
``dfts_back_to_back``           CP-OFDM and DFT-s-OFDM jobs in turn, among them one-PRB jobs
                                of both kinds and a 256QAM mapping type B job, so ckd_tdec is
                                gated and flushed between jobs of both kinds
==============================  ==============================================================

PT-RS tests
~~~~~~~~~~~

The PT-RS cases run like every model case, so the LLR images, records and
pilots of each job are held to the fixed-point model. The model inserts PT-RS
as TS 38.211 section 6.4.1.2 gives it for CP-OFDM, and a case channel can add
a common phase error per symbol and stream (``phase``: ``uniform`` within a
bound, or a ``drift`` per symbol). The testbench also holds every read on ID 3
to the list of PT-RS beats that it derives from the descriptor, in order.

==============================  ==============================================================
Case or test                    Exercises
==============================  ==============================================================
``ptrs_density``                K 2 and 4, L 1, 2 and 4, one to four ports on different
                                layers, with their k_ref^RE and k_ref^RB varied
``ptrs_streams``                two co-scheduled streams with a port each, whose PT-RS REs
                                stay data for the other stream, and two ports of different
                                streams on one subcarrier
``ptrs_dmrs``                   double-symbol DMRS, mapping types A and B, one to four DMRS
                                positions and data in DMRS symbols
``ptrs_prb_edges``              1, 2, 3 and 273 PRBs at both carrier edges with a nonzero
                                N_grid^start
``ptrs_drift``                  a linear phase drift with DMRS at 2, 5, 8, 11 and L = 2, at 2
                                and 11 with L = 4, with one position, and a drift that wraps
                                the interpolation (PR-1)
``ptrs_cpe_uniform``            a common phase error within 0.2 rad per symbol, two and four
                                layers
``ptrs_invalid``,               every PT-RS validation code at its limit and past it, each
``ptrs_pattern``                (N_group, N_samp) pair outside the group pattern table
``ptrs_uc6``                    use case 6, held to 90,000 cycles like use case 1 (PR-3)
``ptrs_validation``             the PT-RS rules at and past each limit from descriptors the
                                test builds, k_ref^RB at N_RB 1, 2, 3 and 273 with K 2 and 4
                                (PR-2), the cross-waveform fields (PR-4), with the record code
                                and no grid read for an invalid job
``ptrs_order``                  a PT-RS job after a job without PT-RS and the reverse, each
                                equal to its solo run
``ptrs_abort``                  an abort while PT-RS reads are held in flight, an abort during
                                detection after a drawn number of PT-RS reads, and a read error
                                on ID 3; the next job equals its solo run and the aborted job's
                                PT-RS reads are a prefix of its own list
``ptrs_round_trip``             use case 6 at a fixed read round trip of 64 cycles and full
                                bandwidth, reporting the job's cycles
==============================  ==============================================================

Unit bench checks
-----------------

``make unit-test`` runs every folder of ``dv/unit``, each with
``make -C dv/unit/<bench> test``.

==========  ============  ======================================================================
Bench       Seeds         Checks beyond the common ones
==========  ============  ======================================================================
``lib``     20261220      The cases of the leaf library chapter. The CORDIC case requires
                          ``busy_o`` to equal the inputs in flight. The reciprocal case runs
                          every input from 2^15 to 2^16 − 1 against ``leaf_ref``, which is
                          itself checked exact at 2^15 and within 4.5 LSB of 2^31/x. The
                          reciprocal and CORDIC cases (``cordic_folded16`` for the folded
                          CORDIC) flush at random, 1 cycle in 32 whether or not the enable is
                          high, resend what was in flight, and fail unless every depth saw a
                          flush.
``cmd``     1 to 4        Aborts of a running job one cycle before, in and after its commit
                          cycle, and in the same cycle as a read error. An abort of a job whose
                          own descriptor fetch is in flight sets no status bit, is recorded
                          ABORTED ahead of its validation error and never reaches the datapath.
                          A descriptor fetch error is placed on each of the eight beats in the
                          cycle in which ckd_dma takes a waiting fetch. Every gate but that of
                          ckd_cmd must close within 64 cycles of idle, and the clock enables of
                          ckd_wgt, ckd_tint and ckd_cov must be low from four cycles after the
                          last solve once those units report idle.
``decode``  1             4,000 vectors on the shipped configuration and 4,000 on a build with
                          MaxPrbs 100, whose vectors break the MaxPrbs rule with PRB ranges
                          inside the carrier. They must include segment ties, double symbol too
                          (DR-13).
``regs``    none          Every macro of ``sw/ckd_regs.h`` against ``ckd_pkg``.
``dma``     1 to 3        Packed grid rows at every antenna offset modulo 32 (DR-9). A monitor
                          fails if the gather or ckd_dma reports idle while a beat is in a lane
                          buffer or head, or while REs of an accepted command are owed. In "held
                          beat taken" one command of 2 to 8 PRBs runs under a stalled consumer,
                          so beats wait behind the lane heads for 20 to 60 cycles after every
                          burst has returned before they are taken. "Held beat aborted" does the
                          same and then aborts, which must drop the beats and end the drain, and
                          a clean job follows.
``dmrs``    1, 7          Pilots against py3gpp at the largest CRB (DR-8). In
                          ``dr10_largest_270prb`` and ``dr10_full_last_beat_240prb`` every fill
                          beat of a symbol is taken one cycle after the one before it, and every
                          value reaches its pilot (DR-10). The committed jump table must equal
                          the generator's output.
``ls``      1 to 3        Every output against the fixed-point model, 24 jobs per seed.
``cov``     1 to 4        Every output against the fixed-point model, 24 jobs per seed, and a
                          one-PRB build on seeds 1 and 2. The first job that does not follow a
                          reset is cut at each of the 6 depths of the reciprocal before its
                          recorded run.
``eq``      1 to 3        Every output against the fixed-point model, 8 jobs per seed.
``fint``    1 to 3        Every output against the fixed-point model, 16 jobs per seed. A
                          full-rate four-position job must end its last estimate within 48 cycles of
                          an ideal unit. Job 10 of each seed is flushed while the slope CORDIC
                          is busy. The unit must not be idle while the CORDIC is busy and must
                          be idle within 8 cycles after each job, and the slope CORDIC must
                          not be busy in the cycle after a flush.
``tint``    1 to 4        Every output against the fixed-point model, 24 jobs per seed. In half
                          of the flushed aborts the flush waits up to 40 cycles for the CFO
                          CORDIC to hold samples and then 0 to 3 more cycles. The first job
                          with two or more positions is cut at each of the 9 depths of the
                          CFO CORDIC before its recorded run.
``wgt``     1 to 5        Bit-exact against the fixed-point solve and within 2^-10 + 2^10 /
                          λmin(An) of a double-precision solve, 8 jobs per run. The first job of
                          seeds 1 to 3 has four layers and starts from random state, seed 4
                          starts a one-layer job from all ones and seed 5 a one-layer job from
                          random state. The first job of each run goes at full rate and fails if
                          two PRB transfers are more than 32 cycles apart (DR-14). Job 6 has one
                          PRB and one segment, so its tag waits alone for its responses. Job 7
                          is a DFT-s-OFDM job over 16 PRBs whose segment mean uses the
                          reciprocal of exactly 1.0, so a reciprocal that is not exact at 2^15
                          fails it (segment inverse bias 52728 instead of 52725). In "switch in
                          mid-solve" the 4x4 job before the third job (a one-layer DFT-s-OFDM
                          job) runs again and is flushed 0 to 31 cycles after its first PRB of
                          weights. The flush cycle already carries the new job, so no idle cycle
                          with the old layer enables lies between. ``pair_operand_held`` checks
                          the operands of the dropped layers, and the new job's weights must be
                          bit-exact with ``wgt_ref.py``. Jobs 2 and 6 of every run are cut by
                          a flush at each of the 6 reciprocal depths (LDL, output stage and,
                          in job 6, the segment mean) before the recorded run.
``llr``     1 to 3        Every LLR byte against its own reference of the LLR section of the
                          numerics chapter, 12 jobs per seed. The generator fails unless the
                          checked REs include a zero gain, a gain below 2^11, the largest SINR
                          and a gain mantissa that rounds to 4096. The stimulus holds a job
                          without data symbols, the most negative timing slope, and transfers
                          without data inside a symbol. Job 3 is cut at each of the 6 depths
                          of the report's reciprocal before its recorded run.
``tdec``    1, 2          All 53 sizes N = 2^a·3^b·5^c up to 273, bit for bit against the
                          fixed-point model and below −55 dB of error against ``numpy.fft`` (DR-15).
                          A second build at ``MaxPrbs`` 5, which leaves out stage slots 2 to 4,
                          runs the 5 sizes up to 5 PRBs.
==========  ============  ======================================================================

Low-power rules
---------------

The rules are those of the requirements (unused lanes hold their multiplier
operands, SRAM banks are selected only on access, unallocated PRBs cost no
cycles), the gating and light-load targets of use case 3, and the idle rule of
the architecture chapter.

======================  ====================================================  ======================
Rule                    Checks                                                Where
======================  ====================================================  ======================
Lanes hold operands     the lane assertions below; the narrow jobs of         unit benches,
                        ``antennas_1_2_4``, ``lanes_2x2``, ``three_layers``   ``tb-test``,
                        and ``lanes_4x4_then_2x1`` against the model (DR-6)   ``tb-init``
SRAM select on access   the select assertions of the RAM wrappers;            ``unit-test``,
                        ``prb_position``: no macro selected while idle, and   ``tb-test``
                        the same selects per job at every position
No unallocated PRBs     ``prb_position``; the grid windows of every model     ``tb-test``
                        case
Gating, light load      ``gates_idle`` (64 cycles), ``light_load`` (15 %),    ``tb-test``
                        and the assertions in ``ckd_top`` that no valid
                        reaches a gated unit (DR-1)
Idle means no work      ``idle_holds_no_work`` at the end of ckd_dma,         unit benches,
                        ckd_dma_gather, ckd_dmrs, ckd_ls, ckd_fint,           ``tb-test``,
                        ckd_tint, ckd_cov, ckd_wgt, ckd_eq, ckd_tdec and      ``tb-init``
                        ckd_llr, against the rule of the architecture
                        chapter (Clock gating and power); ``cordic_counted``
                        and ``cordic_in_step`` in ckd_tint_cfo; the lane
                        monitors of the dma bench and the held-beat tests
======================  ====================================================  ======================

The lane assertions compare each operand register with its value one cycle
before, in every cycle after one in which its lane was disabled. Where one
multiplier serves several lanes in turn, the rule is read as "the multiplier
is never loaded with a disabled lane's values". ckd_tdec serves the one layer
of a DFT-s-OFDM job and has no lanes.

==========  ==================================================================
Unit        Assertions and the operands they check
==========  ==================================================================
ckd_dmrs    ``g_held`` in ckd_dmrs_cinit and ckd_dmrs_gold, the operands of an
            unused lane
ckd_ls      ``g_slope_held``, the slope of a disabled layer; ``g_held`` in
            ckd_ls_rotate, the ramp phase and rotator operands of a slot
            without used layers and each unused antenna rotator
ckd_fint    ``window_held`` in ckd_fint_filter, every FIR window cell of a
            disabled lane; ``filtered_held`` in ckd_fint_filter, the filtered
            estimate of a disabled layer; ``factor_held`` in ckd_fint_ramp,
            both ramp factors of a disabled layer
ckd_tint    ``operands_held``, the antenna slots of the correlation and power
            multipliers, loaded only from enabled lanes
ckd_cov     ``g_held`` in ckd_cov_resid, the residual pipeline of a disabled
            antenna, the layer 0 products of a disabled lane and the pilot
            terms of the other disabled lanes; ``g_held`` and ``g_pair_held``,
            the squares and pair products of a disabled antenna
ckd_wgt     ``layer_multiplier_held`` and ``lane_operand_held`` in
            ckd_wgt_build (the operand of a disabled lane keeps its value or is
            cleared, and never takes that lane's channel value);
            ``enabled_layer_multiplied``, ``enabled_layer_paired`` and
            ``pair_operand_held`` in ckd_wgt_subst; ``enabled_layer_reciprocal``
            and ``enabled_layer_multiplied`` in ckd_wgt_out;
            ``unused_antenna_not_issued`` in ckd_wgt_ldl
ckd_eq      ``disabled_antenna_held``, ``disabled_antenna_layer_held`` and
            ``disabled_layer_held``, the grid sample and its sums, the weight
            operands and products, and the bias and derotation operands
ckd_llr     ``g_held``, the input registers and demapper operands and products
            of a disabled layer
==========  ==================================================================

The assertions that a disabled lane adds zero (DR-6) are
``disabled_lane_zero`` (ckd_cov, ckd_fint_filter, ckd_fint_resid, ckd_fint_slope,
ckd_ls, ckd_tint), ``disabled_term_zero`` (ckd_cov_resid),
``disabled_layer_zero`` (ckd_eq, ckd_llr, ckd_tint_cfo) and
``disabled_antenna_zero`` (ckd_eq_layer).

The SRAM rule is checked inside the wrappers by ``macro_selected_on_access``
in ckd_ram_sp and by ``write_selected_on_access`` and
``read_selected_on_access`` in ckd_ram_1r1w. In every cycle they compare the
row enables of a macro array with the address range of each row, so a row is
enabled exactly when its port accesses one of its addresses. They run in the
leaf-library bench, whose RAM cases tile up to nine macro rows, and in every
bench and test that holds a macro array. In ``prb_position`` every job makes
48,560 macro selects (``make tb-test``). One cycle per unallocated PRB would
put 249 cycles between the lower and the upper edge. The positions fall
differently on beats and 4 KB pages, so the gather can split their rows into
different bursts, although each reads 2,336 grid beats.

Accuracy
--------

The channels of ``dv/tests/cases/accuracy`` run at the top level as model
cases. The four definitions of the RTL sweeps are on four antennas with a
four-tap delay line over 160 ns, timing offsets up to 500 ns and frequency
offsets up to 400 Hz per layer.

===========================================  ==================================
Definition                                   Layers
===========================================  ==================================
``two_layers``                               two 16QAM layers in one CDM group
``four_layers``                              four 64QAM layers in two groups
``four_layers_qpsk``, ``four_layers_16qam``  the same four layers and channel
                                             with QPSK and 16QAM
``two_layers_shared_group_1us``              the DR-4 channel, run by the model
                                             tests only
===========================================  ==================================

The QPSK and 16QAM definitions put four-layer bits under the sign limit,
which ``test_four_layer_points_below_the_ber_limit`` requires of each.

``dv/model/gen_accuracy.py`` writes each SNR point as a case and adds the
float model's LLRs, SINR report and sent bits. The testbench runs the case
with ``+DUMP=<file>``, and ``dv/model/check_accuracy.py`` holds the dump to
the float model. Where the float model's raw bit error rate of a layer is
below 1 %, the sign of the RTL's LLR must agree with the float model's on at
least 99.5 % of the layer's bits, an LLR of zero counting as positive. The
SINR in the record of each layer must be within 0.5 dB of the float model's.
The checker fails when no layer of a four-layer job is below 1 %, and the
testbench's own checks against the fixed-point model apply as well.

==================  ==================================================  ======================
Target              SNR points                                          Size
==================  ==================================================  ======================
``accuracy-test``   0, 10, 20 and 30 dB for ``two_layers`` and          24 PRBs, one channel
                    ``four_layers``, 10, 20 and 30 dB for               draw, 13 cases
                    ``four_layers_qpsk``, 20 and 30 dB for
                    ``four_layers_16qam``
``accuracy``        0 to 30 dB in steps of 2 dB, all four definitions   96 PRBs, three channel
                                                                        draws, 192 cases
``llr-ratio``       0, 10 and 20 dB, the two-layer channel with QPSK,   24 PRBs, one channel
                    16QAM, 64QAM and 256QAM                             draw
==================  ==================================================  ======================

The LLR magnitude ratio is the sum of the RTL's LLR magnitudes over that of
the float model, over both layers and the bits whose float LLR lies inside
±127, because the float model does not clamp. At 20 dB every QPSK LLR of the
float model lies beyond the 8-bit range.

.. table:: RTL LLR magnitude over the float model's, with the LLRs counted (``make llr-ratio``)

   ==========  ==============  ==============  ================
   Modulation  0 dB            10 dB           20 dB
   ==========  ==============  ==============  ================
   QPSK        1.000 (13,824)  1.000 (903)     none inside ±127
   16QAM       1.000 (27,645)  1.000 (19,741)  0.996 (426)
   64QAM       0.998 (41,472)  0.999 (35,666)  0.999 (14,985)
   256QAM      0.989 (55,296)  1.002 (47,033)  0.998 (27,533)
   ==========  ==============  ==============  ================

Proofs
------

Proof results
~~~~~~~~~~~~~

``dmrs_jump`` proves that jump-ahead equals serial stepping for any x2 state
and start offsets below 64, and that stage 0 of both matrix tables is one step
and stage k+1 is stage k applied twice, on the 31 unit vectors, which cover
every state because the map is linear. ``dma`` proves on ckd_dma_read (IdWidth
2, MaxReads 4, two antennas) one response per read burst and ID, unexpected
responses flagged, every beat delivered to its client in the cycle after the
bus, an error on grid or sequence data reported once, at most MaxReads
outstanding and no 4 KB crossing. On ckd_dma_write (MaxWrites 2, one layer,
4-beat bursts) it proves one response per write burst, unexpected responses
flagged, at most MaxWrites outstanding, no 4 KB crossing, W never ahead of AW,
and each LLR beat address written at most once per job (`Write-once
proof`_). The other proofs are described in the sections named in the table.

.. table:: Proofs, engines and results

   =======================  ===========================  ===============================  ===================================
   Proof and task           Property                     Engine and depth                 Result
   =======================  ===========================  ===============================  ===================================
   ``dmrs_jump`` jump       jump-ahead against serial    abc bmc3 to depth 84 (reset,     PASS, both tasks in 2 min 17 s
                            stepping                     start, 15 stages, 64 steps)      (``make formal``)
   ``dmrs_jump`` table      stage tables double          abc bmc3 to depth 1              PASS
   ``dma`` read, write      responses, limits, 4 KB      abc pdr, unbounded               PASS, the six ``dma`` tasks in 31 s
                                                                                          (``make formal-ci``)
   ``dma`` order            W behind AW                  smtbmc yices to depth 14         PASS
   ``dma`` once             write once per job           k-induction to depth 2           PASS in 9 s
   ``cmd`` prove            `Job queue proof`_           abc pdr on the conjunction,      PASS in 3 min 48 s
                                                         unbounded                        (``make -C dv/formal/cmd formal``)
   ``cmd`` cover            OK, ABORTED of queued and    smtbmc yices to depth 60         PASS, every cover by step 46, in
                            running job, abort miss,                                      10 min 47 s
                            full queue, fatal to idle
   ``ls`` prove, cover      `Unit lemmas`_ (461 cells)   abc pdr; covers to depth 40      PASS in 2 s (``make formal-ci``)
   ``dmrs_gate``            unit lemmas (1,872 cells)    abc pdr; covers to depth 40      PASS in 3 s, cover 19 s
   ``dma_grid``             unit lemmas (9,508 cells)    k-induction to depth 8;          PASS in 88 s, cover 38 s
                                                         covers to depth 40
   ``fint`` prove, cover    unit lemmas but ends and     abc pdr, 600 s; covers to        PASS in 89 s, cover 24 s
                            slope (4,534 cells)          depth 40                         (``make -C dv/formal/fint formal``)
   ``fint`` ends, slope     ``fint_est_ends``,           k-induction to depth 6,          PASS in 13 s and 3 s
                            ``fint_slope_once``, under   smtbmc yices, 1,800 s each
                            the job and pilot order
                            rules
   ``top`` gate_inv         16 gate assertions with      k-induction to depth 6           PASS in 56 s (``make -C
                            invariants (`Gate                                             dv/formal/top formal-inv
                            property`_)                                                   INV_TASKS=gate_inv``)
   ``top`` gate_rest        the other 7 and one          abc pdr, 1,800 s                 FAIL: undecided at pdr frame 36,
                            invariant                                                     none proved (``formal-inv``)
   ``top`` est_chain        grid_est and ls              k-induction to depth 6           PASS in 43 s
                            (`Estimation streams`_)                                       (``make -C dv/formal/top
                                                                                          formal-est``)
   ``top`` est_order        slope and chan as well       k-induction to depth 6           PASS in 52 s, resting on the
                                                                                          pilot order rule of ckd_fint,
                                                                                          so not counted
   ``top`` cover_grid_est,  a grid entry taken by        abc bmc3 to depth 130            PASS, step 88 (556 s) and step 100
   cover_ls                 ckd_ls, an LS estimate                                        (515 s, 3.35 GB peak)
                            taken by ckd_fint
   ``top`` cover_slope,     a slope and a channel        abc bmc3 to depth 400            FAIL: cover_slope reaches no trace
   cover_chan               estimate taken                                                up to frame 120 in 1,200 s;
                                                                                          cover_chan not run
   ``top`` est_lemmas       the 7 open gate assertions   abc pdr, 1,200 s                 not run in its present form
                            without the chain
   ``top`` gate             the 7 open assertions, one   abc pdr, 300 s each, then abc    FAIL: undecided at pdr frames 20
                            task each, then bounded      bmc3 to depth 1,000, 1,200 s     (grid_est), 19 (pilot), 21
                                                                                          (slope), 34 (ls), 16 (resid), 23
                                                                                          (resid_est) and 20 (chan); bounded
                                                                                          task at frame 80 (``make -C
                                                                                          dv/formal/top formal-gate``)
   ``top`` completion       one-PRB record within        abc bmc3 to depth 1,132          FAIL: stopped unfinished after 25
                            1,100 cycles (`Completion                                     min in frame 1,129, frames to 1,128
                            bound`_)                                                      pass, 13.8 GB under a 20 GB limit
                                                                                          (``make -C dv/formal/top
                                                                                          formal-completion``)
   ``top`` light bound      light record within 740      abc dc2 and bmc3 to depth 772    FAIL: timeout after 3,600 s in
                            cycles (`Light job limit`_)                                   frame 769, frames to 768 pass, 6.0
                                                                                          GB under a 14 GB limit (``make -C
                                                                                          dv/formal/top formal-light``)
   ``top`` light late       a light OK record at 700     as above, deciding frame 729     FAIL: timeout after 3,600 s in
                            cycles or later, expected                                     frame 729, no trace, 6.0 GB under a
                                                                                          14 GB limit
   ``top`` placed_bound,    the two above for one fixed  as above                         FAIL: placed_bound stopped in frame
   placed_late              descriptor                                                    769 at 5.66 GB; placed_late not run
                                                                                          (``formal-light-placed``)
   ``top`` phase            pass 2 within 112 cycles     abc bmc3 to depth 500            FAIL: timeout after 1,800 s in
                                                                                          frame 386, frames to 385 pass, 3.7
                                                                                          GB under an 8 GB limit (``make -C
                                                                                          dv/formal/top formal-phase``)
   =======================  ===========================  ===============================  ===================================

Of the 23 gate assertions, gate_inv and est_chain prove 18 unbounded, and the
traces of cover_grid_est and cover_ls show the est_chain assumptions free of
contradiction. Those of pilot, slope, resid, resid_est and chan are not
proven. The gate property holds in every simulation through the concurrent
assertions in ``ckd_top``.

Top-level harness
~~~~~~~~~~~~~~~~~

The harness under ``dv/formal/top`` supplies the memory, the register writes
and the reset, and touches the design only at the ports of ckd_top and, for
the gate property, at the stream nets between units. The memory serves one
read burst and one write burst at a time, in order, with OKAY responses, and
every handshake waits a free number of cycles up to its limit. Its read data
is free, except that a descriptor read returns a descriptor that the harness
restricts, and DFT-s-OFDM descriptors are excluded. The register script sets
the completion ring base, both rings to two entries, the JOB_DONE and
JOB_ERROR interrupts, CTRL.ENABLE and then DRING_PROD to 1, which is the
doorbell. In the gate models every descriptor read returns a new free
descriptor, and free writes at free times to ABORT, CTRL, DRING_PROD,
SLOT_READY and CRING_CONS follow the script. ``formalff -declockgate`` and
``declock_memory.py`` turn the clock gates into enables.

The gate configuration has one antenna, one layer, MaxPrbs 2, a two-entry
queue, MaxReads 2 and MaxWrites 2. The completion configuration is the same
with MaxPrbs 1 and a memory wait limit of 2 cycles. A cut script and then
``cone.ys`` reduce each model, and a cut point replaces the output of a cell
with a value that is free in every cycle. Each memory is collected with its
write ports (``memory_collect``) before the cone is taken, because the cone
follows wires and would otherwise free its contents.

==============  ==================================================================
Model           Cut
==============  ==================================================================
gate            products and RAM macro reads, except the residual FIFO of
                ckd_fint_resid. Every flop memory is kept, because a free pass tag
                from the segment FIFO of ckd_dma_gather could send an estimation
                beat to ckd_ls after estimation.
gate_inv, est   every product and memory read, except the flop rings of ckd_fifo
                and the pass slots of ckd_wgt_ldl, so the loaded descriptor is
                free, DFT-s-OFDM jobs included
completion      every RAM read and product that does not steer the job. The queue
                RAM, the flop FIFOs, the pivot exponents of ckd_wgt, the residual
                FIFO, the pass slots of ckd_wgt_ldl and the four products that
                find a PRB or a first pilot are kept, because a free value there
                can stop a job.
light           the completion cut, with every storage element without reset
                starting at zero (``setundef -zero -init``); light_placed also
                fixes the descriptor
==============  ==================================================================

Completion bound
~~~~~~~~~~~~~~~~

The completion monitor counts cycles from the doorbell, the cycle of the
DRING_PROD write response, and takes the record as written when the memory
returns the write response of a burst into the completion ring. The LLR arrays
of all four streams lie outside the ring. The harness allows every descriptor
with one PRB, one antenna, one layer, CP-OFDM and slot sequence 0, drawn once
in reset. The bound has no concurrent assertion in the RTL, because it
depends on the memory's latency. With no free register writes the doorbell
falls in BMC step 28 in every trace, and the count is a constant in every
earlier frame, so the assertion can fail only in frame 1,129 and a run to
depth 1,132 decides the property for every descriptor and memory timing that
the harness allows. The target runs under ``COMPLETION_LIMIT`` (7 GB by
default).

The bound comes from the phases below, for the heaviest descriptors that the
harness allows (up to four positions or two double-symbol positions, up to 14
data symbols, 256QAM, data in DMRS symbols) with every wait at its limit. The
rows are derived from pipeline depths, frame lengths, buffer sizes and the
wait limit, with a few fixed latencies taken from a trace (the drain of
ckd_tint, the finish of ckd_cov, the two responses of the solve, the column
write of ckd_fint and the report read of ckd_llr). Pass 2 relies on pass 1
ending before it starts, which is traced.

=====================================  ======  ================================
Phase                                  Cycles  Made up of
=====================================  ======  ================================
doorbell to the job's start            52      one 8-beat descriptor burst, the
                                               queue load (10), the decode (3)
start to the first gather of pass 2    294     the 112-cycle copy of the FIR
                                               bank after the 256-cycle clear
                                               of the coefficient RAM
pass 2, to the last channel estimate   112     the gather command and 8 bursts
                                               of 12 beats in all (81), the
                                               last RE into ckd_ls (10), ckd_ls
                                               and ckd_fint (21)
weights, to the last segment header    336     first responses (42), first
                                               solve (191), three more solves
                                               with the last one held for a
                                               weight bank (103)
detection, to the commit and report    257     168 REs with the ckd_eq pipeline
                                               and the report (190), the packer
                                               (11), the last two bursts (56)
record                                 13      flush, build, AW, two W beats
                                               and the response
sum                                    1,064   36 cycles (3.4 %) below the bound
=====================================  ======  ================================

The ``phase`` task checks the pass 2 row alone and also requires the first
gather of pass 2 within 380 cycles of reset in every job that has taken a
gather of pass 1.

Light job limit
~~~~~~~~~~~~~~~

The interface chapter (Jobs) limits a light job to 740 cycles from the write
response of DRING_PROD to that of its record. ``fv_top.sv`` with ``LightJob``
allows every light descriptor without PT-RS, with memory waits of at most 2
cycles, and ``LightPlaced`` fixes one of them. The PT-RS group is fixed at zero,
so the limit is not proven for a light job with PT-RS. The doorbell falls in step 28, so a run of
``light.sby`` to depth 772 decides the bound in frame 769. The late tasks
(``LateCount`` 700) expect to fail, and their trace would show a light job
that both completes and comes within 40 cycles of the limit. ``LIGHT_LIMIT``
sets the memory limit of both targets (4.5 GB by default). Under a 14 GB limit
both tasks reach their deciding frame within a minute and stay in it, at about
6.0 GB, until the one-hour timeout of ``light.sby``, so the bound is limited by
solver time and not by memory. The phases derived
from the RTL for a light job are 52 cycles to the job's start, 294 to the
first gather of pass 2, 58 for pass 2, 233 for the weights, 68 for detection
and 13 for the record, 718 in all.

Gate property
~~~~~~~~~~~~~

``fv_gate_check.sv`` holds one assertion per inter-unit stream of ckd_top, 23
in all, each stating that the stream is not valid while its consumer's clock
enable is low. Every clock enable depends on the unit's own idle flag and on
phase flags that other units' streams set, so the cone of any one assertion is
the whole control model.

``make -C dv/formal/top formal-inv`` binds three checkers into the design:
``fv_gate_inv`` into ckd_top, which reads the phase flags of ckd_cmd_seq and
the unit state by hierarchical reference, ``fv_fifo_inv`` into every ckd_fifo
and ``fv_skid_inv`` into every ckd_skid. The model holds 4 harness
assumptions, 23 gate assertions and 184 invariants, 136 of them from the FIFO
and skid checkers, and every invariant is proven with the gate assertions.
gate_rest assumes what gate_inv proves, which is sound because that proof
depends on nothing that gate_rest proves. ``make -C dv/formal/top
formal-gate`` runs the assertions in ``GATE_ASSERTIONS`` (by default the seven
that gate_inv leaves open) as tasks of their own, ``GATE_JOBS`` at a time,
and then the bounded task on all of them if any is undecided. The bounded task
checks to depth 1,000 only, which is not a bound on a whole job, and two-PRB
jobs, which the gate harness also allows, take longer than one-PRB jobs.

=====================================  ===========  ===========================================
Streams                                Result       Invariants used
=====================================  ===========  ===========================================
gather, desc_req, record, pilot_cmd    proven       ckd_cmd_seq offers gather and pilot
                                                    commands only inside the run window
grid_data                              proven       each ckd_fifo's occupancy agrees with its
                                                    pointers; a data gather held anywhere in
                                                    ckd_cmd_seq or ckd_dma_gather implies
                                                    est_done_q; ckd_dma_gather holds no PT-RS
                                                    entry, and ckd_dma_ptrs holds a command
                                                    only after est_done_q
ptrs_ref                               proven       ckd_cmd_seq issues PT-RS commands only
                                                    after est_done_q, and ckd_dmrs_ptrs sends
                                                    references only inside the detection
                                                    window of ckd_cmd_seq
eq_llr, eq_tdec                        proven       ckd_eq holds entries only after est_done_q
                                                    and inside the run window; every ckd_skid
                                                    fills its skid entry only behind its
                                                    output entry
tdec_llr, llr, weights                 proven       ckd_tdec, ckd_llr and ckd_wgt are idle
                                                    outside the run window and before
                                                    est_done_q; ckd_fint is idle outside the
                                                    run window except for its slope CORDIC
                                                    (``fint_idle_outside``)
chan_rsp, cov_rsp, chan_req, cov_req   proven       the responses owed by ckd_tint and ckd_cov
                                                    never exceed the tags queued in ckd_wgt;
                                                    the tag with the last-PRB and last-segment
                                                    flags is the newest, is queued only after
                                                    ckd_wgt_seq is done, and implies in every
                                                    later stage that both of its requests were
                                                    taken
seq_fill                               proven       the sequence commands and spans of ckd_dma
                                                    are held only inside the run window of a
                                                    DFT-s-OFDM job, and the job is constant
                                                    through its run
grid_est, ls                           est_chain    the unit lemmas and the chain of
                                                    `Estimation streams`_
slope, chan                            not proven   est_order, with two ckd_fint lemmas that
                                                    rest on the open pilot order rule
pilot, resid, resid_est                undecided    none found
=====================================  ===========  ===========================================

The invariant left unproven states that the whole sequence path of ckd_dma is
idle outside the run window. Its induction fails on the buffer lane, whose
reservations depend on the reads in flight in ckd_dma_read. The sequence fill
does not need it.

Unit lemmas
~~~~~~~~~~~

The proofs ``ls``, ``fint``, ``dmrs_gate`` and ``dma_grid`` prove gate lemmas
on the units that produce the estimation streams, each unit alone, with every
input free in every cycle, the job included, starting in reset
(``fv_start_in_reset.sv``). A lemma is one checker module with a parameter Assume,
and in the ``ls``, ``fint`` and ``dmrs_gate`` lemmas each property is an
``fv_claim.sv`` instance, asserted where it is proven and assumed where it is
used. The unit proof instantiates the checker with assertions, and
``fv_gate_lemmas.sv`` binds the same module into ckd_top with assumptions, so
the top level assumes exactly the proven properties. Ghost flags, cleared by
reset and by the unit's flush, record the last entry of the second estimation
pass taken in and handed on, and any estimation input taken after it. The same
properties are concurrent assertions at the end of each unit's RTL. For
ckd_dma_gather, ``fv_gather.sv`` states that an entry of the last estimation
command is the newest estimation entry in every stage, which k-induction
proves with the lemmas. Each cover task reaches every output handshake of the
unit and a return to idle after one.

=========================================  =============================  ===========================================
Lemma                                      Proof                          Property
=========================================  =============================  ===========================================
``*_quiet_when_idle``                      all four                       while idle_o is set, no estimation output
                                                                          is valid (for ckd_dma_gather, unless
                                                                          abort_i is set)
``*_stays_idle``                           all four                       an idle cycle with no input offered is
                                                                          followed by an idle cycle
``*_end_follows``                          ``dma_grid``, ``ls``,          the last entry of pass 2 is handed on only
                                           ``fint``                       after the unit has taken its last input of
                                                                          that pass
``gather_est_ends``, ``ls_est_ends``       ``dma_grid``, ``ls``           after the last entry of pass 2, no further
                                                                          estimation output (for ckd_ls an empty
                                                                          pipeline) unless another input was taken
``ls_slope_before_end``                    ``ls``                         once the last entry of pass 2 has been
                                                                          taken, the slope handshake has happened
``fint_est_ends``                          ``fint`` ends                  no channel estimate after the last one
                                                                          unless another pilot was taken
``fint_slope_once``                        ``fint`` slope                 no slope offered after the slope handshake
=========================================  =============================  ===========================================

``fint_est_ends`` and ``fint_slope_once`` hold only under two input rules.
``fint_job_held`` requires the job fields that ckd_fint copies, the filter
coefficients excepted, to be held from one busy cycle to the next and while
a position of pilots is open. Every cycle in which the unit is not idle
counts as busy. ``fint_pilots_in_order`` requires the pilots of an estimation pass in index order, first and last
flags consistent, one pass per position, ``last_of_pass`` only with ``last``,
and no pass 1 pilot after the last one. est_chain proves the top-level half of
``fint_job_held``, with the invariant ``fint_position_in_run`` (no position
open outside the run window), and no proof discharges
``fint_pilots_in_order``.

Estimation streams
~~~~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-est`` builds the gate_inv model with the unit
lemmas assumed and the invariants of ``fv_gate_est.sv`` added, and runs the
tasks of ``EST_TASKS`` (est_chain and est_order) and ``EST_COVERS`` (the four
witness covers), each assuming what gate_inv proves.

The argument follows the last entry of the second estimation pass from
ckd_cmd_seq to the channel output of ckd_fint. Once est_done_q is set, ckd_fint
has handed on the estimate marked last_of_est (``est_done_after_end``), so by
``fint_end_follows`` and ``ls_end_follows`` ckd_fint has taken the last LS
estimate (``end_ls_to_fint``) and ckd_ls the last grid entry
(``end_gather_to_ls``). ckd_cmd_seq offers no estimation command after the last
one (``end_command_last``, ``no_command_after_end``), so by
``no_gather_after_end``, ``gather_est_ends``, ``no_grid_after_end`` and
``ls_est_ends`` neither ckd_dma_gather nor ckd_ls offers a further entry.
est_chain also proves that the decoder answers once per load, that the solves
end after estimation, and that ckd_fint takes no pilot after the last one.

Assuming the lemmas at the top is sound. Each lemma holds on its unit for
every input sequence, and in ckd_top the unit sees one such sequence at the
edges of its gated clock. An input handshake seen while the consumer is not
clocked fails a gate assertion that gate_inv proves (gather) or that the same
task asserts (grid_est, ls), and up to the first failing cycle every ghost
flag at the top equals its flag in the unit proof. A cover task turns the gate
assertions into one witness assertion that fails exactly at a handshake of its
stream, so abc bmc3 returns the first trace to it. The pilot stream needs a
fact that no lemma states (ckd_dmrs has no pilot left when ckd_dma_gather has
no grid entry left), and resid and resid_est need the residual paths of ckd_ls
and ckd_fint to drain before est_done_q and solve_done_q are set.

Job queue proof
~~~~~~~~~~~~~~~

``dv/formal/cmd`` proves ckd_cmd alone with QueueDepth 2, one antenna and one
layer. Firmware writes one register at a time, at free times and with free
data, to CTRL, STATUS, ABORT, SLOT_READY, DRING_LOG2, DRING_PROD, CRING_LOG2
and CRING_CONS, keeps both ring logarithms at 2 or below and both bases at
zero, and never moves CRING_CONS past CRING_PROD. ckd_dma takes a descriptor
request at any time, with any number of fetches in flight, returns eight beats
for each in order with a free error flag, and answers each record once. Every
other input is free. The queue RAM's read data, the decoder's computed fields
and code, and the end of the FIR coefficient copy are cut. Ghost state counts
the descriptors in the block from the oldest without a record and marks the
queued jobs that an abort names.

=================  ==============================================================
Group              Assertions
=================  ==============================================================
Ring order         Each fetch reads the next ring index. STATUS.QUEUE equals the
                   ghost count. DRING_CONS is the oldest index without a record
                   plus that count whenever the block is enabled without FATAL or
                   an error response, and when it is idle. The count is zero when
                   STATUS.IDLE is set and when the ring registers are rewritten.
                   Every record is that of the oldest job in the block.
Abort              ABORT_MISS is set exactly when the abort names no job in the
                   block. ABORT_LATE is set only for the running job. A marked
                   queued job gets no command and an ABORTED record. An ABORTED
                   record belongs to a marked job or to a running job that an
                   abort reached. A running job aborted before its commit ends
                   ABORTED or BUS_ERROR.
Fatal error        No record request follows a descriptor fetch or record write
                   error while FATAL stays set, and no descriptor request is
                   raised while FATAL is set.
One job at a time  Every command and flush belongs to the oldest job while it
                   runs. An OK record follows both the report and the commit.
Completion ring    CRING_PROD advances once per record written, never onto
                   CRING_CONS, and the record is placed at CRING_PROD.
Helpers            The ghost counts match the ring's counters, the sequencer's
                   record wait and index, and the stored indices and abort marks.
=================  ==============================================================

The completion ring property depends on the firmware rule for CRING_CONS, and
the abort outcomes on the ghost marks, so they have no concurrent assertion
and are checked by the proof and the directed tests.

Write-once proof
~~~~~~~~~~~~~~~~

The ``once`` task of ``dma_write.sby`` watches one free beat address, counts
the bursts accepted on AW that cover it, and clears the count at the flush
that ends a job. ``llr_written_once`` fails when the count exceeds one. The
packer is abstract. It writes a beat only into room it was given, at most 16
beats per stream and job and nothing once it has reported the job packed, and
a flush comes only when the unit is idle. Each stream's LLR array starts in a
4 KB region of its own below the records. Two ghost counts per stream follow
the beats taken into the stream buffer and the beats issued, and invariants
asserted in the same task make the count inductive, among them
``counts_ordered`` (issued ≤ taken ≤ packed ≤ 16) and ``cursor_past_issued``
(the cursor lies 0 to 3 beats above the base plus the beats issued). The
cover task reaches ``watched_cover`` at step 6. "At least once" is checked in
simulation by the LLR image check of every model case.

Undefined values
~~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-undefined`` lists in
``build/formal_top/completion_undefined.txt`` the flip-flop bits of the
completion model that have neither a reset nor an initial value. The model
keeps only the cone of the completion property, with its memories mapped to
flip-flops, so the list holds every such bit that can steer a job. Of its
10,289 bits, the harness's descriptor register and clock-gate latches take
1,701, which leaves 8,588 bits of the RTL. The largest groups are the job
queue RAM of ckd_cmd_ring (3,502 bits) and the residual delay RAM of
ckd_fint_resid (2,228 bits). In every group the value is overwritten before it
is read, or is read only with a valid flag, pointer or count that the reset
clears, so it cannot reach a valid, a record field or an AXI output. The top-level proofs
start from free values in all of them. The cut datapaths hold further
flip-flops without reset that the list does not show.

Harness in simulation
~~~~~~~~~~~~~~~~~~~~~

``make formal-sim`` runs the top-level harness under Verilator in three
builds, with the parameters of the completion proof, of the gate proof and of
the light model. ``fv_sim_tb.sv`` drives the clock and the free inputs of
``fv_top`` from a seed, and every assumption stays active except the one that
holds the clock input low for the formal model. The 23 gate assertions are
bound beside the RTL's own, and the completion build also checks
``record_in_bound``. The builds run with Verilator's optimization off
(``-O0``), because with it the build of this model exceeded 19 GB. The completion build runs ``SIM_SEEDS`` (40) and the
gate build ``SIM_GATE_SEEDS`` (10) seeds in each of three memory modes: never
stalling, always stalling to its limit, and stalling at random.

In the completion build a run is one job, drawn over the legal ranges within
the assumptions but without PT-RS, half of the seeds favouring long allocations, three or four
positions, 256QAM, and rows and an LLR stream across 4 KB. The record's tag,
status, end-of-slot flag and byte counts are checked against the descriptor,
the interrupt against its ``irq`` flag, and every unit but ckd_cmd must be
gated within 64 cycles of the record. ``SIM_OPTIONS=--sweep`` adds every legal
DMRS configuration and allocation (7,112), each with 256QAM and every row
split at 4 KB, and ``--focus`` reruns the slowest of them with other seeds. In
the gate build new descriptors, legal three times in four, and random register
writes arrive at random times. ``make formal-sim`` completes 104 jobs in its
30 gate runs, 48 of them OK, and the gate build fails if none of its jobs is
OK. It also runs four jobs
that each break one assumption and fails unless each stops on it. The summary
is in ``build/formal_sim/latency.txt``. In the light build
``record_in_bound_sva`` holds 120 seeded light jobs to 740 cycles, and they
take 682 to 708 cycles.

Proof properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proofs cover reduced configurations, and ``dmrs_jump`` start offsets below
64. The concurrent assertions below run in the shipped configuration and on
every jump the tests make.

=============  ===================================================================
Proof          Assertions in the RTL
=============  ===================================================================
``dmrs_jump``  ``jump_x1_serial`` and ``jump_x2_serial`` against a serial stepper
               from the same start, ``jump_done_in_time`` (done 16 cycles after the
               start unless a flush intervenes) and ``stage_tables_double``, in
               ckd_dmrs_jump
``dma``        in ckd_dma_read and ckd_dma_write: ``every_burst_one_response``,
               ``stray_flagged``, ``idle_means_quiet``, ``responses_taken``,
               ``ar_no_4k_crossing`` and ``aw_no_4k_crossing``; in ckd_dma_read
               also ``ar_client_id``, ``descriptor_one_at_a_time``,
               ``reads_within_limit``, the ``*_beat_delivered`` properties,
               ``beats_apart`` and ``data_error_reported``; in ckd_dma_write also
               ``writes_within_limit``, ``w_behind_aw``,
               ``stream_address_in_order``, ``llr_bursts_ascend``,
               ``fetch_within_burst``, ``read_behind_issue``,
               ``cursor_past_issued``, ``padding_after_last`` and
               ``pending_below_cursor``
``cmd``        ``record_of_head``, ``record_at_producer``,
               ``no_record_after_fatal``, ``fatal_stops_fetch`` and
               ``no_command_for_aborted_head`` in ckd_cmd, ``queue_in_ring_order``
               and ``occupancy_bounded`` in ckd_cmd_ring,
               ``ok_record_after_report`` in ckd_cmd_seq
unit lemmas    the lemmas of `Unit lemmas`_ at the end of ckd_ls, ckd_fint,
               ckd_dmrs and ckd_dma_gather
``top`` gate   the 23 assertions at the end of ``ckd_top``
=============  ===================================================================

``stream_address_in_order`` states the write-once property for every beat:
each burst of a stream starts at the stream's base plus the beats that the
stream has issued in the job.

Mutant table
------------

The full table, with the old and new text of every row, is
``dv/mutants/mutants.tsv``. It holds 80 rows, 56 control and 24 datapath.
Rows m88 to m99 were drawn over the lines that PT-RS phase tracking added or
changed in ckd_cmd, the decoder, ckd_dma, ckd_dmrs and ckd_eq
(``draw.py --since`` with the commit that fixed the PT-RS interfaces in
``ckd_pkg``, two rows a unit and one more for the two units with the most
candidates), alternately from control and
datapath lines. ckd_llr changed too, but none of its changed lines is a
candidate.

.. table:: Mutant rows by unit (``make mutants``)

   ==============  ====  ======  ==========  ======  ==================
   Unit            Rows  Killed  Equivalent  Waived  Bench
   ==============  ====  ======  ==========  ======  ==================
   ckd_cmd         6     6                           ``dv/unit/cmd``
   ckd_cmd_decode  4     4                           ``dv/unit/decode``
   ckd_dma         9     9                           ``dv/unit/dma``
   ckd_dmrs        5     5                           ``dv/unit/dmrs``
   ckd_ls          3     3                           ``dv/unit/ls``
   ckd_fint        10    9                   1       ``dv/unit/fint``
   ckd_tint        5     4                   1       ``dv/unit/tint``
   ckd_cov         6     5       1                   ``dv/unit/cov``
   ckd_wgt         11    11                          ``dv/unit/wgt``
   ckd_eq          8     7       1                   ``dv/unit/eq``
   ckd_tdec        3     3                           ``dv/unit/tdec``
   ckd_llr         6     6                           ``dv/unit/llr``
   leaf library    4     4                           ``dv/unit/lib``,
                                                     ``dv/unit/fint``
   total           80    76      2           2
   ==============  ====  ======  ==========  ======  ==================

m38 and m40 carry an ``eqy`` proof. They change a saturating compare (``>``
to ``>=`` in ckd_cov_norm, ``<`` to ``<=`` in ckd_eq_layer). At the limit the
clamp returns the value it was given, so no input can tell the mutant from the
design, and eqy proves both equivalent. m17 and m67 are waived, and the
waiver column of the table gives the full reason of each. m17 turns ``>>>``
into ``>>`` where ckd_tint_cfo scales the correlation down to the CORDIC
input. The two shifts differ in the kept bits only for a value whose magnitude
sets bit 37, and the unit's ``magnitude_fits`` assertion fails on that value,
so a test that kills m17 also fails on the design. m67 drops the CORDIC busy
term from the idle output of ckd_fint_slope. The CORDIC takes the unit's
flush, and its angle starts after the solve flag is set and ends before it
clears, so the flag already covers every busy cycle. It also survives the
abort and flush sweeps at 120 points and seeds 1 to 8 (bench ``dv/tb/sweep``).

.. table:: Rows and the commands that drew them

   ===========================  ==============================  =============
   Rows                         Command                         Replacing
   ===========================  ==============================  =============
   m01 to m30                   ``draw.py --seed 20261220``     first draw
   m31 to m33                   ``draw.py --seed 20261220       m11, m27, m28
                                --per-unit 0 --extra 3``
   m34                          ``draw.py --seed 1 --per-unit   m19
                                0 --extra 1``
   m35                          ``draw.py --seed 20261220       m07
                                --per-unit 0 --extra 1``
   m36                          ``draw.py --seed 1 --per-unit   m35
                                0 --extra 1``
   m37 to m42                   ``draw.py --seed 20261220       none
                                --kind datapath --per-unit 0
                                --extra 6``
   m50, m55 to m57, m60 to m65  written for the lane and SRAM   none
                                select assertions
   m66 to m78                   written for the idle rule       none
   m88 to m99                   ``draw.py --since 6629e4e       none
                                --units cmd decode dma dmrs
                                eq llr --per-unit 2 --extra
                                2``
   ===========================  ==============================  =============

The first draw took two rows from each of twelve groups (ckd_cmd split into
its sequencing and its decode) and a third from the six groups with the most
candidates, alternately control and datapath, 15 of each. Each command
reproduces its rows on the RTL and table of its time. Rows m07, m11, m19, m27,
m28 and m35 left the table because their lines were removed. The rows from m50
on are placed by hand. m50 and m60 to m64 each drop the enable of one operand
register of an unused lane, m55 to m57 turn a lane enable ``&&`` into ``||``,
m65 enables the macro rows above the addressed one in ``ckd_ram_sp``, and m66
to m78 each drop one work term from a unit's ``idle_o``, which the unit bench
catches, mostly through ``idle_holds_no_work``.

Coverage figures
----------------

.. table:: Code coverage of the RTL (``make coverage``, points in parentheses)

   ============  ==============  ==============
   Unit          Line            Branch
   ============  ==============  ==============
   ckd_top       100.0 % (1)     no branch
   ckd_cmd       98.4 % (320)    99.7 % (286)
   ckd_dma       99.6 % (283)    100.0 % (312)
   ckd_dmrs      100.0 % (105)   100.0 % (118)
   ckd_ls        98.6 % (74)     97.0 % (100)
   ckd_fint      98.1 % (160)    95.0 % (200)
   ckd_tint      100.0 % (74)    100.0 % (96)
   ckd_cov       95.5 % (110)    98.5 % (134)
   ckd_wgt       97.9 % (331)    94.7 % (322)
   ckd_eq        97.4 % (155)    95.1 % (226)
   ckd_tdec      91.5 % (445)    92.0 % (448)
   ckd_llr       100.0 % (123)   97.6 % (126)
   leaf library  94.7 % (358)    95.9 % (490)
   all RTL       96.7 % (2,539)  96.4 % (2,858)
   ============  ==============  ==============

Points left unhit by the top-level tests, and reached by unit benches where
named:

* the ``default`` arm of the mapping type B table in ckd_cmd_positions (a
  symbol count of 0 or 15), reached by the decode bench
* in ckd_llr, a transfer without data inside a symbol, the two waits of the
  report formatter and the upper clamp of the timing report, reached by the
  llr bench
* in ckd_tdec, 38 lines and 36 branches, although the cases run all 53
  DFT-s-OFDM sizes. These points have not been analysed.

Verilator 5.052 counts no taken arm of an ``if`` whose body is a ``return``
inside a function. The functions of ckd_cmul, ckd_cov_resid, ckd_eq_layer,
ckd_fint, ckd_fint_filter, ckd_fint_rotate, ckd_ls_despread, ckd_tdec,
ckd_tdec_pkg, ckd_wgt_ldl, ckd_wgt_pkg, ckd_wgt_seq and ckd_wgt_subst return
inside an ``if``, so their branch figures are lower than what the tests reach.

The covergroups have 208 bins, and 206 are hit (``make coverage``). The two
left are waived in ``dv/tb/coverage_waivers.txt``: an abort in the solves
without ckd_llr, alone and with a read burst in flight. ckd_llr opens together
with ckd_wgt when estimation ends, so the enables never show that phase.
``abort_in_flight`` still aborts during the solves, and ``abort_cg`` counts
those aborts as detection.

Toggle coverage (``make coverage COV_TOGGLE=1``) has no target and has not
been measured on the present RTL, so no figure is given.

Netlist runs
------------

The netlists are those of ``make synth``, which maps every unit and the top's
own logic on its own and joins them into ``ckd_top`` (see the synthesis
chapter). Each row below is one ``GATE_PARTS`` entry, a unit or ``glue`` with
the rest of ckd_top in RTL or ``top`` alone, and gives the results of
``gate-sim-<part>-tb``,
``gate-sim-<part>-reset`` and ``gate-sim-<part>-views``. A row holds the
figures of one netlist and is replaced whole when that netlist is made again.
A time is the wall-clock time of the whole target, flat view and Verilator
build included, and a peak is the resident memory of its largest process.

.. list-table:: Netlist runs (``make gate-sim``)
   :header-rows: 1
   :widths: 10 10 14 14 12 12 16

   * - ``GATE_PARTS``
     - Cells
     - Model case ``one_prb``
     - Model case time, peak
     - Reset from X
     - Reset time, peak
     - Views: output bits, toggled, mismatches
   * - ``glue``
     - 46
     - PASS
     - 2 min 4 s, 1.7 GB
     - PASS
     - 1 min 19 s, 0.9 GB
     - PASS, 490, 18, 0 (1 min 50 s, 0.9 GB)
   * - ``cmd``
     - 32,453
     - PASS
     - 3 min 2 s, 1.7 GB
     - PASS
     - 59 s, 1.2 GB
     - PASS, 3,746, 37, 0 (2 min 56 s, 0.4 GB)
   * - ``dmrs``
     - 21,307
     - PASS
     - 2 min 37 s, 1.7 GB
     - PASS
     - 35 s, 1.1 GB
     - PASS, 66, 11, 0 (55 s, 0.3 GB)
   * - ``dma``
     - 64,411
     - PASS
     - 4 min 7 s, 1.7 GB
     - PASS
     - 45 s, 1.4 GB
     - not run
   * - ``ls``
     - 117,957
     - PASS
     - 7 min 25 s, 3.1 GB
     - PASS
     - 1 min 2 s, 2.0 GB
     - not run
   * - ``fint``
     - 244,166
     - PASS
     - 12 min 47 s, 6.6 GB
     - PASS
     - 2 min 24 s, 3.3 GB
     - not run
   * - ``tint``
     - 77,179
     - PASS
     - 5 min 42 s, 2.2 GB
     - PASS
     - 49 s, 1.6 GB
     - not run
   * - ``cov``
     - 158,168
     - PASS
     - 10 min 33 s, 4.6 GB
     - PASS
     - 1 min 8 s, 2.5 GB
     - not run
   * - ``wgt``
     - 339,699
     - PASS, with ``GATE_VERILATOR_FLAGS=-fno-dfg``
     - 15 min 45 s, 9.8 GB
     - PASS
     - 1 min 53 s, 3.9 GB
     - not run
   * - ``eq``
     - 186,390
     - PASS
     - 10 min 51 s, 5.2 GB
     - PASS
     - 1 min 21 s, 2.7 GB
     - not run
   * - ``tdec``
     - 193,351
     - PASS
     - 9 min 30 s, 5.1 GB
     - PASS
     - 1 min 26 s, 2.6 GB
     - not run
   * - ``llr``
     - 120,527
     - PASS
     - 6 min 46 s, 3.2 GB
     - PASS
     - 1 min 2 s, 2.0 GB
     - not run
   * - ``top``
     - 1,555,654
     - not run
     -
     - not run
     -
     - not run

The model case takes 3,485 cycles on every netlist on which it ran. The
Verilator build sets the peak of ``gate-sim-<part>-tb`` and the Icarus build
that of ``gate-sim-<part>-reset``. The ckd_fint reset time includes the 46 s
of ``make gate-rtl``, which the later reset runs reuse. Over the unit reset
runs the Icarus peak grows by about 9.2 GB per million netlist cells, on top
of about 0.9 GB for the RTL of the other units. The cell count of ``top`` is
the sum of the unit and glue netlists that ``make synth`` joins.

The whole ckd_top netlist (``top``) has not been simulated. By that growth
its reset check would need about 14 GB. The Verilator build of the model
case took 5.2 GB for ckd_eq, 6.6 GB for ckd_fint and 9.8 GB for ckd_wgt,
so a build of the whole netlist would need more than the 24 GB of the build
machines. The ckd_wgt build runs out of memory under an 8 GB limit, also
with DFG optimisation turned off, and passes with ``-fno-dfg`` when 15 GB is
free. The view comparison has run on the glue, ckd_dmrs and ckd_cmd netlists
only, and the others were left out for lack of build-machine time. Its time
and peak follow its figures.

The held-beat tests do not run on a gate-level build (see `Netlist
simulation`_).

Design review
-------------

The design review chapter lists each finding, DR-1 to DR-15, with the tests,
assertions or proofs that cover it and their present result. The labels in
this chapter refer to it.

Results
-------

.. table:: Measured results (make targets)

   ==============================  ==============================================  ======================
   Figure and limit                Value                                           Measured by
   ==============================  ==============================================  ======================
   Use case 1 job, 90,000 cycles   78,959 cycles from descriptor fetch to record   ``tb-test``,
                                                                                   ``case_full_band_uc1``
   Use case 6 job, 90,000 cycles   79,917 cycles from descriptor fetch to record   ``tb-test``,
                                                                                   ``case_ptrs_uc6``
   Use case 6 at a 64-cycle read   74,454 cycles, reported                         ``tb-test``,
   round trip                                                                      ``ptrs_round_trip``
   Use case 3 unit-cycles, 15 %    8.1 % of use case 1                             ``tb-test``,
                                                                                   ``light_load``
   24-PRB job at PRB 0, 124, 249   5,830, 5,827 and 5,815 cycles, unit counters    ``tb-test``,
                                   within 15 cycles (margin 64)                    ``prb_position``
   Use case 5, job after abort     identical LLR image and record to its solo      ``tb-test``,
                                   run, no write outside the LLR regions and the   ``abort_in_flight``
                                   completion ring, 5 abort points for each of 4
                                   seeds
   Model cases, 1 LSB              all 63 cases within 1 LSB of the fixed-point    ``tb-test``
                                   model
   Job after an abort or flush     identical to the model and to the solo run at   ``tb-abort-sweep``
                                   all 1,901 abort points of 16 runs, every job
                                   of 8 flush runs as the model
   Held read beat                  710 and 736 cycles after the last estimation    ``tb-test``,
                                   burst, 1,422 and 1,167 after the last           ``held_beat_job_end``
                                   detection burst
   Random initial values           identical records and memory images for every   ``tb-init``
                                   model case under two seeds
   Model tests                     254 tests pass                                  ``model-test``
   Model SINR, 0.5 dB              fixed-point against float, 0.06 dB worst        ``model-test``
   RTL SINR, 0.5 dB                0.13 dB worst of 46 layers                      ``accuracy-test``
   RTL SINR, 0.5 dB                0.10 dB worst of 672 layers                     ``accuracy``
   LLR signs, 99.5 %               99.95 % lowest of 23 layers where the float     ``accuracy-test``
                                   raw BER is below 1 %, 16 in four-layer jobs
   LLR signs, 99.5 %               99.91 % lowest of 237 layers where the float    ``accuracy``
                                   raw BER is below 1 %, 177 in four-layer jobs
   PT-RS RTL SINR, 0.5 dB          0.11 dB worst of 288 layers of the two PT-RS    ``accuracy``
                                   definitions
   PT-RS LLR signs, 99.5 %         99.91 % lowest of 111 layers where the float    ``accuracy``
                                   raw BER is below 1 %, 54 in four-layer jobs
   CPE correction, 10 times the    12.7 times for ``ptrs_two_layers``, 4.8 times   ``accuracy``
   raw BER without it              for ``ptrs_four_layers`` (missed, known
                                   issues)
   ckd_wgt interval, 32 cycles     32 cycles in all five runs                      ``unit-test``,
                                                                                   ``dv/unit/wgt``
   ckd_tdec sizes                  53 of 53 bit-exact and below −55 dB             ``unit-test``,
                                                                                   ``dv/unit/tdec``
   ==============================  ==============================================  ======================

Not run
-------

* On the RTL with PT-RS, ``make accuracy`` ran only its two PT-RS
  definitions. The figures of the other definitions, ``make tb-abort-sweep``
  and ``make gate-sim`` in this chapter were measured on the RTL of version
  1.0 and have not been run again.

* ``make coverage`` measures the top-level tests only. The unit benches are
  not in its figures, and toggle coverage has not been measured on the
  present RTL.
* The gate proof leaves five of 23 assertions unproven, cover_slope has no
  trace, cover_chan and est_lemmas have not been run in their present form,
  and the completion bound and the light job limit are undecided (see `Proof results`_). The top-level tasks outside ``formal-ci`` are not part of
  ``make test`` because of their run time.
* The ``phase`` task reaches frame 385 of 500 within its 30-minute timeout,
  and the ``cover``, ``reduced`` and ``pdr`` tasks of ``completion.sby`` are
  run by hand only. The phase rows of the completion bound are derived, and none is
  proven.
* The ``dmrs_jump`` proof covers start offsets below 64. Larger offsets are
  checked in simulation only.
* The accuracy sweeps use only the channels of ``dv/tests/cases/accuracy``.
  The DR-4 criterion runs in the models only, because its channel is not
  among the RTL accuracy cases.
* ``make gate-sim`` is not in ``make test``. The whole ckd_top netlist has
  not been simulated, and the view comparison has run on the glue, ckd_dmrs
  and ckd_cmd netlists only (see `Netlist runs`_).
