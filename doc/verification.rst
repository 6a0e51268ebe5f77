Verification
============

The block is verified against one transaction-level reference model, written
in NumPy from the specification without reference to the RTL. Its
fixed-point mode follows the numerics chapter bit for bit, and its
double-precision mode runs the same algorithm with exact arithmetic. At make
time the model writes, for every case in ``dv/tests/cases``, the memory image
with descriptors and grid, the expected LLR images, the expected completion
records and the expected pilot stream of ckd_dmrs. The top-level testbench
runs the RTL on those images and compares. Unit benches take their expected
values from the model or from a small independent Python reference of the
numerics chapter, never from the design.

Levels
------

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Level
     - What runs
     - Make target
   * - Model
     - pytest of the model itself, listed under `Model tests`_
     - ``make model-test``
   * - Unit benches
     - one Verilator bench per unit in ``dv/unit``, listed under
       `Unit benches`_
     - ``make unit-test``
   * - Top level
     - ``dv/tb``: the directed tests and every model case on the whole block
     - ``make tb-test``
   * - Initial values
     - every model case twice under random initial values
     - ``make tb-init``
   * - Accuracy
     - use case 2 channels through the RTL, held to the double-precision model
     - ``make accuracy-test``, ``make accuracy``, ``make llr-ratio``
   * - Coverage
     - the top-level tests on a coverage build, against the coverage targets
     - ``make coverage``
   * - Formal
     - SymbiYosys proofs on reduced configurations, and the top-level proof
       harness under Verilator
     - ``make formal``, ``make formal-ci``, ``make formal-sim``
   * - Mutants
     - one-line RTL faults from a committed table, each run against its bench
     - ``make mutants``
   * - Netlist
     - synthesized netlists in the top-level testbench and a reset check
       under Icarus, listed under `Netlist simulation`_
     - ``make gate-sim``

``make test`` runs the model tests, every unit bench, ``make tb-test``,
``make tb-init``, ``make accuracy-test``, ``make coverage``, ``make
formal-ci``, ``make formal-sim`` and ``make mutants``. The full accuracy
sweep, the LLR ratio table, toggle coverage, the proofs outside
``formal-ci`` and ``make gate-sim`` run only when named. Assertions are on in
every simulation.

Model tests
-----------

``make model-test`` runs pytest on ``dv/model/tests``. The tests check the
Gold sequence against py3gpp's pseudo-random sequence generator, including
N_ID 65535 at slot 19 symbol 13 with λ = 1 and the largest CRB, and the whole
DMRS position table against the rules of TS 38.211 section 6.4.1.1.3. They
also cover the c_init corners, the descriptor and record offsets, every
validation code and the priority between codes, the shared operators, the LLR
gain mantissa and exponent at the edges of the numerics chapter, and the
transform decoder against ``numpy.fft``. The reciprocal is tested on every
input: ``test_recip_exact_at_powers_of_two`` requires recip(m) · 2^(−15−b) to
equal 2^−k for k = 0 to 23, and ``test_recip_error_bound`` holds every output
to 2^31/x within −4.5 and +1.5 LSB and a relative error below 7.1e-5. The
target runs 254 tests.

The fixed-point model is held to the float model on the accuracy channels
with the use case 2 limits: SINR within 0.5 dB, and LLR signs in agreement on
at least 99.5 % of the bits of every layer whose raw bit error rate in the
float model is below 1 %. The test fails when a four-layer channel definition
puts fewer than four layers under that error rate. The DR-4 criterion (two
layers in one CDM group at a 1 µs timing offset keep their SINR within 1 dB of
the zero-offset case) and the DR-13 check (double-symbol CFO against the
transmitted symbols) run here too. The accuracy checker itself is run on
images with flipped signs, missing bytes and a wrong SINR, and must fail on
each.

Unit benches
------------

Every bench runs under Verilator with assertions on and random initial state,
drives random valid and ready on every stream, and flushes and resets the
unit in mid-traffic. Each bench that serves lanes runs jobs with fewer
antennas and layers than the maximum, so the lane assertions of `Low-power
rules`_ are exercised. The ``idle_holds_no_work`` assertion of every unit top
is on in each bench.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bench
     - Checks beyond the common ones
   * - ``lib``
     - The leaf library cases of the leaf library chapter. The CORDIC case
       requires ``busy_o`` to equal the inputs in flight. The reciprocal case
       runs every input from 2^15 to 2^16 − 1 against ``leaf_ref``, which is
       itself checked exact at 2^15 and within 4.5 LSB of 2^31/x.
   * - ``cmd``
     - Aborts of a running job one cycle before, in and after its commit
       cycle, and in the same cycle as a read error. An abort of a job whose
       own descriptor fetch is in flight sets no status bit, is recorded
       ABORTED ahead of its validation error and never reaches the datapath.
       A descriptor fetch error is placed on each of the eight beats in the
       cycle in which ckd_dma takes a waiting fetch
       (``test_fatal_fetch_race``). The clock enables of ckd_wgt, ckd_tint and
       ckd_cov must be low within four cycles of the last solve once those
       units report idle.
   * - ``decode``
     - The vectors run on the shipped configuration and on a build with
       MaxPrbs 100, whose vectors break the MaxPrbs rule with PRB ranges inside
       the carrier. They include segment ties, double symbol too (DR-13).
   * - ``regs``
     - Every macro of ``sw/ckd_regs.h`` against ``ckd_pkg``.
   * - ``dma``
     - Packed grid rows at every antenna offset modulo 32 (DR-9). A monitor
       fails if the gather or ckd_dma reports idle while a beat is in a lane
       buffer or head, or while REs of an accepted command are owed. In
       "held beat taken" one command of 2 to 8 PRBs runs under a stalled
       consumer, so beats wait behind the lane heads for 20 to 60 cycles after
       every burst has returned before they are taken. "Held beat aborted"
       does the same and then aborts, which must drop the beats and end the
       drain, and a clean job follows. Seeds 1 to 3.
   * - ``dmrs``
     - Pilots against py3gpp at the largest CRB (DR-8). In
       ``dr10_largest_270prb`` and ``dr10_full_last_beat_240prb`` every fill
       beat of a symbol is taken one cycle after the one before it, and every
       value reaches its pilot (DR-10).
   * - ``ls``, ``fint``, ``tint``, ``cov``, ``eq``
     - Every output against the fixed-point model. In the ckd_fint bench a
       full-rate four-position job must end its last estimate within 48 cycles
       of an ideal unit, and job 10 of each seed is flushed while the slope
       CORDIC is busy. The unit must not be idle while the CORDIC is busy and
       must be idle within 8 cycles after each job (seeds 1 to 3). In half of
       the flushed aborts of the ckd_tint bench the flush waits up to 40
       cycles for the CFO CORDIC to hold samples and then 0 to 3 more cycles
       (4 seeds of 24 jobs).
   * - ``wgt``
     - Bit-exact against the fixed-point solve and within 2^-10 + 2^10 /
       λmin(An) of a double-precision solve, 8 jobs per run. The first job of
       each of the five runs goes at full rate and fails if two PRB transfers
       are more than 32 cycles apart. One run (seed 5) starts a one-layer job
       from random state. Job 6 has one PRB and one segment, so its tag waits
       alone for its responses. Job 7 is a DFT-s-OFDM job over 16 PRBs whose
       segment mean uses the reciprocal of exactly 1.0, so a reciprocal that
       is not exact at 2^15 fails it (segment inverse bias 52728 instead of
       52725). In "switch in mid-solve" the 4x4 job before the third job (a
       one-layer DFT-s-OFDM job) runs again and is flushed 0 to 31 cycles
       after its first PRB of weights. The flush cycle already carries the new job, so no idle cycle
       with the old layer enables lies between. ``pair_operand_held`` checks
       the operands of the dropped layers, and the new job's weights must be
       bit-exact with ``wgt_ref.py``. This case kills m64.
   * - ``llr``
     - Every LLR byte against its own reference of the LLR section of the
       numerics chapter. The generator fails unless the checked REs include a
       zero gain, a gain below 2^11, the largest SINR and a gain mantissa that
       rounds to 4096. The stimulus holds a job without data symbols, the
       most negative timing slope, and transfers without data inside a
       symbol.
   * - ``tdec``
     - All 53 sizes N = 2^a·3^b·5^c up to 273, bit for bit against the
       fixed-point model and below −55 dB of error against ``numpy.fft``,
       with two seeds (DR-15).

Top-level testbench
-------------------

The testbench under ``dv/tb`` holds the block, an AXI memory model, a
firmware driver over AXI4-Lite, the LLR image and record checkers and a pilot
monitor. ``make tb-test`` runs 87 tests: 29 directed runs, 20 runs of tests
built on model cases and the 38 model cases. Tests listed in
``dv/tests/known_failing.txt`` are reported as known failures. The list is
empty.

Memory model
~~~~~~~~~~~~

The memory model holds a sparse image of 32-byte beats. Each channel has its
own random latency and backpressure, drawn from the test's seed. Reads of
different IDs may complete out of order, and error responses and responses
with nothing outstanding can be injected. The model can hold the read
responses of one ID, hold the grid bursts from a given beat count of the job
on, hold write responses, and close the write channel by holding AWREADY
and WREADY low (``hold_write_channel``), so that bursts are in flight when an
abort lands.

A test fails on any of these:

* a write outside the running job's LLR regions and the completion ring
* an LLR byte written twice in a job
* a burst that crosses 4 KB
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

Checkers and monitors
~~~~~~~~~~~~~~~~~~~~~

LLR bytes must be within ±1 LSB of the model, record reports within ±1 LSB,
and status, error code, tag and byte counts exact. The LLR image check fails
on any byte of the expected image that was never written and on any byte
written outside it.

The pilot monitor compares every transfer of the ckd_dmrs pilot stream with
the model's stream of the same job: symbol, subcarrier, second symbol, and
the present and sign bits of every layer. For a DFT-s-OFDM job it also
compares the 16-bit complex value, taken from the case's sequence image at
the job's ``seq_base`` and ``seq_stride`` in increasing subcarrier order.

SRAM selects are counted by ``ckd_tb_sram_probe``, which binds a counter to
the chip select of every single-port macro model and to both ports of every
register-file model.

Reset and initial state
~~~~~~~~~~~~~~~~~~~~~~~

The testbench starts from random initial state. A reset synchronizer that
starts from random state sees no reset edge, so the testbench runs a few
cycles, then asserts reset, and turns its checks and the RTL assertions on two
cycles into the reset.

Verilator simulates two states, so an assertion on unknown values cannot fire
in it. ``make tb-init`` therefore runs every model case twice on the ``make
tb-test`` build, with random initial values (``+verilator+rand+reset+2``) under
the seeds 11 and 12 (``TB_INIT_SEEDS``). The build's ``--x-assign unique
--x-initial unique`` options let these plusargs set every variable that the
design leaves uninitialized, while the stimulus seed, and with it every memory
latency, stays the same. Each run is held to the model as in ``make
tb-test``, and the records with every LLR beat (``+DUMP``) and the whole memory
image (``+IMAGE``) of the two runs must be byte-identical. The records include
``job_cycles``, so a job whose timing depends on an initial value fails. The
testbench prints one variable that it leaves without an initial value, and a
pair whose two runs print the same value fails, so a seed that no longer
reaches the initial values is caught. The target gives three results per
case, one for each run and one for the comparison.

Directed tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - ``reset_access``
     - AXI4-Lite access in the first cycle after reset (DR-5)
   * - ``reg_reset``, ``reg_access``
     - reset values, access types, SLVERR cases, indices zeroed by a ring
       register write (DR-12)
   * - ``invalid_desc``
     - every validation code and the priority between codes, with no memory
       touched
   * - ``ring_wrap``, ``queue_full``, ``cring_full``
     - ring wrap, a full queue, a full completion ring
   * - ``slot_ready``
     - SLOT_READY gating with serial-number wrap
   * - ``abort_queued``, ``abort_running``, ``abort_miss``
     - aborts of a queued job, of a running job and of an index not present
       (DR-7)
   * - ``abort_bus_error``
     - an abort swept against an injected read error, both outcomes and their
       order (DR-7)
   * - ``abort_commit``
     - aborts with the last write response held, before the commit and after
       every response has returned (DR-7)
   * - ``read_error``
     - a grid read error ends the job with BUS_ERROR
   * - ``seq_read_error``
     - an error on the sequence reads of the first DFT-s-OFDM job of
       ``dfts_back_to_back`` ends that job as BUS_ERROR, and every other job
       matches the model
   * - ``llr_write_error``
     - an error on one LLR write burst of the second job of ``back_to_back``;
       that job still writes every LLR byte of the model's image and
       completes as BUS_ERROR with zero byte counts and reports, and every
       other job matches the model
   * - ``fatal_fetch``, ``fatal_record``
     - fatal descriptor fetch and record write errors and the rewind (DR-5,
       DR-12)
   * - ``fatal_fetch_race``
     - a descriptor fetch error swept in single cycles across the record of
       the job ahead of it. Whether or not the record is written, DRING_CONS
       and CRING_PROD must agree with it and ``no_record_after_fatal`` must
       hold.
   * - ``disable``, ``disable_running``
     - CTRL.ENABLE cleared with jobs queued and with a job running, rewind of
       DRING_CONS and re-enable (DR-12)
   * - ``unexpected``
     - an injected response with nothing outstanding (DR-5)
   * - ``reset_traffic``, ``reset_solo``
     - reset in mid-traffic with the memory model reset alongside, then a job
       that must match its solo run (DR-5)
   * - ``coef_busy``, ``coef_job``
     - a coefficient write to the running job's bank, and a write with the
       queue empty followed by a job that uses it (DR-1)
   * - ``gates_idle``
     - every gate but that of ckd_cmd closed within 64 cycles of the last
       write response
   * - ``light_load``
     - enabled unit-cycles of the use case 3 job against the use case 1 job,
       limit 15 %
   * - ``prb_position``
     - the three jobs of ``prb_position_24`` one at a time, with a fixed read
       latency of 8 cycles and no backpressure. Job cycles, the enabled
       cycles of every unit but ckd_cmd and the macro selects of the whole
       block must each agree with the first job within 64. Grid reads must lie
       inside the running job's windows, and no macro may be selected in the
       500 idle cycles before each job.
   * - ``abort_in_flight``
     - use case 5 on ``abort_full_band``, seeds 1 to 4. After a solo run of
       the second job from reset, the use case 1 job is aborted five times
       without a reset between, once in each phase, in an order and at points
       drawn from the seed: while the next job's descriptor fetch is held, in
       estimation pass 1 and pass 2 with grid bursts held, in the weight
       solves, and in detection with grid reads and LLR writes held. A read
       burst, and in detection a write burst, must be in flight when the
       abort lands. The aborted job must complete ABORTED, no grid read or LLR
       write burst may be presented after the abort write's response, and the
       write monitor runs through the drain. The next job (two layers, type 2
       double-symbol DMRS, mapping type B, 16QAM) must match the model and,
       byte for byte, its solo run (LLR image and record, except the ring
       index and ``job_cycles``).
   * - ``abort_in_flight_dfts``
     - the same on ``abort_dfts``, seeds 1 and 2, with a 30-PRB DFT-s-OFDM
       64QAM job aborted in each phase and a two-layer type 2 job after it
   * - ``held_beat_job_end``
     - the two jobs of ``held_beat`` back to back, seeds 1, 2 and 58. Grid read
       data comes in bursts with random gaps at 60 % RVALID and is held for 60
       to 250 cycles at the end of each estimation pass. The write channel is
       closed from the last detection burst of each job until 400 to 900
       cycles after its data arrived. LLR images, records, pilots and record
       order are held to the model, and each phase must return exactly the
       grid beats of its rows. A lane monitor fails the test if the clock
       enable of ckd_dma is low while a gather lane holds a read beat, or if a
       beat is left in a lane when a job's record is written with no later
       grid read issued. The test also fails unless a lane holds a beat after
       the last grid burst of a job's estimation and of its detection has been
       accepted, and a beat waits 64 cycles behind the closed write channel.
   * - ``held_beat_abort``
     - job 0 of ``held_beat`` aborted once at each of five points (pass 1,
       pass 2, the last estimation burst, mid-detection and the last
       detection burst) in an order drawn from the seed, seeds 1 and 2. At
       each point grid read data is held and the write channel closed, and
       the test fails unless a lane holds a beat with reads in flight. The
       aborted job must complete ABORTED, no grid read or LLR burst may follow
       the abort, and the write monitor and lane monitor run. Job 1 must match
       the model and, byte for byte, its solo run.

An abort point in estimation is placed by counting grid beats, one pass being
every beat of the job's DMRS rows on every antenna. The count is exact only
when no two DMRS rows share a beat, which holds for the abort cases.

Model cases
~~~~~~~~~~~

Each case in ``dv/tests/cases`` runs at the top level as ``case_<name>``. A
case lists its jobs and can add sweeps, which give a list of values for some
fields and add one job for every combination. It can also set the ring bases
and sizes and the ``SLOT_READY`` value. With the default ring bases a case
holds at most 255 jobs, and the generator refuses a case whose rings overlap.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Exercises
   * - ``cp_qpsk_type_a``, ``cp_16qam_type_b``,
       ``cp_64qam_three_positions``, ``cp_256qam_four_positions``
     - single-layer CP-OFDM, every modulation, mapping types A and B, one to
       four positions
   * - ``data_in_dmrs``
     - data on the CDM groups with data in DMRS symbols
   * - ``carrier_edges``
     - one PRB at either carrier edge with a nonzero N_grid^start (DR-8)
   * - ``full_band_packed``
     - 273 PRBs, packed rows, antenna bases at different offsets modulo 32
       (DR-9)
   * - ``full_band_uc1``
     - use case 1, also held to 90,000 cycles from the descriptor fetch
   * - ``light_qpsk_24prb``
     - use case 3, the light job
   * - ``mixed_slot_16``
     - use case 4, 16 jobs mixing DMRS types, mapping type B, double-symbol
       DMRS and DFT-s-OFDM with pi/2-BPSK, completions in queue order
   * - ``abort_full_band``, ``abort_dfts``
     - the job pairs of the two abort tests, run without an abort
   * - ``held_beat``
     - the two CP-OFDM jobs of the held-beat tests on four antennas, with
       antenna offsets of 0, 4, 12 and 28 and of 24, 8, 20 and 4 bytes at odd
       first PRBs: 16 PRBs with four 256QAM layers and mapping type A, then
       11 PRBs with three layers in 256QAM and 64QAM and mapping type B
   * - ``timing_1us_256qam``
     - a 1 µs timing offset with 256QAM (DR-2)
   * - ``cdm_pairs_timing_1us``
     - layers sharing a CDM group at timing offsets of 0.9 to 1 µs of either
       sign: type 1 with two and four layers, one pair with unequal offsets,
       type 2, and double-symbol DMRS with four layers in one group (DR-4)
   * - ``cfo_three_positions``
     - CFO with three DMRS positions (DR-3)
   * - ``double_symbol_cfo``
     - double-symbol DMRS with CFO (DR-13)
   * - ``type2_double_four_layers``
     - type 2 double-symbol DMRS with four layers under time covers
   * - ``cinit_corner``
     - slot 19, DMRS in symbol 13 (mapping type B at symbols 9 to 13),
       CDM-group scrambling with λ = 1 swapping n_SCID onto N_ID = 65535, and
       λ = 2 with type 2 at the upper carrier edge with N_grid^start = 2,199
   * - ``dmrs_table_type_a``, ``dmrs_table_type_b``
     - one one-PRB QPSK job for every mapping type, single or double symbol,
       l0, additional position count and allocation, 384 jobs in all, with
       beat-aligned rows; the model decides which complete as
       ``DMRS_CONFIG``
   * - ``back_to_back``, ``antennas_1_2_4``
     - back-to-back jobs of different kinds, and 1, 2 and 4 antennas
   * - ``three_layers``
     - three layers on three and on four antennas, one and two layers on
       three antennas, in rings of 128 entries
   * - ``lanes_4x4_then_2x1``
     - a 4-antenna 4-layer job followed by a 2-antenna one-layer job (DR-6)
   * - ``lanes_2x2``
     - a 4-antenna 4-layer job, then 2 antennas with 2 layers in one CDM
       group, 1 antenna with 1 layer, and 2 antennas with 2 layers in two
       groups and two streams, so lanes close and reopen between jobs
   * - ``prb_position_24``
     - one 24-PRB job (four antennas, two 16QAM layers) at PRB 0, 124 and 249
       of a 273-PRB carrier, with N_grid^start 249, 125 and 0, so the DMRS
       and the placed grid are the same and the model gives the three jobs the
       same LLRs and reports
   * - ``zero_grid``, ``saturated_grid``
     - all-zero and saturated grids
   * - ``invalid_every_code``
     - one job per validation code
   * - ``large_rings``
     - rings of 2^15 entries with bases above 4 GB, and slot sequence numbers
       just below the 16-bit wrap
   * - ``dfts_bpsk_qpsk``, ``dfts_low_snr``
     - DFT-s-OFDM jobs, the second at low SNR so that its LLRs are not
       clipped
   * - ``dfts_sizes``
     - transforms of 12·N points for N = 1, 8, 9, 25, 18, 10, 15 and 60, with
       every modulation, mapping type B, l0 = 3, one to four positions and 1,
       2 and 4 antennas
   * - ``dfts_size_sweep``
     - four-symbol mapping type B allocations of 2, 3, 16, 27, 32, 36, 45,
       64, 75, 81, 100, 125, 128, 135, 225, 243, 250 and 256 PRBs
   * - ``dfts_3240``
     - a 270-PRB job, the 3,240-point transform
   * - ``dfts_double_symbol``
     - double-symbol DMRS with mapping type A and no or one additional
       position, mapping type B with pi/2-BPSK, then a CP-OFDM job
   * - ``dfts_back_to_back``
     - CP-OFDM and DFT-s-OFDM jobs in turn, among them one-PRB jobs of both
       kinds and a 256QAM mapping type B job, so ckd_tdec is gated and
       flushed between jobs of both kinds

Low-power rules
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Rule
     - Checks
     - Where
   * - Unused antenna and layer lanes hold their multiplier operands
     - the lane assertions below; the narrow jobs of ``antennas_1_2_4``,
       ``lanes_2x2``, ``three_layers`` and ``lanes_4x4_then_2x1`` against the
       model (DR-6)
     - unit benches, ``make tb-test``, ``make tb-init``
   * - SRAM banks are selected only on access
     - the select assertions of the RAM wrappers; ``prb_position``: no macro
       selected while idle, and the same selects per job at every position
     - ``make unit-test``, ``make tb-test``
   * - Unallocated PRBs cost no cycles
     - ``prb_position``; the grid windows of every model case
     - ``make tb-test``
   * - Gating within 64 cycles, light load under 15 %
     - ``gates_idle``, ``light_load``, and the assertions in ``ckd_top`` that
       no valid reaches a gated unit (DR-1)
     - ``make tb-test``
   * - A unit reports idle only with no work in hand
     - ``idle_holds_no_work`` at the end of ckd_dma, ckd_dma_gather,
       ckd_dmrs, ckd_ls, ckd_fint, ckd_tint, ckd_cov, ckd_wgt, ckd_eq,
       ckd_tdec and ckd_llr, against the rule of the architecture chapter
       (Clock gating and power); ``cordic_counted`` and ``cordic_in_step`` in ckd_tint_cfo; the lane
       monitors of the dma bench and the held-beat tests
     - unit benches, ``make tb-test``, ``make tb-init``

The lane assertions compare each operand register with its value one cycle
before, in every cycle after one in which its lane was disabled. Where one
multiplier serves several lanes in turn, the rule is read as "the multiplier
is never loaded with a disabled lane's values".

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Assertions and the operands they check
   * - ckd_dmrs
     - ``g_held`` in ckd_dmrs_cinit and ckd_dmrs_gold, the operands of an
       unused lane
   * - ckd_ls
     - ``g_slope_held``, the slope of a disabled layer; ``g_held``, the ramp
       phase and rotator operands of a slot without used layers and each
       unused antenna rotator
   * - ckd_fint
     - ``window_held``, every FIR window cell of a disabled lane;
       ``filtered_held``, the filtered estimate of a disabled layer;
       ``factor_held`` in ckd_fint_ramp, both ramp factors of a disabled
       layer
   * - ckd_tint
     - ``operands_held``, the antenna slots of the correlation and power
       multipliers, loaded only from enabled lanes
   * - ckd_cov
     - ``g_held`` in ckd_cov_resid, the residual pipeline of a disabled
       antenna, the layer 0 products of a disabled lane and the pilot terms
       of the other disabled lanes; ``g_held`` and ``g_pair_held``, the squares and pair products
       of a disabled antenna
   * - ckd_wgt
     - ``layer_multiplier_held`` and ``lane_operand_held`` in ckd_wgt_build
       (the operand of a disabled lane keeps its value or is cleared, and
       never takes that lane's channel value);
       ``enabled_layer_multiplied``, ``enabled_layer_paired`` and
       ``pair_operand_held`` in ckd_wgt_subst; ``enabled_layer_reciprocal``
       and ``enabled_layer_multiplied`` in ckd_wgt_out;
       ``unused_antenna_not_issued`` in ckd_wgt_ldl
   * - ckd_eq
     - ``disabled_antenna_held``, ``disabled_antenna_layer_held`` and
       ``disabled_layer_held``, the grid sample and its sums, the weight
       operands and products, and the bias and derotation operands
   * - ckd_llr
     - ``g_held``, the input registers and demapper operands and products of
       a disabled layer

ckd_tdec serves the one layer of a DFT-s-OFDM job and has no lanes. The
assertions that a disabled lane adds zero (DR-6) are ``disabled_lane_zero``
(ckd_cov, ckd_fint, ckd_fint_resid, ckd_fint_slope), ``disabled_term_zero``
(ckd_cov_resid), ``disabled_layer_zero`` (ckd_eq) and
``disabled_antenna_zero`` (ckd_eq_layer).

The SRAM rule is checked inside the wrappers by ``macro_selected_on_access``
in ckd_ram_sp and by ``write_selected_on_access`` and
``read_selected_on_access`` in ckd_ram_1r1w. In every cycle they compare the
row enables of a macro array with the address range of each row, so a row is
enabled exactly when its port accesses one of its addresses. They run in the
leaf-library bench, whose RAM cases tile up to nine macro rows, and in every
bench and test that holds a macro array.

In ``prb_position`` every job makes 48,560 macro selects (``make tb-test``),
and its cycles are given under `Results`_. One cycle per unallocated PRB would
put 249 cycles between the lower and the upper edge. The positions fall differently
on beats and 4 KB pages, so the gather can split their rows into different
bursts, although each reads 2,336 grid beats.

Accuracy
--------

The channels of ``dv/tests/cases/accuracy`` run at the top level as model
cases. All are on four antennas with a four-tap delay line over 160 ns,
timing offsets up to 500 ns and frequency offsets up to 400 Hz per layer.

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

The four 64QAM layers keep a raw bit error rate of 1 % to 3 % in the float
model even at 30 dB, so the four-layer bits under the sign limit come mostly
from the QPSK and 16QAM definitions. ``check_accuracy.py`` fails when no layer
of a four-layer job is below 1 %.

``dv/model/gen_accuracy.py`` writes each SNR point as a case and adds the
float model's LLRs, SINR report and sent bits. The testbench runs the case
with ``+DUMP=<file>``, and ``dv/model/check_accuracy.py`` holds the dump to
the float model:

* Where the float model's raw bit error rate of a layer is below 1 %, the sign
  of the RTL's LLR agrees with the float model's on at least 99.5 % of the
  layer's bits. An LLR of zero counts as positive.
* The SINR in the record of each layer is within 0.5 dB of the float model's.

The testbench's own checks against the fixed-point model apply to these cases
as well.

.. list-table::
   :header-rows: 1
   :widths: 24 48 28

   * - Target
     - SNR points
     - Size
   * - ``make accuracy-test``
     - 0, 10, 20 and 30 dB for ``two_layers`` and ``four_layers``, 10, 20 and
       30 dB for ``four_layers_qpsk``, 20 and 30 dB for ``four_layers_16qam``
     - 24 PRBs, one channel draw, 13 cases
   * - ``make accuracy``
     - 0 to 30 dB in steps of 2 dB, all four definitions
     - 96 PRBs, three channel draws, 192 cases
   * - ``make llr-ratio``
     - 0, 10 and 20 dB, the two-layer channel with QPSK, 16QAM, 64QAM and
       256QAM
     - 24 PRBs, one channel draw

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

Formal proofs
-------------

Every property is an immediate assertion in a wrapper under ``dv/formal``.
Where it is a property of the RTL alone, the same property is a concurrent
assertion at the end of the RTL module and runs in every simulation. A proof
passes only when SymbiYosys reports PASS, and a proof that times out, runs
out of memory or stops short of its depth fails. ``make formal`` runs every
proof. ``make formal-ci``, which ``make test`` runs, takes the ``dmrs_jump``,
``dma``, ``cmd``, ``ls``, ``fint``, ``dmrs_gate`` and ``dma_grid`` proofs and
the gate_inv and est_chain tasks of the top level, without the witness covers
of est_chain.

.. list-table::
   :header-rows: 1
   :widths: 15 29 30 26

   * - Proof
     - Property
     - Configuration, engine and depth
     - Result
   * - ``dmrs_jump`` jump
     - jump-ahead equals serial stepping for any x2 state
     - ckd_dmrs_jump alone, start offsets below 64; abc bmc3 to depth 84,
       which completes every offset in that range
     - PASS, both tasks in 2 min 17 s (``make formal``)
   * - ``dmrs_jump`` table
     - stage 0 is one step and stage k+1 is stage k applied twice, for both
       matrix tables
     - abc bmc3 to depth 1 on the 31 unit vectors, which cover every state
       because the map is linear
     - PASS
   * - ``dma`` read
     - one response per read burst and ID, unexpected responses flagged,
       every beat delivered to its client in the cycle after the bus, an
       error on grid or sequence data reported once, at most MaxReads
       outstanding, no 4 KB crossing
     - ckd_dma_read, IdWidth 2, MaxReads 4, two antennas; abc pdr, unbounded
     - PASS, the six ``dma`` tasks in 31 s (``make formal-ci``)
   * - ``dma`` write
     - one response per write burst, unexpected responses flagged, at most
       MaxWrites outstanding, no 4 KB crossing
     - ckd_dma_write, MaxWrites 2, one layer, 4-beat bursts; abc pdr,
       unbounded
     - PASS
   * - ``dma`` order
     - W never ahead of AW
     - as above; smtbmc with yices to depth 14
     - PASS
   * - ``dma`` once
     - each LLR beat address written at most once per job
       (`Write-once proof`_)
     - as above; k-induction to depth 2 (smtbmc with yices), unbounded
     - PASS in 9 s
   * - ``cmd`` prove
     - ring order, nothing lost or duplicated, abort, fatal error, one job at
       a time and the completion ring (`Job queue proof`_)
     - ckd_cmd alone, QueueDepth 2, one antenna, one layer, rings of up to
       four entries; abc pdr on the conjunction, unbounded
     - PASS in 13 min 38 s (``make -C dv/formal/cmd formal``)
   * - ``cmd`` cover
     - the assumptions admit an OK record, ABORTED records of a queued and of
       the running job, an abort miss, a full queue and a fatal error that
       ends idle
     - smtbmc with yices to depth 60
     - PASS, every cover by step 46, in 10 min 47 s
   * - ``ls``, ``fint``, ``dmrs_gate``, ``dma_grid``
     - the gate lemmas of each unit (`Unit lemmas`_)
     - each unit alone in the gate configuration; abc pdr, or k-induction to
       depth 8 for ckd_dma_gather; covers to depth 40
     - PASS (``make formal-ci``)
   * - ``fint`` ends, slope
     - ``fint_est_ends`` and ``fint_slope_once`` under the input rules
       ``fint_job_held`` and ``fint_pilots_in_order`` (`Unit lemmas`_)
     - ckd_fint alone; abc pdr, 1,800 s each
     - FAIL: undecided at pdr frames 23 (ends) and 20 (slope)
       (``make -C dv/formal/fint formal TASKS="ends slope"``)
   * - ``fint`` ends_bmc, slope_bmc
     - the same two lemmas, bounded
     - smtbmc with yices to depth 40
     - PASS, no counterexample, in 1,332 s (ends) and 41 s (slope)
   * - ``top`` gate_inv
     - 15 of the 22 gate assertions, with hand-written invariants
       (`Gate invariants`_)
     - the gate_inv model; k-induction to depth 6 (smtbmc with yices)
     - PASS in 51 s
       (``make -C dv/formal/top formal-inv INV_TASKS=gate_inv``)
   * - ``top`` gate_rest
     - the other seven gate assertions and one invariant
     - the gate_inv model with what gate_inv proves assumed; abc pdr, 1,800 s
     - FAIL: undecided at pdr frame 36, none proved
       (``make -C dv/formal/top formal-inv``)
   * - ``top`` est_chain
     - the gate assertions of grid_est and ls, the top-level half of
       ``fint_job_held`` and the chain invariants (`Estimation streams`_)
     - the est model with the unit lemmas assumed; k-induction to depth 6
       (smtbmc with yices)
     - PASS in 33 s after the model build, 150 s in all at 1.39 GB
       (``make -C dv/formal/top formal-est``)
   * - ``top`` est_order
     - the gate assertions of slope and chan as well
     - as est_chain, with ``fint_est_ends`` and ``fint_slope_once`` assumed
     - PASS in 41 s, but the two lemmas are undecided, so slope and chan are
       not proven
   * - ``top`` cover_grid_est, cover_ls
     - the est_chain assumptions admit a grid entry taken by ckd_ls and an LS
       estimate taken by ckd_fint
     - a witness assertion that fails exactly at the handshake; abc bmc3 to
       depth 130
     - PASS, reached in step 88 (556 s) and step 100 (515 s, 3.35 GB peak)
   * - ``top`` cover_slope, cover_chan
     - the est_order assumptions admit a slope and a channel estimate taken
     - as above, to depth 400
     - FAIL: cover_slope reaches no trace up to frame 120 in 1,200 s;
       cover_chan not run
   * - ``top`` est_lemmas
     - the seven gate assertions that gate_inv leaves open
     - the est model without the est_chain invariants; abc pdr, 1,200 s
     - FAIL: undecided at pdr frame 20, none proved, 0.33 GB, in a run with
       the idle lemmas only
   * - ``top`` gate
     - the open gate assertions one task each, then all of them bounded
       (`Gate proof`_)
     - the gate model; abc pdr, 300 s each, then abc bmc3 to depth 1,000,
       1,200 s
     - FAIL: the seven undecided at pdr frames 16 to 34, the bounded task at
       frame 80 (``make -C dv/formal/top formal-gate``)
   * - ``top`` completion
     - the record of a one-PRB job is written within 1,100 cycles of the
       doorbell (`Completion bound`_)
     - the completion model; abc bmc3 to depth 1,132, which decides the
       property
     - FAIL: undecided, out of memory in frame 1,129, on a cut that freed
       the pass slots of ckd_wgt_ldl; not run on the present cut
       (``make -C dv/formal/top formal-completion``)
   * - ``top`` light bound
     - the record of a light job is written within 740 cycles of the doorbell
       (`Light job limit`_)
     - the light model, every light descriptor; abc dc2 and bmc3 to depth
       772, which decides the property in frame 769
     - FAIL: undecided, out of memory in frame 769 after 2 min 47 s at
       5.66 GB resident under a 6.5 GB limit
       (``make -C dv/formal/top formal-light``)
   * - ``top`` light late
     - a light job whose OK record comes 700 cycles or more after the
       doorbell, a trace that must be found
     - as above, deciding frame 729
     - FAIL: undecided, out of memory in frame 729 under a 4.5 GB limit
   * - ``top`` light placed_bound, placed_late
     - the two tasks above for one fixed light descriptor
     - the light_placed model
     - FAIL: placed_bound stopped after about 5 minutes in frame 769 at
       5.66 GB; placed_late not run
       (``make -C dv/formal/top formal-light-placed``)
   * - ``top`` phase
     - pass 2 of a one-PRB job within 112 cycles
     - the completion model with a phase checker; abc bmc3 to depth 500
     - not run on the present harness
       (``make -C dv/formal/top formal-phase``)

Of the 22 gate assertions, gate_inv and est_chain prove 17 unbounded, and the
traces of cover_grid_est and cover_ls show the est_chain assumptions free of
contradiction. Those of pilot, slope, resid, resid_est and chan are not
proven. The gate property holds in every simulation through the concurrent
assertions in ``ckd_top``.

Top-level harness
~~~~~~~~~~~~~~~~~

The top-level proofs run ckd_top as it is built. The harness under
``dv/formal/top`` supplies the memory, the register writes and the reset, and
touches the design only at the ports of ckd_top and, for the gate property,
at the stream nets between units. The memory serves one read burst and one
write burst at a time, in order, with OKAY responses, and every handshake
waits a free number of cycles up to its limit. Its read data is free, except
that a descriptor read returns a descriptor that the harness restricts, and
DFT-s-OFDM descriptors are excluded. The register script sets the completion
ring base, both rings to two entries, the JOB_DONE and JOB_ERROR interrupts,
CTRL.ENABLE and then DRING_PROD to 1, which is the doorbell. In the gate
models every descriptor read returns a new free descriptor, and free writes
at free times to ABORT, CTRL, DRING_PROD, SLOT_READY and CRING_CONS follow the
script. Each clock gate becomes a clock enable of the flip-flops and memory
write ports behind it (``formalff -declockgate`` and ``declock_memory.py``),
so every model has one clock.

The gate configuration has one antenna, one layer, MaxPrbs 2, a two-entry
queue, MaxReads 2 and MaxWrites 2. The completion configuration is the same
with MaxPrbs 1 and a memory wait limit of 2 cycles.

A cut script and then ``cone.ys`` reduce each model. A cut point replaces the
output of a cell with a value that is free in every cycle, so a proof on the
reduced model holds for the design, while a counterexample may be spurious.
Each memory is collected with its write ports (``memory_collect``) before the
cone is taken, because the cone follows wires and would otherwise free its
contents.

.. list-table::
   :header-rows: 1
   :widths: 16 58 26

   * - Model
     - Cut
     - Size
   * - gate
     - products and RAM macro reads, except the residual FIFO of
       ckd_fint_resid; every flop memory is kept, because a free pass tag
       from the segment FIFO of ckd_dma_gather could send an estimation beat
       to ckd_ls after estimation
     - 60,992 cells, 8,549 flip-flops
   * - gate_inv, est
     - every product and memory read, except the flop rings of ckd_fifo and
       the pass slots of ckd_wgt_ldl; the cut queue RAM makes the loaded
       descriptor free, DFT-s-OFDM jobs included
     - 40,003 and 40,296 cells, 4,376 and 4,412 flip-flops
   * - completion
     - every RAM read and product that does not steer the job; the queue RAM,
       the flop FIFOs, the pivot exponents of ckd_wgt, the residual FIFO and
       the four products that find a PRB or a first pilot are kept, because a
       free flag there can stop a job. The pass slots of ckd_wgt_ldl are kept
       too, because a free pass tag hangs ckd_wgt_subst.
     - 60,212 cells, 12,513 flip-flops
   * - light, light_placed
     - the completion cut, with every storage element without reset starting
       at zero (``setundef -zero -init``); light_placed also fixes the
       descriptor
     - about 90,000 AND gates for light

Completion bound
~~~~~~~~~~~~~~~~

The completion monitor counts cycles from the doorbell, the cycle of the
DRING_PROD write response, and takes the record as written when the memory
returns the write response of a burst into the completion ring. The LLR
arrays of all four streams lie outside the ring. The harness allows every
descriptor with one PRB, one antenna, one layer, CP-OFDM and slot sequence 0,
drawn once in reset. The bound has no concurrent assertion in the RTL,
because it depends on the memory's latency.

The completion harness has no free register writes, so the doorbell falls in
BMC step 28 in every trace. abc bmc3 settles every frame up to 1,128 without a
SAT call, because the count is a constant there, so the assertion can fail
only in frame 1,129, and a run to depth 1,132 decides the property for every
descriptor and memory timing that the harness allows. The model has 12,520
latches, 155,015 AND gates and 23,675 inputs in AIGER form. abc bmc3 passes
frames 0 to 1,128 in 30 s and runs out of memory in the check of frame 1,129
after 4 min 23 s at 13.2 GB resident, under a 16 GB limit. abc pdr stops at
frame 46 at its 1,200 s limit. The target runs under ``COMPLETION_LIMIT``
(7 GB by default). The ``cover`` task of ``completion.sby``, which no target
runs, reaches ``record_reached`` at step 71 with a descriptor that completes
INVALID 41 cycles after the doorbell.

The bound comes from the phases below, for the heaviest descriptors that the
harness allows (up to four positions or two double-symbol positions, up to 14
data symbols, 256QAM, data in DMRS symbols) with every wait at its limit. The
pass 2, weights and detection rows are derived from pipeline depths, frame
lengths, buffer sizes and the wait limit. The weights and detection rows take
a few fixed latencies from a trace (the drain of ckd_tint, the finish of
ckd_cov, the two responses of the solve, the column write of ckd_fint and the
report read of ckd_llr), and pass 2 relies on pass 1 ending before it starts,
which is traced.

=====================================  ======  ================================
Phase                                  Cycles  Made up of
=====================================  ======  ================================
doorbell to the job's start            52      one 8-beat descriptor burst, the
                                               queue load (10), the decode (3)
start to the first gather of pass 2    294     the 112-cycle copy of the FIR
                                               bank after the 256-cycle clear
                                               of the coefficient RAM
pass 2, to the last channel estimate   112     the gather command and 8
                                               bursts of 12 beats in all (81),
                                               the last RE into ckd_ls (10),
                                               ckd_ls and ckd_fint (21)
weights, to the last segment header    336     first responses (42), first
                                               solve (191), three more solves
                                               with the last one held for a
                                               weight bank (103)
detection, to the commit and report    257     168 REs with the ckd_eq pipeline
                                               and the report (190), the packer
                                               (11), the last two bursts (56)
record                                 13      flush, build, AW, two W beats
                                               and the response
sum                                    1,064   36 cycles (3.4 %) below the
                                               bound
=====================================  ======  ================================

The harness simulation, with every wait at its limit on each of the 7,112
descriptors of its sweep, gave at most 112 cycles for pass 2, 329 for the
weights and 245 for detection, in a build with phase monitors that no make
target runs. The ``phase`` task checks the pass 2 row alone and requires the
first gather of pass 2 within 380 cycles of reset in every job that has taken
a gather of pass 1.

Light job limit
~~~~~~~~~~~~~~~

The interface chapter (Jobs) limits a light job to 740 cycles from the write
response of DRING_PROD to that of its record. ``fv_top.sv`` with
``LightJob`` allows every light descriptor, with memory waits of at most 2
cycles, and ``LightPlaced`` fixes one of them. The doorbell falls in step 28
as in the completion harness, so a run of ``light.sby`` to depth 772 decides
the bound in frame 769. The late tasks (``LateCount`` 700) expect to fail,
and their trace would show a light job that both completes and comes within
40 cycles of the limit. ``LIGHT_LIMIT`` sets the memory limit of both
targets (4.5 GB by default).

The phases derived from the RTL for a light job are 52 cycles to the job's
start, 294 to the first gather of pass 2, 58 for pass 2, 233 for the
weights, 68 for detection and 13 for the record, 718 in all. Simulation
shows detection 2 cycles and the record 1 cycle longer than derived, so the
derivation is not exact there, and the longest light job seen took 711
cycles.

Gate proof
~~~~~~~~~~

``fv_gate_check.sv`` holds one assertion per inter-unit stream of ckd_top, 22
in all, each stating that the stream is not valid while its consumer's clock
enable is low. Every clock enable depends on the unit's own idle flag and on
phase flags that other units' streams set, so the cone of any one assertion
is the whole control model. ``make -C dv/formal/top formal-gate`` runs the
assertions in ``GATE_ASSERTIONS`` (by default the seven that gate_inv leaves
open) as tasks of their own, ``GATE_JOBS`` at a time, and then the bounded
task on all of them if any is undecided. Depth 1,000 is that of a whole
one-PRB job: the longest of 23,124 one-PRB jobs in the harness simulation
wrote its record 955 cycles after the doorbell, a measurement and not a bound.
Two-PRB jobs, which the gate harness also allows, take longer. On the present
harness the seven ended at their 300 s limits at pdr frames 20 (grid_est), 19
(pilot), 21 (slope), 34 (ls), 16 (resid), 23 (resid_est) and 20 (chan).

Gate invariants
~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-inv`` builds its model with three checkers
bound into the design: ``fv_gate_inv`` into ckd_top, which reads the phase
flags of ckd_cmd_seq and the unit state by hierarchical reference,
``fv_fifo_inv`` into every ckd_fifo and ``fv_skid_inv`` into every ckd_skid.
The model holds 4 harness assumptions, 22 gate assertions and 169
invariants, 131 of them from the FIFO and skid checkers. Every invariant is
an assertion proven with the gate assertions. gate_rest assumes what gate_inv
proves, which is sound because that proof depends on nothing that gate_rest
proves. ``INV_TASKS`` selects the tasks.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Streams
     - Result
     - Invariants used
   * - gather, desc_req, record, pilot_cmd
     - proven
     - ckd_cmd_seq offers gather and pilot commands only inside the run
       window
   * - grid_data
     - proven
     - each ckd_fifo's occupancy agrees with its pointers; a data gather held
       anywhere in ckd_cmd_seq or ckd_dma_gather implies est_done_q
   * - eq_llr, eq_tdec
     - proven
     - ckd_eq holds entries only after est_done_q and inside the run window;
       every ckd_skid fills its skid entry only behind its output entry
   * - tdec_llr, llr, weights
     - proven
     - ckd_tdec, ckd_llr and ckd_wgt are idle outside the run window and
       before est_done_q; ckd_fint is idle outside the run window except for
       its slope CORDIC (``fint_idle_outside``)
   * - chan_rsp, cov_rsp, chan_req, cov_req
     - proven
     - the responses owed by ckd_tint and ckd_cov never exceed the tags
       queued in ckd_wgt; the tag with the last-PRB and last-segment flags is
       the newest, is queued only after ckd_wgt_seq is done, and implies in
       every later stage that both of its requests were taken
   * - seq_fill
     - proven
     - the sequence commands and spans of ckd_dma are held only inside the
       run window of a DFT-s-OFDM job, and the job is constant through its
       run
   * - grid_est, ls
     - proven by est_chain
     - the unit lemmas and the chain of `Estimation streams`_
   * - slope, chan
     - not proven
     - est_order, with two ckd_fint lemmas that are undecided
   * - pilot, resid, resid_est
     - undecided
     - none found

The invariant left unproven states that the whole sequence path of ckd_dma is
idle outside the run window. Its induction fails on the buffer lane, whose
reservations depend on the reads in flight in ckd_dma_read. The sequence fill
does not need it.

Unit lemmas
~~~~~~~~~~~

The proofs ``ls``, ``fint``, ``dmrs_gate`` and ``dma_grid`` prove gate lemmas
on the units that produce the estimation streams, each unit alone, with every
input free in every cycle, the job included, starting in reset. A lemma is
one checker module with a parameter Assume. The unit proof instantiates it
with assertions, and ``fv_gate_lemmas.sv`` binds the same module into ckd_top
with assumptions, so the top level assumes exactly the proven properties.
Ghost flags, cleared by reset and by the unit's flush, record the last entry
of the second estimation pass taken in and handed on, and any estimation
input taken after it. The same properties are concurrent assertions at the
end of each unit's RTL.

Two helpers under ``dv/formal`` serve the ``ls``, ``fint`` and ``dmrs_gate``
wrappers. ``fv_claim.sv`` holds one lemma or input rule, asserted where it is
proven and assumed where it is used, and ``fv_start_in_reset.sv`` assumes
reset in the first step.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Lemma
     - Proof
     - Property
   * - ``*_quiet_when_idle``
     - all four
     - while idle_o is set, no estimation output is valid (for
       ckd_dma_gather, unless abort_i is set)
   * - ``*_stays_idle``
     - all four
     - an idle cycle with no input offered is followed by an idle cycle
   * - ``*_end_follows``
     - ``dma_grid``, ``ls``, ``fint``
     - the last entry of pass 2 is handed on only after the unit has taken
       its last input of that pass
   * - ``gather_est_ends``, ``ls_est_ends``
     - ``dma_grid``, ``ls``
     - after the last entry of pass 2, no further estimation output (and for
       ckd_ls an empty pipeline) unless another input has been taken
   * - ``ls_slope_before_end``
     - ``ls``
     - once the last entry of pass 2 has been taken, the slope handshake has
       happened in the job
   * - ``fint_est_ends``
     - ``fint`` ends
     - no channel estimate after the last one unless another pilot was taken
   * - ``fint_slope_once``
     - ``fint`` slope
     - no slope offered after the slope handshake

``fint_est_ends`` and ``fint_slope_once`` hold only under two input rules.
``fint_job_held`` requires the job fields that ckd_fint copies, the filter
coefficients excepted, to be held from one busy cycle to the next. A slope
angle that ends alone after a flush does not count as busy, because its
result is dropped and the next job may already be loaded.
``fint_pilots_in_order`` requires the pilots of an estimation pass in index
order, first and last flags consistent, one pass per position,
``last_of_pass`` only with ``last``, and no pass 1 pilot after the last one.
est_chain proves the top-level half of ``fint_job_held``, and no proof
discharges ``fint_pilots_in_order``. The ``ends`` and ``slope`` tasks, and
their bounded forms, run only when named in ``TASKS``.

Products and memory reads are cut as in the gate_inv model, and the FIFO and
skid invariants are proven with the lemmas. abc pdr proves the conjunction
for ckd_ls, ckd_fint and ckd_dmrs. For ckd_dma_gather, ``fv_gather.sv``
states that an entry of the last estimation command is the newest estimation
entry in every stage, and k-induction to depth 8 proves it with the lemmas.
Each cover task reaches every output handshake of the unit and a return to
idle after one.

.. table:: Unit lemma proofs (``make formal-ci``)

   =============  ============================  ===========  =============================
   Proof          prove                         cover        Model
   =============  ============================  ===========  =============================
   ``ls``         PASS, 2 s                     PASS         452 cells, 98 flip-flops
   ``fint``       PASS, 201 to 417 s, 0.41 GB   PASS, 31 s   3,252 cells, 364 flip-flops
   ``dmrs_gate``  PASS, 3 s                     PASS, 19 s   1,872 cells, 76 flip-flops
   ``dma_grid``   PASS, 88 s                    PASS, 38 s   9,508 cells, 1,102 flip-flops
   =============  ============================  ===========  =============================

Estimation streams
~~~~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-est`` builds the gate_inv model with the unit
lemmas assumed and the invariants of ``fv_gate_est.sv`` added, and runs
the tasks of ``EST_TASKS`` (est_chain and est_order) and ``EST_COVERS`` (the
four witness covers), each assuming what gate_inv proves. The est_lemmas task
runs only when named.

The argument follows the last entry of the second estimation pass from
ckd_cmd_seq to the channel output of ckd_fint. Once est_done_q is set,
ckd_fint has handed on the estimate marked last_of_est
(``est_done_after_end``), so by ``fint_end_follows`` it has taken the last LS
estimate, which ckd_ls handed on (``end_ls_to_fint``). By ``ls_end_follows``
ckd_ls has then taken the last grid entry, which ckd_dma_gather handed on
(``end_gather_to_ls``). ckd_cmd_seq offers no estimation command after the
last one (``end_command_last``, ``no_command_after_end``), so ckd_dma_gather
takes none late (``no_gather_after_end``) and by ``gather_est_ends`` offers
no further grid entry. ckd_ls therefore takes none late
(``no_grid_after_end``) and by ``ls_est_ends`` offers no further LS estimate.
Outside the run window both units are idle by gate_inv and quiet by the
lemmas. est_chain also proves that the decoder answers once per load, so the
job is held through its run, that the solves end after estimation, and that
ckd_fint takes no pilot after the last one.

A cover task keeps the est_chain assumptions, and est_order's for slope and
chan, and turns the gate assertions into one witness assertion that fails
exactly at a handshake of its stream, so abc bmc3 returns the first trace to
it. In the grid_est trace reset ends at step 3, the descriptor is at the head
of the queue at step 48, the load takes steps 49 to 58 and the decode 59 to
61, the job starts at step 63, the first gather command is offered at 64,
and ckd_ls takes the first grid entry 24 cycles later.

Assuming the lemmas at the top is sound. Each lemma holds on its unit for
every input sequence, and in ckd_top the unit sees one such sequence at the
edges of its gated clock. While the clock is off its state does not change,
and an output handshake happens only while it is clocked. An input handshake
seen while the consumer is not clocked fails a gate assertion that gate_inv
proves (gather) or that the same task asserts (grid_est, ls). Up to the first
failing cycle every ghost flag at the top equals its flag in the unit proof,
so a failing trace satisfies every assumption up to that cycle and would be
found.

est_order adds chan and slope on ``fint_est_ends`` and ``fint_slope_once``,
which are undecided on ckd_fint alone and rest on the pilot order rule. The
other three streams need facts that no lemma states: that ckd_dmrs has no
pilot left when ckd_dma_gather has no grid entry left (pilot), and that the
residual paths of ckd_ls and ckd_fint drain before est_done_q and
solve_done_q are set (resid, resid_est). The known issues chapter gives what
each open stream lacks.

Job queue proof
~~~~~~~~~~~~~~~

``dv/formal/cmd`` proves ckd_cmd alone. Firmware writes one register at a
time, at free times and with free data, to CTRL, STATUS, ABORT, SLOT_READY,
DRING_LOG2, DRING_PROD, CRING_LOG2 and CRING_CONS, keeps both ring logarithms
at 2 or below and both bases at zero, and never moves CRING_CONS past
CRING_PROD. ckd_dma takes a descriptor request at any time, with any number of
fetches in flight, returns eight beats for each in order with a free error
flag, and answers each record once. Every other input is free. The queue RAM's
read data, the decoder's computed fields and code, and the end of the FIR
coefficient copy are cut. Ghost state follows the interface chapter: it counts
the descriptors in the block from the oldest without a record and marks the
queued jobs that an abort names.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Assertions
   * - Ring order
     - Each fetch reads the next ring index. STATUS.QUEUE equals the ghost
       count. DRING_CONS is the oldest index without a record plus that count
       whenever the block is enabled without FATAL or an error response, and
       when it is idle. The count is zero when STATUS.IDLE is set and when the
       ring registers are rewritten. Every record is that of the oldest job in
       the block.
   * - Abort
     - ABORT_MISS is set exactly when the abort names no job in the block.
       ABORT_LATE is set only for the running job. A marked queued job gets no command
       and an ABORTED record. An ABORTED record belongs to a marked job or to a
       running job that an abort reached. A running job aborted before its
       commit ends ABORTED or BUS_ERROR.
   * - Fatal error
     - No record request follows a descriptor fetch or record write error
       while FATAL stays set, and no descriptor request is raised while FATAL
       is set.
   * - One job at a time
     - Every command and flush belongs to the oldest job while it runs. An OK
       record follows both the report and the commit.
   * - Completion ring
     - CRING_PROD advances once per record written, never onto CRING_CONS,
       and the record is placed at CRING_PROD.
   * - Helper invariants
     - The ghost counts match the ring's counters, the sequencer's record
       wait and index, and the stored indices and abort marks.

The completion ring property depends on the firmware rule for CRING_CONS, and
the abort outcomes on the ghost marks, so they have no concurrent assertion
and are checked by the proof and the directed tests.

Write-once proof
~~~~~~~~~~~~~~~~

The ``once`` task of ``dma_write.sby`` watches one free beat address, counts
the bursts accepted on AW that cover it, and clears the count at the flush
that ends a job. ``llr_written_once`` fails when the count exceeds one. The
packer is abstract. It writes a beat only into room it was given, at most 16
beats per stream and job and nothing once it has reported the job packed,
and a flush comes only when the unit is idle. Each stream's LLR array starts
in a 4 KB region of its own below the records. Two ghost counts per stream
follow the beats taken into the stream buffer and the beats issued, and these
invariants make the count inductive: ``pointers_follow_counts``,
``counts_ordered`` (issued ≤ taken ≤ packed ≤ 16), ``read_behind_issue``,
``buffer_within_size``, ``burst_queue_shape``, ``fetch_within_head``,
``cursor_past_issued`` (the cursor lies 0 to 3 beats above the base plus the
beats issued), ``padding_after_last``, ``pending_in_stream_block``,
``pending_below_cursor``, ``watched_below_cursor`` and
``watched_below_pending``. They are asserted in the same task and proven with
the count. The cover task reaches ``watched_cover`` at step 6. "At least once"
is checked in simulation by the LLR image check of every model case.

Undefined values
~~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-undefined`` lists in
``build/formal_top/completion_undefined.txt`` the flip-flop bits of the
completion model that have neither a reset nor an initial value. The model
keeps only the cone of the completion property, with its memories mapped to
flip-flops, so the list holds every such bit that can steer a job. Of its
10,289 bits, the harness's descriptor register and clock-gate latches take
1,701, which leaves 8,588 bits of the RTL. In every group below the value is
overwritten before it is read, or is read only with a valid flag, pointer or
count that the reset clears, so it cannot reach a valid, a record field or an
AXI output. The top-level proofs start from free values in all of them. The
cut datapaths hold further flip-flops without reset that the list does not
show.

==============================================================  =====
Group                                                           Bits
==============================================================  =====
job queue RAM of ckd_cmd_ring and its read register             3,502
residual delay RAM of ckd_fint_resid, FIFO head and spare       2,228
flop FIFOs of ckd_dma, ckd_wgt and ckd_tdec                     964
descriptor capture, job, error code, commands of ckd_cmd_seq    475
stage registers of ckd_dma                                      438
estimation payload of ckd_dmrs, ckd_ls and ckd_fint             348
decoder stages of ckd_cmd_decode                                204
plan and reorder records of ckd_tdec                            105
ckd_skid registers                                              92
tag pipelines of ckd_eq and ckd_llr, CFO half flag              88
request address, entry indices, record address of ckd_cmd_ring  83
write address, data and strobes of ckd_cmd_regs                 46
payload of ckd_wgt                                              15
==============================================================  =====

Harness in simulation
~~~~~~~~~~~~~~~~~~~~~

``make formal-sim`` runs the top-level harness under Verilator in three
builds, with the parameters of the completion proof, of the gate proof and of
the light model. ``fv_sim_tb.sv`` drives the clock and the free inputs of
``fv_top`` from a seed, and every assumption stays active except the one that
holds the clock input low for the formal model. The 22 gate assertions are
bound in both builds beside the RTL's own, and the completion build also
checks ``record_in_bound``.

In the completion build a run is one job, drawn over the legal ranges within
the assumptions, half of the seeds favouring long allocations, three or four
positions, 256QAM, and rows and an LLR stream across 4 KB. The record's tag,
status, end-of-slot flag and byte counts are checked against the descriptor,
the interrupt against its ``irq`` flag, and every unit but ckd_cmd must be
gated within 64 cycles of the record. The memory never stalls, always stalls
to its limit, or stalls at random. ``SIM_OPTIONS=--sweep`` adds every legal
DMRS configuration and allocation (7,112), each with 256QAM and every row
split at 4 KB, and ``--focus`` reruns the slowest of them with other seeds.
In the gate build new descriptors, legal three times in four, and random
register writes arrive at random times. ``make formal-sim`` completes 104
jobs in its 30 gate runs, 48 of them OK, and fails if none is OK. It also runs
four jobs that each break one assumption and fails unless each stops on it.
The summary is in ``build/formal_sim/latency.txt``. In the light build
``record_in_bound_sva`` holds 120 seeded light jobs to 740 cycles, and they
take 682 to 708 cycles. A build with the bound at 690 fails it in 8 of 15
runs.

.. list-table:: Doorbell to record write response, in cycles
   :header-rows: 1
   :widths: 46 8 10 8 8 20

   * - Run
     - Wait
     - Jobs
     - Min
     - Max
     - Slowest
   * - ``make formal-sim``
     - 2
     - 120
     - 713
     - 942
     - type B, type 2, three additional positions
   * - ``make -C dv/formal/top sim SIM_SEEDS=300 SIM_GATE_SEEDS=40
       SIM_OPTIONS="--sweep --focus 8 --focus-seeds 500"``
     - 2
     - 23,124
     - 675
     - 955
     - type A, type 2, double symbol, one additional position
   * - ``make -C dv/formal/top sim SIM_SEEDS=100 SIM_GATE_SEEDS=0
       SIM_OPTIONS=--sweep``, with ``completion_PARAMS`` at MaxWait 8 and
       ``SIM_BUILD=build/formal_sim_wait8``
     - 8
     - 14,524
     - 675
     - 1,474
     - type B, type 2, three additional positions

The figures were measured on the completion build with MaxPrbs 2 and a bound
of 2,000, every slowest job spanning symbols 0 to 13 with 256QAM. They are
measurements over sampled descriptors and memory timings, not a bound.

Proof properties in simulation
------------------------------

The proofs cover reduced configurations, and ``dmrs_jump`` start offsets below
64. The concurrent assertions below run in the shipped configuration and on
every jump the tests make.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Proof
     - Assertions in the RTL
   * - ``dmrs_jump``
     - ``jump_x1_serial`` and ``jump_x2_serial`` against a serial stepper
       from the same start, ``jump_done_in_time`` (done 16 cycles after the
       start unless a flush intervenes) and ``stage_tables_double``, in
       ckd_dmrs_jump
   * - ``dma``
     - in ckd_dma_read and ckd_dma_write: ``every_burst_one_response``,
       ``stray_flagged``, ``idle_means_quiet``, ``responses_taken``,
       ``ar_no_4k_crossing`` and ``aw_no_4k_crossing``; in ckd_dma_read also
       ``ar_client_id``, ``descriptor_one_at_a_time``,
       ``reads_within_limit``, the ``*_beat_delivered`` properties,
       ``beats_apart`` and ``data_error_reported``; in ckd_dma_write also
       ``writes_within_limit``, ``w_behind_aw``, ``stream_address_in_order``,
       ``llr_bursts_ascend``, ``fetch_within_burst``, ``read_behind_issue``,
       ``cursor_past_issued``, ``padding_after_last`` and
       ``pending_below_cursor``
   * - ``cmd``
     - ``record_of_head``, ``record_at_producer``, ``no_record_after_fatal``,
       ``fatal_stops_fetch`` and ``no_command_for_aborted_head`` in ckd_cmd,
       ``queue_in_ring_order`` and ``occupancy_bounded`` in ckd_cmd_ring,
       ``ok_record_after_report`` in ckd_cmd_seq
   * - unit lemmas
     - the lemmas of `Unit lemmas`_ at the end of ckd_ls, ckd_fint, ckd_dmrs
       and ckd_dma_gather
   * - ``top`` gate
     - the 22 assertions at the end of ``ckd_top``

``stream_address_in_order`` states the write-once property for every beat:
each burst of a stream starts at the stream's base plus the beats that the
stream has issued in the job. The completion bound has no RTL assertion,
because it depends on the memory's latency.


Mutants
-------

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv`` to
a copy of the RTL and runs the bench named in its row. The table holds the old
text, the new text, the bench, an optional ``eqy`` proof column and an
optional waiver.

Drawing
~~~~~~~

``dv/mutants/draw.py`` draws lines with shuf, from a random source derived
from its seed. A candidate is a statement line of a unit's RTL outside the
port list and the assertions, and counts as control when it names a
handshake, state, counter, flag or address. The first draw (m01 to m30, seed
20261220) took two rows from each of twelve groups (ckd_cmd split into its
sequencing and its decode) and a third from the six groups with the most
candidates, alternately control and datapath, 15 of each. The fault is the
first operator of the list below that applies to the line. Later draws only
append rows, and a row leaves the table only when its line is gone or it no
longer builds. Rows m07, m11, m19, m27, m28 and m35 left the table because
their lines were removed.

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
   ===========================  ==============================  =============

Each command reproduces its rows on the RTL and table of its time. m50 and m60
to m64 each drop the enable of one operand register of an unused lane
(operator ``enable-drop`` in m50, ``drop-enable`` in m60 to m64), m55 to m57
turn a lane enable ``&&`` into ``||``, and m65 (``eq-le``) enables the macro
rows above the addressed one in ``ckd_ram_sp``. m66 to m78 are placed by
hand, not drawn, and each drops one work term from a unit's ``idle_o``
(operator ``drop-term``): ``!a_valid_q`` in ckd_dma_gather,
``!cordic_busy`` in ckd_fint_slope, ``!ls_head_valid`` in ckd_fint,
``fifo_count == '0`` in ckd_fint_resid, and one per unit from m70 to m78
(``write_idle`` in ckd_dma, ``!seq_busy`` in ckd_dmrs, ``!resid_valid_o``
in ckd_ls, ``!rsp_valid_q`` in ckd_tint, ``!have_run_q`` in ckd_cov,
``!tag_valid`` in ckd_wgt, the ``write_layer_q`` term in ckd_eq,
``!input_valid`` in ckd_tdec and ``report_idle`` in ckd_llr). Their unit
benches kill them, mostly through ``idle_holds_no_work``. The table holds 59
rows, 41 control and 18 datapath.

Running
~~~~~~~

``dv/mutants/run.py`` copies ``rtl/`` for each row, replaces the old text
nearest the recorded line with the new text, and builds and runs the bench
with ``ROOT`` at the copy. A row is killed only when its bench fails and the
output holds the line of a failing check, a failing assertion or an expired
cycle watchdog, which is written to ``build/mutants/results.tsv``. A bench
that fails without such a line is ``no-check``, and a run past 900 s is
undecided. A row with ``eqy`` in its proof column whose bench passes is
compared by eqy with the unchanged module, read with read_slang with its
default parameters, which are those of the shipped build. Each partition is
proved by SAT induction, or by SymbiYosys with bitwuzla where SAT takes more
than 10 s, and a proof past 1,800 s is undecided. ``make mutants`` fails on
any survivor without a waiver and on any ``no-check``, undecided, gone or
non-building row. At most two rows may carry a waiver. ``MUTANT_JOBS`` sets
the parallel jobs (half the cores by default), and a row takes 25 s to 5
minutes, most of it the bench's build.

Outcome
~~~~~~~

.. table:: Mutant rows

   ==============  ====  ==================
   Unit            Rows  Bench
   ==============  ====  ==================
   ckd_cmd         4     ``dv/unit/cmd``
   ckd_cmd_decode  2     ``dv/unit/decode``
   ckd_dma         6     ``dv/unit/dma``
   ckd_dmrs        3     ``dv/unit/dmrs``
   ckd_ls          3     ``dv/unit/ls``
   ckd_fint        9     ``dv/unit/fint``
   ckd_tint        4     ``dv/unit/tint``
   ckd_cov         5     ``dv/unit/cov``
   ckd_wgt         9     ``dv/unit/wgt``
   ckd_eq          5     ``dv/unit/eq``
   ckd_tdec        3     ``dv/unit/tdec``
   ckd_llr         5     ``dv/unit/llr``
   leaf library    1     ``dv/unit/lib``
   total           59
   ==============  ====  ==================

m17 is the only waived row, and m38 and m40 carry an ``eqy`` proof. The
killed and equivalent counts are those of ``make test`` in the last CI run
(see the Results table of the README). m38 and m40 change a saturating
compare (``>`` to ``>=`` in ckd_cov_norm, ``<`` to ``<=`` in ckd_eq_layer).
At the limit the clamp returns the value it was given, so no input can tell
the mutant from the design, and eqy proves both equivalent (106 s for m38
over 647 partitions, 137 s for m40 over 208).

.. list-table:: Waivers
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - m17
     - ``>>>`` to ``>>`` where ckd_tint_cfo scales the correlation down to the
       CORDIC input. The two differ only when the real or imaginary part is
       exactly -2^37, the one value whose magnitude sets bit 37, and the
       unit's ``magnitude_fits`` assertion fails on that value, so a test that
       kills m17 also fails on the design. A SymbiYosys miter under that input
       contract did not finish within 15 minutes with abc pdr or k-induction,
       so the equivalence rests on the argument.

Coverage
--------

``make coverage`` builds the top-level testbench a second time with
``--coverage-line --coverage-user`` (and ``--coverage-toggle`` with
``COV_TOGGLE=1``), runs the tests of ``make tb-test`` on it with their seeds,
and merges the databases into ``build/cov/merged.dat``, with annotated
sources in ``build/cov/annotated``. ``dv/coverage_summary.py`` writes the
table per group to ``build/cov/summary.txt``. The functional figures come from
the database, because Verilator's ``get_coverage()`` returns zero.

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
wider than 256 bits and is reported, not checked.

.. table:: Code coverage of the RTL (``make coverage``, points in parentheses)

   ============  ==============  ==============
   Unit          Line            Branch
   ============  ==============  ==============
   ckd_top       100.0 % (1)     no branch
   ckd_cmd       99.6 % (255)    100.0 % (250)
   ckd_dma       100.0 % (192)   100.0 % (202)
   ckd_dmrs      100.0 % (78)    100.0 % (94)
   ckd_ls        98.6 % (72)     98.0 % (100)
   ckd_fint      98.7 % (153)    95.7 % (188)
   ckd_tint      100.0 % (71)    100.0 % (100)
   ckd_cov       95.3 % (106)    97.8 % (134)
   ckd_wgt       97.8 % (324)    94.1 % (320)
   ckd_eq        100.0 % (80)    92.1 % (126)
   ckd_tdec      91.5 % (445)    92.0 % (448)
   ckd_llr       100.0 % (119)   97.5 % (122)
   leaf library  94.7 % (321)    96.1 % (458)
   all RTL       96.8 % (2,217)  96.1 % (2,542)
   ============  ==============  ==============

Exclusions are Verilator coverage pragmas, each with its reason in the
source:

* the layout functions of ``ckd_ram_sp`` and the table functions of
  ckd_cmd_decode, ckd_llr_report and ckd_sincos, which run only at
  elaboration
* two ``default`` arms of ckd_cmd_regs that follow a complete list of kinds
* the lower clamp of the timing report in ckd_llr, unreachable because the
  slope is at most 2^23 − 1.

Points left unhit by the top-level tests, and reached by unit benches where
named:

* the ``default`` arm of the mapping type B table in ckd_cmd_positions (a
  symbol count of 0 or 15), reached by the decode bench
* in ckd_llr, a transfer without data inside a symbol, the two waits of the
  report formatter and the upper clamp of the timing report, reached by the
  llr bench
* in ckd_tdec, mostly butterfly arms and twiddle rows of the 20 DFT-s-OFDM
  sizes that the cases do not run.

Verilator 5.052 counts no taken arm of an ``if`` whose body is a ``return``
inside a function. The functions of ckd_cmul, ckd_cov_resid, ckd_eq_layer,
ckd_fint, ckd_fint_rotate, ckd_ls_despread, ckd_tdec, ckd_tdec_pkg,
ckd_wgt_ldl, ckd_wgt_pkg, ckd_wgt_seq and ckd_wgt_subst return inside an
``if``, so their branch figures are lower than what the tests reach.

The covergroups are in ``dv/tb/ckd_tb_coverage.sv``, and the response group
in the memory model. ``job_cg`` samples the descriptor of every OK record:
layers with antennas, streams, DMRS type, single or double symbol, mapping
type, the twelve columns of the position table, l0, waveform, DFT-s-OFDM size
by prime factors and the largest size, CDM groups without data, CDM-group
scrambling, PRB range and count, N_grid^start (0, inside, 2,199), slot number
(0, inside, 19), covariance group, FIR bank, allocation ends and packed rows.
``layer_cg`` samples each used layer (modulation per waveform and layer,
CDM group, w_f and w_t, n_SCID, c_init mode, N_ID 65535, stream).
``record_cg`` takes the status and the sixteen validation codes, ``ring_cg``
and ``cring_fill_cg`` the ring indices, wraps, sizes and fill states,
``status_cg`` and ``irq_cg`` every status bit, queue state and interrupt
cause, ``gates_cg`` the sets of open clock gates, ``cinit_cg`` the c_init
corner of the requirements, and ``response_cg`` every error and unexpected
response with SLVERR and DECERR. ``abort_cg`` samples each accepted abort on
the unit clock enables: no job, fetch or drain, estimation, solves without
ckd_llr, detection, and each of these with bursts in flight. A group that is
never sampled writes meaningless counts, so every group is sampled once at
time zero with values that fall in no bin, and crosses with excluded
combinations are written as one coverpoint over a combined value, because
Verilator ignores ``binsof``.

The groups have 208 bins, and 206 are hit. The two left are waived in
``dv/tb/coverage_waivers.txt``: an abort in the solves without ckd_llr, alone
and with a read burst in flight. ckd_llr opens together with ckd_wgt when
estimation ends, so the enables never show that phase. ``abort_in_flight``
still aborts during the solves, and ``abort_cg`` counts those aborts as
detection.

.. table:: Toggle coverage (``make coverage COV_TOGGLE=1``, points in parentheses)

   ============  ================
   Unit          Toggle
   ============  ================
   ckd_top       96.4 % (3,052)
   ckd_cmd       94.9 % (10,932)
   ckd_dma       98.6 % (21,140)
   ckd_dmrs      15.7 % (118,654)
   ckd_ls        99.9 % (15,064)
   ckd_fint      99.7 % (21,892)
   ckd_tint      98.8 % (8,510)
   ckd_cov       99.6 % (17,568)
   ckd_wgt       99.2 % (39,568)
   ckd_eq        99.5 % (8,908)
   ckd_tdec      95.5 % (49,076)
   ckd_llr       96.8 % (7,732)
   leaf library  77.4 % (59,244)
   all RTL       69.2 % (381,340)
   ============  ================

Toggle coverage was measured once, on the RTL before the last coverage
rewrites of ckd_cmd_regs and ckd_llr. Of the 100,080 points that ckd_dmrs
leaves unhit, 99,980 lie in the stage table nets of ckd_dmrs_jump, which the
``stage_tables_double`` assertion checks. ckd_lzc leaves 11,327 of its 16,618
points unhit, because the values it normalizes span a narrow range of
leading-zero counts. The toggle build and run take about 48 minutes, so the
measurement is not part of ``make test``.

Netlist simulation
------------------

``make gate-sim`` runs the synthesized netlists outside CI. The ASAP7 cell
models come from the ``verilog/stdcell`` folder of the flow platform and the
macro models from ``dv/macros``. A netlist that is missing, or older than one
of its RTL sources, fails the target. ``GATE_PARTS`` selects one run per
entry.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Entry
     - Netlist in the run
   * - ``top`` (default)
     - the joined ckd_top netlist
   * - a unit (``cmd``)
     - that unit, with the rest of ckd_top in RTL
   * - ``glue``
     - the top's own logic: the reset synchronizer, the clock gates and the
       response readies
   * - entries joined by ``-``
     - those netlists together

Under Verilator a unit netlist replaces its RTL file, with dummy parameters
that take the overrides of the ckd_top instance, and a ckd_top netlist is
renamed and wrapped by ``dv/gate/ckd_top_netlist_wrap.sv``. The cells are
kept as separate modules and the C++ is built at -O0, because with the cell
models inlined four of the unit builds exceed their memory limit, as the
known issues chapter states. For Icarus, yosys (read_slang) writes the RTL part as plain Verilog (``make
gate-rtl``), one file per unit with every memory mapped to registers and
logic, and the target fails if any initial value remains.

Each run makes two checks:

* The model case ``one_prb`` (``dv/tests/cases/gate``: a one-PRB CP-OFDM
  QPSK job on two antennas and a one-PRB DFT-s-OFDM pi/2-BPSK job) runs in the
  top-level testbench under Verilator, and ``dv/tb/run_tests.py`` holds it to
  the model's LLR image and records as in the RTL run.
* ``dv/gate/gate_reset_tb.v`` starts the block from X under Icarus. Every
  flop, latch and macro output starts at X, and at least one control output
  must still be X 4 cycles out of reset, so the check cannot pass on an
  initialised netlist. rst_ni is then held low for 8 cycles with the clock
  running. From the first cycle after its release, AWVALID, WVALID, BREADY,
  ARVALID and RREADY, the AXI4-Lite AWREADY, WREADY, BVALID, ARREADY and
  RVALID, and irq_o must be 0 or 1 at every falling edge for 2,000 cycles. In
  that first cycle a read of ID and a write of 5 to IRQ_ENABLE start
  together. Both must return OKAY, ID must read the package's value and
  IRQ_ENABLE must read back 5.

The unit netlists come from ``make synth SYNTH_TOPS=<unit>``: ckd_cmd 32,533
cells, ckd_dma 64,525, ckd_dmrs 21,307, ckd_tint 76,879 and ckd_llr 120,788.

.. list-table:: Netlist runs (``make gate-sim``)
   :header-rows: 1
   :widths: 40 60

   * - Netlists
     - Result
   * - glue, cmd, dma, dmrs and tint
     - reset from X PASS in 2 min 23 s at 3.0 GB
   * - glue, cmd, dma, dmrs, tint and llr
     - reset from X PASS in 3 min 0 s at 4.2 GB
   * - cmd
     - reset from X PASS; model case stopped with no result after 42 minutes
       of simulation
   * - ckd_top
     - not run, because ckd_top was not synthesized
   * - wgt, fint, tdec, eq, ls and cov
     - not run, because these units were not synthesized

Design review
-------------

The design review chapter lists each finding with the tests, assertions or
proofs that cover it and their present result. The labels DR-1 to DR-15 in
this chapter refer to it.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 42 26 32

   * - Figure
     - Value
     - Measured by
   * - Use case 1 job, descriptor fetch to record (limit 90,000 cycles)
     - 78,959 cycles
     - ``make tb-test``, ``case_full_band_uc1``
   * - Use case 3 enabled unit-cycles against use case 1 (limit 15 %)
     - 8.1 %
     - ``make tb-test``, ``light_load``
   * - 24-PRB job at PRB 0, 124 and 249 (margin 64 cycles)
     - 5,830, 5,827 and 5,815 cycles, unit counters within 15 cycles
     - ``make tb-test``, ``prb_position``
   * - Use case 5, the job after an abort with bursts in flight against its
       solo run
     - identical LLR image and record, no write outside the LLR regions and
       the completion ring, 5 abort points for each of 4 seeds
     - ``make tb-test``, ``abort_in_flight``
   * - LLRs and records of every model case against the fixed-point model
     - within 1 LSB on all 38 cases
     - ``make tb-test``
   * - A read beat held in a gather lane after the last grid burst of a job
     - 710 and 736 cycles after the last estimation burst, 1,422 and 1,167
       after the last detection burst
     - ``make tb-test``, ``held_beat_job_end``
   * - Every model case under two seeds of random initial values
     - identical records and memory images
     - ``make tb-init``
   * - Fixed-point model SINR against the float model (limit 0.5 dB)
     - 0.06 dB worst
     - ``make model-test``
   * - RTL SINR report against the float model (limit 0.5 dB)
     - 0.13 dB worst of 44 layers
     - ``make accuracy-test``
   * - RTL SINR report against the float model (limit 0.5 dB)
     - 0.10 dB worst of 672 layers
     - ``make accuracy``
   * - RTL LLR sign agreement where the float raw BER is below 1 % (limit
       99.5 %)
     - 99.95 % lowest of 21 layers, 16 in four-layer jobs
     - ``make accuracy-test``
   * - RTL LLR sign agreement where the float raw BER is below 1 % (limit
       99.5 %)
     - 99.91 % lowest of 237 layers, 177 in four-layer jobs
     - ``make accuracy``
   * - ckd_wgt solve interval (limit 32 cycles)
     - 32 cycles
     - ``make unit-test``, ``dv/unit/wgt``
   * - ckd_tdec sizes, bit-exact and below −55 dB
     - 53 of 53
     - ``make unit-test``, ``dv/unit/tdec``

Not run
-------

* ``make coverage`` measures the top-level tests only. The unit benches are
  not in its figures.
* The gate proof leaves five of 22 assertions unproven, cover_slope has no
  trace, cover_chan has not been run, and the completion bound and the light
  job limit are undecided (see `Formal proofs`_).
  The top-level tasks outside ``formal-ci`` take from about 8 to 45 minutes
  each with their model builds, so they are not part of ``make test``.
* The ``phase`` task has not been run on the present harness, and the
  ``cover``, ``reduced`` and ``pdr`` tasks of ``completion.sby`` are run by
  hand only.
* The phase bounds of the completion bound are derived and checked in a
  simulation build that no make target runs, and none is proven.
* The ``dmrs_jump`` proof covers start offsets below 64. Larger offsets are
  checked in simulation only.
* The accuracy sweeps use only the channels of ``dv/tests/cases/accuracy``.
  The DR-4 criterion runs in the models only, because its channel is not among
  the RTL accuracy cases.
* Toggle coverage is not in ``make test`` and was not measured again on the
  present RTL.
* ``make gate-sim`` is not in ``make test``. No netlist has completed the
  model case, and the whole ckd_top netlist and six unit netlists have not
  been simulated (see `Netlist simulation`_).
