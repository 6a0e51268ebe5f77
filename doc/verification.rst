Verification
============

The block is verified against one transaction-level reference model written
in NumPy from this specification, without reference to the RTL. The model has
a fixed-point mode that follows the numerics chapter bit for bit and a
double-precision mode that runs the same algorithm. At make time it writes,
for every case in ``dv/tests/cases``, the memory image with descriptors and
grid, the expected LLR images, the expected completion records and the
expected pilot stream of ckd_dmrs. The top-level testbench runs the RTL on
those images and compares. Expected values in unit benches come from the model
or from a small independent Python reference of the numerics chapter, never
from the design.

Levels
------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Level
     - What runs
     - Make target
   * - Model
     - pytest of the model itself: Gold sequence against py3gpp's
       pseudo-random sequence (including N_ID 65535 at slot 19 symbol 13 with
       λ = 1 and the largest CRB), the whole DMRS position table against the
       rules of TS 38.211 section 6.4.1.1.3, c_init corner cases, descriptor
       and validation codes, the shared operators, the LLR gain mantissa and
       exponent against a direct reading of the numerics chapter at its
       edges, the transform decoder against numpy.fft, fixed against float
       accuracy (SINR within 0.5 dB, LLR sign agreement of 99.5 % where the
       raw BER is below 1 %) for 2 and 4 layers at 0 to 30 dB with timing and
       frequency offsets, DR-4 and DR-13 checks, and the accuracy checker on
       images with planted faults
     - ``make model-test``
   * - Unit benches
     - one Verilator bench per unit in ``dv/unit``: leaf library, ckd_cmd,
       ckd_cmd_decode, the register header, ckd_dma, ckd_dmrs, ckd_ls,
       ckd_fint, ckd_tint, ckd_cov, ckd_wgt, ckd_eq, ckd_llr, ckd_tdec; random
       valid and ready on every stream, random initial state, flush and reset
       in mid-traffic
     - ``make unit-test``
   * - Top level
     - ``dv/tb``: AXI memory model with random latency, backpressure and error
       injection on every channel, firmware driver over AXI4-Lite, LLR image
       and record checkers, pilot monitor, directed tests and every model case
     - ``make tb-test``
   * - Accuracy
     - use case 2 channels through the RTL at the top level, LLR image and
       records held to the double-precision model
     - ``make accuracy-test``, ``make accuracy``, ``make llr-ratio``
   * - Formal
     - SymbiYosys: ckd_dmrs jump-ahead against serial stepping; ckd_dma burst
       accounting and write-once; the ckd_cmd job queue and rings; the gate
       lemmas of ckd_dma_gather, ckd_dmrs, ckd_ls and ckd_fint; at the top
       level, no valid to a gated unit and a small job's completion bound; the
       top-level harness also under Verilator with seeded free inputs
     - ``make formal``, ``make formal-sim``
   * - Mutation
     - one-line RTL faults from a committed table, each run against its unit
       bench on a copy of the RTL
     - ``make mutants``

``make test`` runs the model tests, every unit bench, the top-level tests,
``make accuracy-test``, ``make coverage``, the proofs listed for CI below, the
top-level proof harness in simulation and every mutant.
Assertions are on in every simulation, including the assertion in
``ckd_top`` that a valid stream never meets a gated consumer (DR-1).

The low-power rule that SRAM banks are selected only on access is checked by
assertions at the end of the RAM wrappers, ``macro_selected_on_access`` in
ckd_ram_sp and ``write_selected_on_access`` and ``read_selected_on_access``
in ckd_ram_1r1w. In every cycle they compare the row enables of a macro array
with the address range of each row, so a row is enabled exactly when its port
accesses one of its addresses, and an array enables one row per port and
access. They run in the leaf-library bench, whose RAM cases tile up to nine
macro rows, and in every unit bench and top-level test that holds a macro
array. Mutant m65 enables the rows above the addressed one as well and is
killed by them in the leaf-library bench.

The ckd_cmd_decode bench runs its vectors on two builds: the shipped
configuration, and one with MaxPrbs 100, whose vectors also break the MaxPrbs
rule with PRB ranges that lie inside the carrier. The ckd_cmd bench aborts,
among its other cases, a job whose own descriptor fetch it holds in flight,
and checks that no status bit is set, that the job is recorded as ABORTED
ahead of its validation error, and that it never reaches the datapath.

The ckd_llr bench compares every LLR byte exactly with its own reference,
which follows the LLR section of the numerics chapter. Its generator fails
unless the checked REs include a zero gain, a gain below 2^11, the largest
SINR and a gain mantissa that rounds to 4096. Its stimulus also holds a job
without data symbols, whose SINR fields saturate high, the most negative
timing slope, whose timing field saturates, and transfers without data inside
a symbol, which leave the pi/2-BPSK parity as it is.

Top-level testbench
-------------------

The memory model holds a sparse image of 32-byte beats. Each channel has its
own random latency and backpressure from the test's seed. Reads of different
IDs may complete out of order, and error responses and unexpected responses
can be injected. Monitors fail a test on a write outside the running job's
LLR regions and the completion ring, on an LLR byte written twice in a job, on
a burst that crosses 4 KB and on any grid read of a job that must not touch
memory. LLR bytes compare within ±1 LSB of the model, record reports within
±1 LSB, and status, error code, tag and byte counts exactly. The memory model
notes the ring index of every completion record as it is written, and every
case checks that the records were written in queue order. Because a read
burst is issued only with room for all of its data, a case also fails when
read data waits more than 64 cycles for RREADY (DR-10). A cycle watchdog
ends a test that makes no progress.

The memory model also checks the address of every grid read beat. For each
job of a case the testbench takes one window per used antenna *a* and
allocation symbol *l* from the descriptor, from
``grid_base[a] + l * symbol_stride + 48 * prb_start`` over
``48 * prb_count`` bytes, and a beat passes when it holds at least one byte of
a window. The interface chapter gives grid reads as whole beats from which the
4-byte aligned REs are extracted, so the partial beats at either end of a
window are allowed and no other beat is. Jobs overlap in the pipeline, so a
model case allows the windows of all its jobs. ``prb_position`` runs one job
at a time and allows only the running job's windows.

``make tb-test`` runs 81 tests on two jobs. On a shared machine with a load of
about 28 on eight cores they took 2 min 6 s once the testbench was built (34 s
for 78 tests at a load of about 13). The build itself took about 20 minutes at
a load of about 30.

The pilot monitor compares each transfer of the ckd_dmrs pilot stream with the
model's stream of the same job: symbol, subcarrier, second symbol, and the
present and sign bits of every layer. For a DFT-s-OFDM job it also compares
the whole 16-bit complex value, which it takes from the case's sequence image
at the job's ``seq_base`` and ``seq_stride``, in increasing subcarrier order
as the model's receiver does. The model's pilot file carries only the present
bit for these pilots.

The memory model can hold read responses per ID, hold the grid bursts from a
given beat count of the job onwards, and hold write responses. The abort tests
use these holds so that bursts are in flight when the abort lands. They place
an abort point in estimation pass 1 or 2 by counting grid beats, one pass
being every beat of the job's DMRS rows on every antenna. That count is exact
only when no two DMRS rows share a beat, which holds for the abort cases.

The testbench starts from random initial state. Because a reset synchronizer
that starts from random state sees no reset edge, the testbench runs a few
cycles, then asserts reset, and turns its checks and the RTL assertions on two
cycles into the reset.

Verilator simulates two states, so an assertion on unknown values cannot fire
in it. ``make tb-init`` therefore runs every model case twice, with random
initial values (``+verilator+rand+reset+2``) under the seeds 11 and 12
(``+verilator+seed+<n>``, ``TB_INIT_SEEDS``), on the ``make tb-test`` build,
whose ``--x-assign unique --x-initial unique`` options let these plusargs set
every variable that the design leaves uninitialized. The stimulus seed stays
the same, so the memory model draws the same latencies in both runs. Each run
is held to the model as in ``make tb-test``, and the records with every LLR
beat (``+DUMP``) and the whole memory image (``+IMAGE``) of the two runs must
be byte-identical. The records include ``job_cycles``, so a job whose timing
depends on an initial value fails too. ``make test`` runs the target in the
same suite item as ``make tb-test``. It runs all 37 model cases twice, which
with the 37 comparisons gives 111 results, and took 2 min 36 s on two jobs at
a load of about 28, beside a coverage build. Its dumps and images take about
63 MB under ``build/tb/init_logs``. The testbench prints one variable that it
leaves without an initial value, and a pair whose two runs print the same
value fails, so a seed that no longer reaches the initial values is seen.

.. list-table:: Directed tests (``make tb-test``)
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``reset_access``
     - AXI4-Lite access in the first cycle after reset (DR-5)
   * - ``reg_reset``, ``reg_access``
     - reset values, access types, SLVERR cases
   * - ``invalid_desc``
     - every validation code and the priority between codes; no memory touched
   * - ``ring_wrap``, ``queue_full``, ``cring_full``
     - ring wrap, a full queue, a full completion ring
   * - ``slot_ready``
     - SLOT_READY gating with serial-number wrap
   * - ``abort_queued``, ``abort_running``, ``abort_miss``
     - aborts of a queued job, of a running job, of an index not present (DR-7)
   * - ``abort_bus_error``
     - abort swept against an injected read error (DR-7)
   * - ``abort_commit``
     - aborts with the last write response held, before the commit, and
       after every response has returned (DR-7)
   * - ``read_error``
     - grid read error ends the job with BUS_ERROR
   * - ``fatal_fetch``, ``fatal_record``
     - fatal descriptor fetch and record write errors, rewind (DR-5, DR-12)
   * - ``fatal_fetch_race``
     - a descriptor fetch error swept in single cycles across the record of
       the job ahead of it; the record is written or not, DRING_CONS and
       CRING_PROD agree with it, and ``no_record_after_fatal`` holds
   * - ``disable``, ``disable_running``
     - CTRL.ENABLE cleared with jobs queued and with a job running, rewind of
       DRING_CONS and re-enable (DR-12)
   * - ``unexpected``
     - an injected response with nothing outstanding (DR-5)
   * - ``reset_traffic``, ``reset_solo``
     - reset in mid-traffic with the memory model reset alongside, then a job
       that must match its solo run (DR-5)
   * - ``coef_busy``, ``coef_job``
     - coefficient write to the running job's bank; a write with the queue
       empty followed by a job that uses it (DR-1)
   * - ``gates_idle``
     - every gate closed within 64 cycles of the last write response
   * - ``light_load``
     - enabled unit-cycles of the light job against the full-band job
   * - ``prb_position``
     - the three jobs of ``prb_position_24`` one at a time, with a fixed
       read latency of 8 cycles and no backpressure: job cycles from the
       record, the enabled cycles of every unit but ckd_cmd from the
       counters, and the macro selects of the whole block must each agree
       with the first job within 64; grid reads only inside the running
       job's windows; no macro selected in 500 idle cycles before each job;
       LLRs, records and pilots against the model
   * - ``abort_in_flight``
     - use case 5 on ``abort_full_band``. The use case 1 job is aborted once in
       each phase, in an order and at points drawn from the seed: while the
       next job's descriptor fetch is held, in estimation pass 1 and pass 2
       with grid bursts held, in the weight solves, and in detection with grid
       reads and LLR writes held. The test fails unless a read burst (and in
       detection a write burst) is in flight when the abort lands. The
       aborted job's record must be ABORTED, no grid read or LLR write burst
       may be presented after the abort write's response, and the write
       monitor runs through the drain. The next job
       (two layers, type 2 double-symbol DMRS, mapping type B, 16QAM) must
       match the model and, byte for byte, its own run alone after reset
       (LLR image and record, except the ring index and ``job_cycles``). The
       solo run comes first after reset, and the five aborted pairs follow it
       with no reset between them. Seeds 1 to 4.
   * - ``abort_in_flight_dfts``
     - the same on ``abort_dfts``, with a 30-PRB DFT-s-OFDM 64QAM job aborted
       in each phase, detection included, and a two-layer type 2 job after it,
       seeds 1 and 2
   * - ``seq_read_error``
     - an error response on the sequence reads of the first DFT-s-OFDM job
       of ``dfts_back_to_back``. That job must end as BUS_ERROR and every
       other job must match the model.
   * - ``llr_write_error``
     - an error response on one LLR write burst of the second job of
       ``back_to_back``, seeds 1 and 2. That job must still write every LLR
       byte of the model's image and complete as BUS_ERROR with zero byte
       counts and reports, and every other job must match the model.

Model cases
-----------

Each case in ``dv/tests/cases`` runs at the top level as ``case_<name>``. A
case definition lists its jobs and can add sweeps, which give a list of values
for some fields and add one job for every combination of them. It can also
set the ring bases and sizes and the ``SLOT_READY`` value.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - ``cp_qpsk_type_a``, ``cp_16qam_type_b``, ``cp_64qam_three_positions``, ``cp_256qam_four_positions``
     - single-layer CP-OFDM, every modulation, mapping types A and B, one to
       four positions
   * - ``data_in_dmrs``
     - data on the CDM groups with data in DMRS symbols
   * - ``carrier_edges``
     - one PRB at either carrier edge with a nonzero N_grid^start (DR-8)
   * - ``full_band_packed``
     - 273 PRBs, packed rows, antenna bases at different offsets modulo 32 (DR-9)
   * - ``timing_1us_256qam``
     - 1 µs timing offset with 256QAM (DR-2)
   * - ``cdm_pairs_timing_1us``
     - layers sharing a CDM group at timing offsets of 0.9 to 1 µs of either
       sign: type 1 with two and four layers, one pair with unequal offsets,
       type 2, and double-symbol DMRS with four layers in one group (DR-4)
   * - ``cfo_three_positions``
     - CFO with three DMRS positions (DR-3)
   * - ``double_symbol_cfo``
     - double-symbol DMRS with CFO (DR-13)
   * - ``back_to_back``, ``antennas_1_2_4``
     - back-to-back jobs of different kinds, 1, 2 and 4 antennas
   * - ``lanes_4x4_then_2x1``
     - a 4-antenna 4-layer job followed by a 2-antenna one-layer job (DR-6)
   * - ``lanes_2x2``
     - a 4-antenna 4-layer job, then 2 antennas with 2 layers in one CDM
       group, 1 antenna with 1 layer, and 2 antennas with 2 layers in two
       groups and two streams, so that lanes close and reopen between jobs
   * - ``prb_position_24``
     - one 24-PRB job, four antennas and two 16QAM layers, at PRB 0, 124 and
       249 of a 273-PRB carrier. N_grid^start is 249, 125 and 0, so the first
       CRB and therefore the DMRS are the same, and the grid is drawn once
       and placed at each position (``grid_prb`` and ``grid_seed``), so the
       model gives the three jobs the same LLRs and reports
   * - ``type2_double_four_layers``
     - type 2 double-symbol DMRS with four layers under time covers
   * - ``zero_grid``, ``saturated_grid``
     - all-zero and saturated grids
   * - ``invalid_every_code``
     - one job per validation code
   * - ``full_band_uc1``
     - use case 1, also held to 90,000 cycles from the descriptor fetch
   * - ``light_qpsk_24prb``
     - use case 3, the light job
   * - ``mixed_slot_16``
     - use case 4, 16 jobs mixing DMRS types, mapping type B, double-symbol
       DMRS and DFT-s-OFDM with pi/2-BPSK; every job against the model and the
       completions in queue order
   * - ``dfts_bpsk_qpsk``, ``dfts_low_snr``
     - DFT-s-OFDM jobs, the second at low SNR so that its LLRs are not clipped
   * - ``dfts_sizes``
     - DFT-s-OFDM transforms of 12·N points for N = 1, then 8, 9 and 25 (one
       prime factor each), 18, 10 and 15 (two) and 60 (2, 3 and 5), with
       pi/2-BPSK, QPSK, 16QAM, 64QAM and 256QAM, mapping type B, l0 = 3, one to
       four positions and 1, 2 and 4 antennas
   * - ``dfts_3240``
     - a 270-PRB DFT-s-OFDM job, the 3,240-point transform
   * - ``dfts_back_to_back``
     - a four-layer CP-OFDM job, then DFT-s-OFDM, a one-PRB CP-OFDM job at
       the upper carrier edge, a one-PRB DFT-s-OFDM pi/2-BPSK job, DFT-s-OFDM
       with mapping type B and 256QAM, and a four-layer type 2 job, so that
       ckd_tdec is gated and flushed between jobs of both kinds
   * - ``abort_full_band``, ``abort_dfts``
     - the job pairs of ``abort_in_flight`` and ``abort_in_flight_dfts``, also
       run without an abort
   * - ``three_layers``
     - three layers on three and on four antennas (type 1 with three streams,
       type 2 with the three CDM groups in one stream), one layer and two
       layers on three antennas, in rings of 128 entries
   * - ``dfts_double_symbol``
     - DFT-s-OFDM with double-symbol DMRS: mapping type A with no and one
       additional position, mapping type B with pi/2-BPSK, then a CP-OFDM job
   * - ``cinit_corner``
     - the c_init corner of the requirements: slot 19, DMRS in symbol 13
       (mapping type B at symbols 9 to 13), CDM-group scrambling with λ = 1
       swapping n_SCID onto N_ID = 65535, and λ = 2 with type 2 at the upper
       carrier edge with N_grid^start = 2,199
   * - ``dmrs_table_type_a``, ``dmrs_table_type_b``
     - one one-PRB QPSK job for every mapping type, single or double symbol,
       l0 (type A), additional position count and allocation (type A from
       symbol 0 with 1 to 14 symbols, type B ending at symbol 13 with 1 to 14
       symbols and from symbol 0 with even lengths), 384 jobs in all, with
       beat-aligned grid rows; the model decides which are valid and which
       complete as ``DMRS_CONFIG``
   * - ``large_rings``
     - rings of 2^15 descriptors and records with bases above 4 GB, and slot
       sequence numbers just below the 16-bit wrap
   * - ``dfts_size_sweep``
     - DFT-s-OFDM on four-symbol mapping type B allocations of 2, 3, 16, 27,
       32, 36, 45, 64, 75, 81, 100, 125, 128, 135, 225, 243, 250 and 256 PRBs

Low-power checks
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 47 25

   * - Rule
     - Checks
     - Where they run
   * - Unused antenna and layer lanes hold their multiplier operands
     - the lane assertions at the end of each unit; the cases
       ``antennas_1_2_4`` (1, 2 and 4 antennas with one layer),
       ``lanes_2x2`` (2 antennas with 2 layers, 1 antenna with 1 layer),
       ``three_layers`` and ``lanes_4x4_then_2x1``, which run them and whose
       narrow jobs after a 4-antenna 4-layer job must match the model (DR-6)
     - ``make tb-test``, ``make tb-init``, ``make coverage``
   * - SRAM banks are selected only on access
     - ``prb_position``: no macro port selected in 500 idle cycles before
       each job, and the same macro selects per job at every PRB position
       within 64
     - ``make tb-test``
   * - Unallocated PRBs cost no cycles
     - ``prb_position``: job cycles and the enabled cycles of every unit at
       PRB 0, 124 and 249 within 64 of each other, grid reads only inside
       the running job's PRB range and symbols; the grid-read windows of
       every model case
     - ``make tb-test``, ``make tb-init``, ``make coverage``
   * - Use case 3, gates and enabled unit-cycles
     - ``gates_idle``: every gate but ckd_cmd's closed within 64 cycles of
       the last write response; ``light_load``: the light job below 15 % of
       the use case 1 job's enabled unit-cycles; the assertions in
       ``ckd_top`` that no valid reaches a gated unit (DR-1)
     - ``make tb-test``, ``make coverage``

The macro selects are counted by ``dv/tb/ckd_tb_sram_probe.sv``, which binds a
counter to the chip select of every single-port macro model and to both ports
of every register-file model, and so sees every macro of the block without
naming an instance.

``prb_position`` allows 64 cycles between positions, about 1 % of the
job. The three positions fall differently on 32-byte beats and 4 KB pages, so
the gather can split their rows into different bursts, although the beat
count is the same (2,336 grid beats at each position). In ``make tb-test``
the jobs took 5,830, 5,827 and 5,815 cycles, the unit counters differed by at
most 15 cycles, and every job made 48,560 macro selects. One cycle per
unallocated PRB would already put 249 cycles between the lower and the upper
edge.

Accuracy through the RTL
------------------------

The channels of ``dv/tests/cases/accuracy`` run at the top level as model
cases. ``two_layers`` carries two 16QAM layers in one CDM group and
``four_layers`` four 64QAM layers in two groups, both on four antennas with a
four-tap delay line over 160 ns, timing offsets of up to 500 ns and frequency
offsets of up to 400 Hz per layer. The four 64QAM layers keep a raw bit error
rate of 1 % to 3 % in the float model even at 30 dB, so the sign agreement
limit would hardly reach a four-layer bit. ``four_layers_qpsk`` (10, 20 and
30 dB) and ``four_layers_16qam`` (20 and 30 dB) carry the same four layers on
the same channel with QPSK and 16QAM, where the float model's raw bit error
rate falls below 1 %. ``check_accuracy.py`` fails when no layer of a
four-layer job has a raw bit error rate below 1 %, and ``make model-test``
fails when either definition puts fewer than four layers below it.
``dv/model/gen_accuracy.py`` writes each SNR
point as a case folder and adds the double-precision model's LLRs, its SINR
report and the sent bits. The testbench runs the case with ``+DUMP=<file>``,
which writes the completion records and every LLR beat as the memory model
holds them at the end of the case. ``dv/model/check_accuracy.py`` holds that
output to the float model:

* where the float model's raw bit error rate of a layer is below 1 %, the sign
  of the RTL's LLR agrees with the float model's on at least 99.5 % of the
  layer's bits (an LLR of zero counts as positive);
* the SINR that the record reports for each layer is within 0.5 dB of the
  float model's.

The testbench's own checks against the fixed-point model also apply to these
cases, and a case fails when they fail.

.. list-table:: Accuracy sweeps
   :header-rows: 1
   :widths: 26 44 30

   * - Target
     - SNR points and channels
     - Size
   * - ``make accuracy-test`` (CI)
     - the SNR points of each definition: 0, 10, 20 and 30 dB for
       ``two_layers`` and ``four_layers``, 10, 20 and 30 dB for
       ``four_layers_qpsk``, 20 and 30 dB for ``four_layers_16qam``
     - 24 PRBs, one channel draw, 13 cases, about 11 s
   * - ``make accuracy``
     - 0 to 30 dB in steps of 2 dB, all four definitions
     - 96 PRBs, three channel draws, 192 cases, about 15 minutes to write
       the cases and 12 minutes to run them at a load of about 30
   * - ``make llr-ratio``
     - 0, 10 and 20 dB, the two-layer channel with each of QPSK, 16QAM, 64QAM
       and 256QAM
     - 24 PRBs, one channel draw

The LLR magnitude ratio is the sum of the RTL's LLR magnitudes over the sum of
the float model's, over both layers and over the bits whose float LLR lies
inside ±127, because the float model does not clamp. At 20 dB every QPSK LLR
of the float model lies beyond the 8-bit range, so no ratio can be seen there.

.. list-table:: RTL LLR magnitude over the float model's, with the LLRs counted (``make llr-ratio``)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Modulation
     - 0 dB
     - 10 dB
     - 20 dB
   * - QPSK
     - 1.000 (13824 LLRs)
     - 1.000 (903 LLRs)
     - no unclipped LLR
   * - 16QAM
     - 1.000 (27645 LLRs)
     - 1.000 (19741 LLRs)
     - 0.996 (426 LLRs)
   * - 64QAM
     - 0.998 (41472 LLRs)
     - 0.999 (35666 LLRs)
     - 0.999 (14985 LLRs)
   * - 256QAM
     - 0.989 (55296 LLRs)
     - 1.002 (47033 LLRs)
     - 0.998 (27533 LLRs)

A pooled ratio hides the rounding of single gains. It moved by at most 0.005
when the integer gain of the earlier design was replaced by the 12-bit mantissa
and exponent, and the unit bench of ckd_llr checks the gain bit for bit at its
corners.

Low-power rules
---------------

The rule that unused antenna and layer lanes hold their multiplier operands is
checked by assertions that compare each operand register with its value one
cycle before, in every cycle after a cycle in which its lane was disabled.
Where one multiplier serves several lanes in turn, the rule is taken to mean
that the multiplier is never loaded with a disabled lane's values. The
assertions run in the unit benches and at the top level, and each unit bench
runs jobs with fewer antennas and layers than the maximum. Mutants m50,
m55 to m57 and m60 to m64 each remove one of these enables.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Operands checked
   * - ``ckd_fint`` ``window_held``
     - every FIR window cell of a disabled antenna and layer lane holds
   * - ``ckd_fint`` ``filtered_held``
     - the filtered estimate of a disabled layer, the sample of its ramp
       restore, holds
   * - ``ckd_fint_ramp`` ``factor_held``
     - both ramp factors of a disabled layer hold
   * - ``ckd_tint`` ``operands_held``
     - each antenna slot of the correlation and power multipliers changes only
       when an enabled lane is loaded, so a disabled layer's slots hold for the
       whole job
   * - ``ckd_wgt_build`` ``layer_multiplier_held``
     - the three product registers of a disabled layer's multiplier hold
   * - ``ckd_wgt_build`` ``lane_operand_held``
     - the channel operand of a disabled lane keeps its value or is cleared,
       and never takes that lane's channel value
   * - ``ckd_wgt_subst`` ``enabled_layer_multiplied``
     - the complex multiplier of a lane is loaded for enabled layers only
   * - ``ckd_wgt_subst`` ``enabled_layer_paired``
     - the pair multipliers of a lane are loaded for enabled layers only
   * - ``ckd_wgt_subst`` ``pair_operand_held``
     - the z operands of a disabled layer's pair multipliers hold
   * - ``ckd_wgt_out`` ``enabled_layer_reciprocal``
     - the output stage's reciprocal is loaded for enabled layers only
   * - ``ckd_wgt_out`` ``enabled_layer_multiplied``
     - the output stage's SINR multiplier is loaded for enabled layers only
   * - ``ckd_ls`` ``g_slope_held``
     - the timing slope of a disabled layer
   * - ``ckd_ls`` ``g_held``
     - the ramp phase and rotator operands of a slot whose layers are
       unused, and the operands and products of each unused antenna rotator
   * - ``ckd_cov_resid`` ``g_held``
     - the residual pipeline of a disabled antenna, the layer 0 product
       operands and products of a disabled lane, and the pilot terms of the
       other disabled lanes
   * - ``ckd_cov`` ``g_held``, ``g_pair_held``
     - the squares of a disabled antenna and the pair products that include one
   * - ``ckd_llr`` ``g_held``
     - the input registers and the demapper's multiplier operands and
       products of a disabled layer
   * - ``ckd_eq`` ``disabled_antenna_held``, per antenna
     - the grid sample, its registered copy and the I + Q and Q − I sums that
       the weight apply multiplies
   * - ``ckd_eq`` ``disabled_antenna_layer_held``, per antenna and layer
     - the antenna's weight operand and its three weight-apply products
   * - ``ckd_eq`` ``disabled_layer_held``, per layer
     - the layer's weight operands, weight-apply products, the operands and
       products of the bias removal and of the derotation

The ckd_wgt_ldl assertion ``unused_antenna_not_issued`` and the ``g_held``
assertions of ckd_dmrs_cinit and ckd_dmrs_gold check the same rule in those
modules.

ckd_tdec serves the one layer of a DFT-s-OFDM job and has no antenna or layer
lanes, so it has no such assertion. Mutant m50 removes the antenna enable of
the weight operand register in ckd_eq, and the ckd_eq unit bench, which runs
jobs with fewer than four antennas and layers, kills it through
``disabled_antenna_layer_held``.

Mutant rows m55 (ckd_ls), m56 (ckd_cov_resid) and m57 (ckd_llr) each enable
one operand register of an unused lane, and the unit benches, which run jobs
with fewer layers and antennas than the maximum, kill them through these
assertions.

Formal proofs
-------------

``make formal`` runs SymbiYosys on reduced configurations. Each property is
an immediate assertion in a wrapper under ``dv/formal`` and, where it is a
property of the RTL alone, the same property is a concurrent assertion in the
RTL that runs in every simulation. A proof passes only when SymbiYosys reports
PASS. A proof that times out or stops short of its depth fails.

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - Proof
     - Property
     - Configuration, depth and cuts
     - Last run
   * - ``dmrs_jump`` jump
     - jump-ahead equals serial stepping for any x2 state
     - ckd_dmrs_jump alone, start offsets below 64, bounded to depth 84, which
       completes every offset in that range; nothing cut
     - PASS, both tasks in 2 min 17 s (``make formal``)
   * - ``dmrs_jump`` table
     - stage 0 is one step and stage k+1 is stage k applied twice, for both
       matrix tables
     - unbounded (the map is linear, so the 31 unit vectors cover every
       state); nothing cut
     - with the jump proof
   * - ``dma`` read
     - one response per read burst and per ID (descriptor, grid and
       sequence), unexpected responses flagged exactly, every response beat
       delivered to its client in the cycle after the bus, an error response
       on grid or sequence data reported once, at most MaxReads outstanding,
       no 4 KB crossing
     - ckd_dma_read, IdWidth 2, MaxReads 4, two antennas, unbounded (abc
       pdr); nothing cut
     - PASS, the six read, write, order, once and cover tasks in 31 s
       (``make formal-ci``)
   * - ``dma`` write
     - one response per write burst, unexpected responses flagged exactly, at
       most MaxWrites outstanding, no 4 KB crossing
     - ckd_dma_write, MaxWrites 2, one layer, 4-beat bursts, unbounded (abc
       pdr); nothing cut
     - with the read proof
   * - ``dma`` write order
     - W never ahead of AW
     - ckd_dma_write as above, bounded to depth 14
     - with the read proof
   * - ``dma`` write once
     - each LLR beat address written at most once per job, with the
       invariants listed under `Write-once proof`_
     - ckd_dma_write as above; unbounded (k-induction to depth 2, smtbmc with
       yices); nothing cut
     - PASS in 9 s, with the read proof
   * - ``cmd`` prove
     - ring order, nothing lost or duplicated, abort, fatal error, one job at
       a time and the completion ring, as listed under `Job queue proof`_
     - ckd_cmd alone with QueueDepth 2, one antenna, one layer and rings of up
       to four entries; unbounded (abc pdr on the conjunction); queue RAM
       data, the decoder's answer and the end of the coefficient copy cut
     - PASS in 13 min 38 s at a load of about 20 on eight cores, with
       ckd_dma free to take any number of descriptor fetches; about 70 s of
       the run build the model (``make -C dv/formal/cmd formal``)
   * - ``cmd`` cover
     - the proof's assumptions allow an OK record, an ABORTED record of a
       queued job and of the running job, an abort miss, a full queue and a
       fatal error that ends idle
     - the configuration above, bounded to depth 60 (smtbmc with yices)
     - PASS, every cover reached by step 46, in 10 min 47 s at a load of
       about 20 (``make -C dv/formal/cmd formal``)
   * - ``ls``, ``fint``, ``dmrs_gate`` and ``dma_grid`` prove
     - the gate lemmas of ckd_ls, ckd_fint, ckd_dmrs and ckd_dma_gather, as
       listed under `Unit lemmas`_
     - each unit alone in the gate configuration with every input free;
       unbounded (abc pdr on the conjunction, and k-induction to depth 8 with
       smtbmc and yices for ckd_dma_gather); products and memory reads cut
       except the flop rings of ckd_fifo
     - PASS, see `Unit lemmas`_ (``make formal``)
   * - ``ls``, ``fint``, ``dmrs_gate`` and ``dma_grid`` cover
     - the assumptions of each lemma proof allow every output handshake of
       the unit and a return to idle after one
     - as above, bounded to depth 40 (smtbmc with yices)
     - PASS, with the prove tasks
   * - ``top`` gate
     - no inter-unit stream is valid while its consumer's clock enable is low
       (the 22 streams of ckd_top), each assertion a task of its own
     - ckd_top with one antenna, one layer, MaxPrbs 2, a two-entry queue,
       MaxReads 2 and MaxWrites 2; each assertion unbounded (abc pdr, 300 s
       each), then the rest together to depth 1,000 (abc bmc3, 1,200 s),
       which covers a one-PRB job from reset to its record; products and RAM
       macro reads cut, the FIFOs kept
     - FAIL: the seven assertions that gate_inv leaves open end undecided
       at pdr frames 16 to 34 at their limit, and the bounded task stops at
       frame 80 of 1,000 at its limit, 45 minutes in all (``make -C
       dv/formal/top formal-gate``). With gate_inv and est_chain below, 17
       of the 22 are proved unbounded
   * - ``top`` completion
     - the record of a one-PRB job is written within 1,100 cycles of the
       doorbell
     - ckd_top as above but with MaxPrbs 1, on a memory whose every wait ends
       after at most 2 cycles; every descriptor with one PRB, one antenna, one
       layer, CP-OFDM and slot sequence 0 whose LLR arrays lie outside the
       completion ring; bounded to depth 1,132 (abc bmc3), which decides the
       property (see below); RAM reads and products cut except those that
       steer the job
     - FAIL: not decided in four runs, listed under `Deciding the
       completion bound`_. The best, abc bmc3 with a 16 GB limit, passed
       frames 0 to 1,128 and ran out of memory in the check of frame 1,129
       after 4 min 23 s at 13.2 GB resident (``make -C dv/formal/top
       formal-completion``)
   * - ``top`` gate_inv
     - 15 of the 22 gate assertions, with the invariants of Gate
       invariants below
     - the gate configuration and harness; unbounded (k-induction to depth
       6, smtbmc with yices); products and memory reads cut except the
       control FIFOs
     - PASS in 2 min 50 s after the model build, 9 min 49 s in all at a
       load of about 25 on eight cores
       (``make -C dv/formal/top formal-inv INV_TASKS=gate_inv``)
   * - ``top`` gate_rest
     - the other 7 gate assertions
     - as gate_inv, with all that gate_inv proves assumed; unbounded (abc
       pdr)
     - FAIL: undecided at its 1,800 s limit, at pdr frame 36 with none of
       its 8 assertions proved (``make -C dv/formal/top formal-inv``)
   * - ``top`` est_chain
     - the gate assertions on grid_est and ls, with the invariants of
       `Estimation streams`_
     - as gate_inv, with the unit lemmas and all that gate_inv proves
       assumed; unbounded (k-induction to depth 6, smtbmc with yices)
     - PASS in 1 min 13 s, peak 0.17 GB, after a model build of 6 min 25 s
       (``make -C dv/formal/top formal-est``)
   * - ``top`` est_cover
     - the assumptions of est_chain admit a grid entry taken by ckd_ls and an
       LS estimate taken by ckd_fint
     - as est_chain, bounded to depth 100 (smtbmc with yices)
     - FAIL: neither cover reached; no trace up to step 77, then the
       1,500 s limit in step 78, 0.18 GB (``make -C dv/formal/top
       formal-est``)
   * - ``top`` est_lemmas
     - the seven gate assertions that gate_inv leaves open
     - as est_chain, without its invariants; unbounded (abc pdr)
     - FAIL: undecided at its 1,200 s limit, at pdr frame 20 with none of
       the seven proved, 0.33 GB, in a run with the first two lemmas of each
       unit only (``make -C dv/formal/top formal-est``)

The top-level proofs run ckd_top as it is built, with its own control path.
The harness under ``dv/formal/top`` supplies the memory, the register writes
and the reset, and touches the design only at the ports of ckd_top and, for
the gate property, at the stream nets between its units. The memory serves one
read burst and one write burst at a time, in order, with OKAY responses. Its
read data is free on every beat, except that a descriptor read returns a
descriptor that the harness restricts as stated above, and every handshake
waits a free number of cycles up to the memory's limit. In the gate proof each
descriptor read returns a new free descriptor. In the completion proof the
descriptor is drawn once, in reset, so every beat of the fetch comes from the
same descriptor. The register script sets the completion ring base, both rings
to two entries, the JOB_DONE and JOB_ERROR interrupts, CTRL.ENABLE and then
DRING_PROD to 1, which is the doorbell. In the gate proof the script is
followed by writes of free data, at free times, to ABORT, CTRL, DRING_PROD,
SLOT_READY and CRING_CONS, so that one run can complete several jobs. The harness excludes DFT-s-OFDM descriptors, but the gate_inv
model cuts the job queue RAM of ckd_cmd, so its jobs are free and reach the
sequence path as well. Each clock gate becomes a clock enable of the flip-flops and
memory write ports behind it (``formalff -declockgate`` and
``dv/formal/top/declock_memory.py``), so the model has one clock.

The completion monitor counts cycles from the doorbell, which is the cycle of
the DRING_PROD write response. It takes the record as written when the memory
returns the write response of a burst into the completion ring, and the
assertion fails when the count reaches the bound without one. A proof
therefore shows that the record's write response returns at most 1,100 cycles
after the doorbell. The LLR arrays of all four streams are kept outside the
ring, so that no LLR burst can be taken for the record. The completion bound
has no concurrent assertion in the RTL, because it depends on the memory's
latency. The wait limit of 2 cycles is the harness's choice.

The completion harness has no free register writes, and the register
responses of ckd_cmd depend on no free input, so the doorbell falls in BMC
step 28 in every trace. abc bmc3 confirms this: up to frame 1,128 it
settles every frame without a SAT call, because the count is a constant there.
The harness simulation rings the doorbell in cycle 28 in every run as well.
The assertion can therefore fail only in one frame, 1,129 as abc counts them,
and a BMC run to depth 1,132 decides the property for every descriptor and
memory timing that the harness allows. No induction is needed.

The ``cover`` task of ``dv/formal/top/completion.sby`` (smtbmc with yices, run
by hand and not by ``make formal``) checks that the assumptions admit a job.
Its shortest trace reaches ``record_reached`` at step 71 (PASS in 20 min 23 s,
3.2 GB). The descriptor in it fails validation on its symbol range and
completes with status INVALID, its record written 41 cycles after the
doorbell. The harness allows such descriptors, and the bound covers them too.

Deciding the completion bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The property is undecided. The model has 12,520 latches, 155,015 AND gates and
23,675 inputs in the AIGER form that abc reads, and the one check that decides
it unrolls 1,129 frames. The runs below were made on a machine of 24 GB shared
with other jobs, each under a memory limit. A run that ends at its limit, out
of memory or stopped is counted as undecided.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Engine (task of ``completion.sby``)
     - Limit
     - Result
   * - abc bmc3 (bmc)
     - 9 GB
     - frames 0 to 1,128 passed in 30 s without a SAT call, then out of
       memory in the check of frame 1,129 after 2 min 47 s (``make formal``)
   * - abc bmc3 (bmc)
     - 16 GB
     - the same, out of memory after 4 min 23 s at 13.2 GB resident
       (``make -C dv/formal/top formal-completion``)
   * - abc scorr, dc2, then bmc3 (reduced)
     - 7 GB
     - the signal correspondence pass, which was to shrink the model before
       the unrolling, had not ended after 24 min at 0.12 GB and was stopped
       with no frame checked; 25 min 3 s in SymbiYosys
   * - abc pdr (pdr)
     - 3.5 GB
     - at its 1,200 s limit at frame 46, far short of the 1,129 frames that
       the count needs, with no property proved; peak 0.55 GB

Neither of the two routes that could decide the property within the machine's
memory has been built. A bound per phase, each proven unbounded with a counter
that starts with its phase, needs the invariants that make each phase's bound
inductive. The phase bounds are derived below, but none is proven. A smaller deciding model was tried only through abc's
own reductions (task reduced). The cut already frees every memory read and
product that does not steer the job, and the queue and both rings have two
entries, so a smaller model needs units of the datapath replaced by
abstractions of their timing.

``make -C dv/formal/top formal-completion`` runs the bmc task under the limit
``COMPLETION_LIMIT`` (7 GB by default). The reduced and pdr tasks are run by
hand with ``sby -f completion.sby <task>`` under ``prlimit``.

Phases of the job
~~~~~~~~~~~~~~~~~

The bound comes from the phases of the job below, for the heaviest descriptors
of the harness (up to four DMRS positions or two double-symbol positions, up
to 14 data symbols, 256QAM, data on the DMRS symbols) with every wait at its
limit of 2 cycles. At that limit the memory model takes an AR or AW handshake
at most 2 cycles after the channel is free, returns each read beat at most 4
cycles after the handshake or the beat before, takes each W beat at most 3
cycles after the one before and answers the last W beat in the next cycle.
One read burst and one write burst are served at a time, so the next AR
handshake of a queued burst follows the last beat of the one before by at most
3 cycles.

The first row and the record depend only on the wait limit and are reached in
every traced run with every wait at its limit, and the second is fixed from
reset. The middle three are derived from the RTL in the tables that follow,
from pipeline depths, frame lengths, FIFO and buffer sizes and the wait limit.
A few fixed latencies, of paths with no stall input at that point, were taken
from a trace and not counted stage by stage: the drain of ckd_tint, the finish
of ckd_cov, the two responses of the solve, the column write of ckd_fint and
the report read of ckd_llr. The weights and detection rows are therefore
partly traced. The derivation of pass 2 takes from the second row that pass 1 has ended
before pass 2 starts, which is traced and not derived. The bound adds 36
cycles (3.4%) to the sum of 1,064.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Phase
     - Cycles
     - Reason
   * - doorbell to the job's start
     - 52
     - one 8-beat descriptor burst whose address waits at most 2 cycles and
       whose beats take at most 4 cycles each, then the queue load (10) and
       the decode (3)
   * - start to the first gather of pass 2
     - 294
     - pass 2 waits for the copy of the job's FIR coefficient bank (112
       cycles), which starts only once the coefficient RAM has been cleared in
       the 256 cycles after reset, so pass 2 starts 346 cycles after the
       doorbell in every run; pass 1 has ended by then (at most 179 cycles
       after the doorbell in the traced runs)
   * - pass 2, to the last channel estimate
     - 112
     - derived: four segments read at the wait limit, the DMRS preparation
       of each position, ckd_ls and the tail of ckd_fint
   * - weights, to the last segment header
     - 336
     - derived, partly traced: four solves through the 28-cycle and
       32-cycle frames of ckd_wgt, the last one held for the weight bank
       that ckd_eq releases
   * - detection, to the last LLR write response and the report
     - 257
     - derived, partly traced: 168 REs through ckd_eq, the report, the
       packer and the last two LLR bursts
   * - record
     - 13
     - flush, finish and build, then an AW handshake and two W beats of at
       most 3 cycles each, and the write response
   * - sum
     - 1,064
     -

The derived figures were checked against the harness simulation with every
wait at its limit, run once on each of the 7,112 descriptors of its sweep
(every DMRS configuration with 256QAM, the widest symbol stride and grid rows
placed across a 4 KB boundary). The largest figures were 112 cycles for pass
2, 329 for the weights and 245 for detection, each within its derived bound.
Every third descriptor was run again with the layer in each other CDM group
without data (1,841 runs), and every seventh once with no waits and once with
random waits (2,032 runs), and neither set exceeded those figures. The runs
used a build of that simulation with phase monitors, which no make target
runs.

Pass 2
^^^^^^

Pass 2 runs from the cycle in which ckd_cmd_seq loads the first gather of
pass 2 to the transfer of the channel estimate marked ``last_of_est`` into
ckd_tint. Its four segments of 12 REs (one per position, or two per
double-symbol position) are read as spans of at most 3 beats, and a span that
crosses a 16-beat boundary is split, so the pass reads at most 12 beats in 8
bursts. The lane buffer (64 beats) and the segment FIFO (16) hold the whole
pass, so the reads never wait for ckd_ls.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Stage
     - Cycles
     - Source
   * - gather command to the first AR handshake
     - 12
     - command register, gather stages a to e, span FIFO, lane cursor, burst
       register and AR register (ckd_cmd_seq, ckd_dma_gather, ckd_dma_lanes,
       ckd_dma_read), then 2 cycles of wait
   * - the 8 bursts
     - 69
     - 12 beats of 4 cycles and 7 gaps of 3 cycles between bursts; the next
       burst is queued in the AR register while one is in flight
       (``MaxReads`` 2)
   * - last beat to the last RE taken by ckd_ls
     - 10
     - read register, buffer write and read, head register, then at most 8
       REs of the beat at one per cycle
   * - last RE to ``last_of_est``
     - 21
     - 9 stages and the emit register of ckd_ls and its skid (11), the LS
       input register of ckd_fint (1), then the zero pushes up to the one
       that opens the last estimate's column (4 in type 2, where the first
       zero push opens none, 3 in type 1), and that column's issue,
       product, two adder-tree stages and output register (5)
   * - sum
     - 112
     -

The DMRS pilots do not lengthen the pass. ckd_dmrs prepares one position at a
time, 21 cycles from taking a command (c_init 3, jump 15, done and ready
flags 3), and hands each position over once the one before has been emitted;
its first pilot reaches ckd_ls 3 cycles after the hand-over. The first two
positions are prepared before pass 2 starts. Segment 0 is read by cycle 27
and taken by cycle 37, so positions 1, 2 and 3 are handed over by cycles 35,
56 and 77, and the last RE is taken by cycle 91, the same cycle that the reads
allow. ckd_ls does not stall on its outputs, because ckd_fint spends at most
9 cycles per position on its LS values and 3 zero pushes while ckd_ls takes 12
REs, and the residual buffer of ckd_fint holds 128 entries. Every figure
counts from the first gather of pass 2.

Weights
^^^^^^^

The weights phase runs from ``last_of_est`` to the transfer of the last
segment header into ckd_eq. One PRB gives one solve per segment, and a job
has one segment per position with data. Each solve passes the build (a load
cycle and 23 steps), three LDL frames of 28 cycles, two substitution frames of
32 cycles and the output stage (14 steps from its load, the done flag, 3 more
cycles while ckd_eq writes the four layer words, and the header). A stage
takes a new solve only at its own frame end, and the substitution frame is the
longest, so the solves leave 32 cycles apart. The build (25 cycles per solve)
and the LDL frames (28) keep ahead of it.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Stage
     - Cycles
     - Source
   * - ``last_of_est`` to the first response pair
     - 42
     - the later of ckd_tint (drain of 18 cycles plus one sweep cycle per
       position, then 13 for the response) and ckd_cov (the last residual
       at most 16 cycles after ``last_of_est``, 11 to finish the statistics,
       15 for the response)
   * - first solve, build to header
     - 191
     - build 24, LDL 84, substitution 64, output 19 (ckd_wgt_build,
       ckd_wgt_ldl, ckd_wgt_subst, ckd_wgt_out)
   * - three more solves, to the last header
     - 103
     - 96 at one substitution frame each, but the fourth solve uses the weight
       bank of the second and waits for ckd_eq to release it: the data of
       segments 1 and 2 (at most 7 symbols) enter ckd_eq one RE per cycle
       from the first header (84), the release leaves the 11-stage pipeline
       (13) and the output stage then takes 6 cycles to its header
   * - sum
     - 336
     -

The last column of the last position is written at most 3 cycles after
``last_of_est``, and the residuals that wait for it (at most 12, or 24 for a
double-symbol position) then leave ckd_fint one per cycle through its two
output stages, which gives the 16 cycles above. The third solve waits for
segment 1 (at most 5 symbols), which puts its header at most 79 cycles after
the first and the fourth's at most 98, both earlier than the bank release
allows. The other position counts are shorter. Three positions give at most 42
+ 191 + 91 (the third solve waits for segment 1, at most 6 symbols), and one
or two positions, double-symbol ones included, give at most 54 + 191 + 32,
because the last residual of a double-symbol position comes at most 28 cycles
after ``last_of_est``. ckd_eq never waits for the data reads here, because
the data gathers start at ``last_of_est`` and 7 symbols are read within 138
cycles, long before the first header. The LLR writes do not stall
ckd_eq either, as shown under Detection.

Detection
^^^^^^^^^

Detection runs from the last segment header to the cycle in which ckd_cmd_seq
has both the write response of the last LLR burst and the report. The
heaviest case is a job with one position and 14 data symbols, whose 168 REs
all enter ckd_eq after the header. With more positions, fewer REs are left
at the last header, because ckd_eq takes the data of each earlier segment from
that segment's own header on. After the last header every weight bank is
complete, and ckd_eq takes one RE per cycle. Its data are
always read in time. The reads start at ``last_of_est``, at least 223 cycles
before the header, and return a symbol every 18 cycles at most, so with 12
cycles per symbol in ckd_eq they stay ahead for more than 30 symbols. The LLR writes keep up as well: at 256QAM
a beat fills every 4 cycles or more slowly, a 16-beat burst takes at most 52
cycles on the bus, and the 32-beat stream buffer never rises to its limit of
28 beats, so ckd_dma_pack always has room.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Stage
     - Cycles
     - Source
   * - header to the last RE taken by ckd_eq
     - 168
     - 14 symbols of 12 REs, one per cycle from the cycle after the header
   * - last RE to the last transfer into ckd_llr
     - 22
     - the 11 stages and output skid of ckd_eq, then the eight steps in which
       the report of ckd_llr reads the job's sums before it takes the last
       transfer (traced)
   * - last transfer to the end of packing
     - 11
     - the 6 stages and skid of ckd_llr, the packer's placing register and
       its flush (ckd_llr, ckd_dma_pack; traced)
   * - end of packing to the commit
     - 56
     - the full burst issued with the beat before the last can still hold
       the bus for 52 cycles (AW 3, 16 W beats of 3, the response); the last
       burst then takes an AW handshake, its W beats and the response, and
       the response reaches ckd_cmd_seq 3 cycles later
   * - sum
     - 257
     -

The report is taken 7 cycles after the last transfer into ckd_llr, before
the commit, so it does not lengthen the phase.

Pass 2 alone
^^^^^^^^^^^^

Pass 2 has the shortest bound, so it was the phase tried as a proof of its
own. The ``phase`` task of ``dv/formal/top/completion.sby`` (``make -C
dv/formal/top formal-phase``, memory limit ``PHASE_LIMIT``, 5 GB by default,
not part of ``make formal``) runs on a model of the completion harness in
which ``fv_phase_check.sv`` takes the place of the record assertion. Its
counter starts with the first gather of pass 2 that ckd_dma takes, which is
at least one cycle after ckd_cmd_seq loads it, and the assertion fails when
the count reaches 112 without ``last_of_est``. A second assertion requires
that gather within 380 cycles of reset in every job that has taken a gather
of pass 1, so a run of abc bmc3 to depth 500 decides the bound for every
descriptor and memory timing that the harness allows. The model has 9,567
flip-flops after the cut.

The one run so far, made by hand with the command of that target and a start
assertion that every job had to meet, did not decide the bound. abc bmc3 passed frames 0 to 385 at 3.6 GB resident and
found a counterexample to the start assertion in frame 386 after 16 min 33 s.
The descriptor in it was not read out, because the replay of the trace was
stopped. A descriptor that fails validation completes without any gather, and
the harness admits such descriptors, so the start assertion now applies only
to a job that has taken a gather of pass 1. The task has not been run since
that change, and the pass 2 bound is not proven.

Gate proof
~~~~~~~~~~

Each of the 22 assertions of ``fv_gate_check.sv`` is a task of its own in
``dv/formal/top/gate.sby``, which deletes the other 21 from the model. The
cone does not shrink with them. Every clock enable of ckd_cmd_seq depends on
the unit's own idle flag and on phase flags that the streams of other units
set, so the cone of any one assertion is the whole control model, and each
task proves a single property on that model. ``make -C dv/formal/top
formal-gate`` runs the tasks named in ``GATE_ASSERTIONS`` two at a time
(``GATE_JOBS``), each with abc pdr and a limit of 300 s. By default these are
the seven that gate_inv leaves open, and the table below comes from a run with
all 22 named. If any assertion is left undecided, the bounded task
then runs abc bmc3 on all 22 to depth 1,000 with a limit of 1,200 s. The proof
passes only if every assertion is proved unbounded or the bounded task reaches
its depth.

The depth is that of a whole one-PRB job. The register script has no free
waits, and its doorbell comes in cycle 28 of every run. In the harness
simulation (``make formal-sim``) the longest of 23,124 one-PRB jobs wrote its
record 955 cycles after the doorbell, so a depth of 1,000 reaches the record
of every job seen there, with 17 cycles to spare. The 955 cycles are a
measurement and not a bound, and the completion bound takes their place once
it is proved. Two-PRB jobs, which the gate harness also allows, take longer
and are covered only in part. The bounded task runs on the full gate harness,
with the free writes to ABORT, CTRL, DRING_PROD, SLOT_READY and CRING_CONS and
the flush windows they open.

Each task spends about 45 s building its model, and the limit of 300 s
counts from the start of the task, so pdr itself has about 250 s. The run
below was made with ``make -C dv/formal/top formal-gate`` and all 22 named, on
a machine shared with other formal jobs and on the harness before CRING_CONS
joined its free writes. On the current harness the seven that gate_inv leaves
open ended at pdr frames 20 (grid_est), 19 (pilot), 21 (slope), 34 (ls), 16
(resid), 23 (resid_est) and 20 (chan), each at its 300 s limit.

.. list-table::
   :header-rows: 1
   :widths: 25 30 30 15

   * - Assertion
     - Stream
     - Result
     - Wall time
   * - ``gather_clocked``
     - ckd_cmd to ckd_dma
     - proved unbounded at pdr frame 7
     - 99 s
   * - ``desc_req_clocked``
     - ckd_cmd to ckd_dma
     - proved unbounded at pdr frame 2
     - 107 s
   * - ``record_clocked``
     - ckd_cmd to ckd_dma
     - proved unbounded at pdr frame 2
     - 94 s
   * - ``pilot_cmd_clocked``
     - ckd_cmd to ckd_dmrs
     - proved unbounded at pdr frame 7
     - 95 s
   * - ``seq_fill_clocked``
     - ckd_dma to ckd_dmrs
     - proved unbounded at pdr frame 19
     - 87 s
   * - ``grid_est_clocked``
     - ckd_dma to ckd_ls
     - undecided at pdr frame 25
     - 302 s
   * - ``pilot_clocked``
     - ckd_dmrs to ckd_ls
     - undecided at pdr frame 19
     - 302 s
   * - ``slope_clocked``
     - ckd_fint to ckd_ls
     - undecided at pdr frame 32
     - 302 s
   * - ``ls_clocked``
     - ckd_ls to ckd_fint
     - undecided at pdr frame 17
     - 302 s
   * - ``resid_clocked``
     - ckd_ls to ckd_fint
     - undecided at pdr frame 23
     - 302 s
   * - ``resid_est_clocked``
     - ckd_fint to ckd_cov
     - undecided at pdr frame 32
     - 301 s
   * - ``chan_clocked``
     - ckd_fint to ckd_tint
     - undecided at pdr frame 17
     - 302 s
   * - ``chan_req_clocked``
     - ckd_wgt to ckd_tint
     - undecided at pdr frame 14
     - 302 s
   * - ``chan_rsp_clocked``
     - ckd_tint to ckd_wgt
     - undecided at pdr frame 21
     - 302 s
   * - ``cov_req_clocked``
     - ckd_wgt to ckd_cov
     - undecided at pdr frame 37
     - 302 s
   * - ``cov_rsp_clocked``
     - ckd_cov to ckd_wgt
     - undecided at pdr frame 23
     - 302 s
   * - ``weights_clocked``
     - ckd_wgt to ckd_eq
     - undecided at pdr frame 18
     - 303 s
   * - ``grid_data_clocked``
     - ckd_dma to ckd_eq
     - undecided at pdr frame 25
     - 302 s
   * - ``eq_llr_clocked``
     - ckd_eq to ckd_llr
     - undecided at pdr frame 27
     - 302 s
   * - ``eq_tdec_clocked``
     - ckd_eq to ckd_tdec
     - undecided at pdr frame 19
     - 302 s
   * - ``tdec_llr_clocked``
     - ckd_tdec to ckd_llr
     - undecided at pdr frame 19
     - 302 s
   * - ``llr_clocked``
     - ckd_llr to ckd_dma
     - undecided at pdr frame 14
     - 301 s

The five proved assertions are those on the descriptor request, the record
request and the gather and pilot commands, which ckd_cmd raises only inside
windows that also open the consumer's gate, and the one on the sequence fill,
which stays idle because DFT-s-OFDM descriptors are excluded. The other 17
need invariants that tie one unit's pipeline to another unit's idle flag and
to the phase flags of ckd_cmd_seq, and pdr, stalled at frames 14 to 37, found
none of them within its limit. The bounded task reached frame 86 of 1,000 in
its 1,200 s, with each frame then taking about 145 s and the time still
growing (frame 80 on the harness with the CRING_CONS writes), so a whole job is far out of reach for BMC on this model. No cover
trace of a record write was made on the formal model for the same reason. The
proof therefore fails, and on this model alone "no valid reaches a gated
unit" is proved only for the four streams out of ckd_cmd and the sequence
fill. gate_inv and est_chain below prove 17 of the 22 streams.

Cuts
~~~~

Before SymbiYosys reads a model, ``cut_gate.ys`` or ``cut_completion.ys`` and
then ``cone.ys`` reduce it. A cut point (yosys ``cutpoint``) replaces the output
of a cell with a value that is free in every cycle. The reduced model can
therefore do everything the design can do, and a proof on it holds for the
design, while a counterexample may be spurious and must be checked on the
design. After the cuts, everything outside the cone of the assertions and
assumptions is removed, first cell by cell and then, once the memories left
are mapped to flip-flops and every cell is split into gates, bit by bit.

Stored data and products feed control in a few places. The job queue RAM of
ckd_cmd_ring holds the descriptor head. The FIFOs of ckd_dma hold the read
order, the descriptor beats, burst spans, segments, commands, write bursts, W
beats and write responses.
The residual FIFO of ckd_fint_resid holds the column and pass-end flags that
pace the residual stream. ckd_wgt carries control bits in its tag FIFO and its
LDL arrays, and ckd_tdec keeps its entries in a FIFO. ckd_ls, ckd_fint,
ckd_fint_resid and ckd_cov find a subcarrier's PRB, and ckd_fint a position's
first pilot, through a product. The gate proof cuts the products and the RAM
macros other than the residual FIFO, which only adds behaviours, and keeps
every memory built of flip-flops, which holds all of the FIFOs, the queue RAM
and the LDL arrays above. A first gate model also cut the FIFO contents. On it
a free pass tag from the segment FIFO of ckd_dma_gather can send an estimation
beat to ckd_ls after estimation has ended, so most of its assertions could
never be proved there. The completion proof cannot cut any of these, because a
free flag can stop a job. With every RAM read and product cut, the free values left in the
cone of the completion assertion came from the job queue, the flop FIFOs of
ckd_dma, the tag FIFO and the pivot exponent array of ckd_wgt, the residual
FIFO, the tables that yosys builds from case statements, the four products
that find a PRB or a first pilot, and the entry FIFOs and the length product
of ckd_tdec. ``cut_completion.ys`` keeps all of these but the ckd_tdec ones,
which stay idle because DFT-s-OFDM descriptors are excluded, and cuts every
other RAM read and product, none of which reached the cone in the model with
every read and product cut. The memory selects the descriptor beat with a
multiplexer and not with a shift by a product, so no cut reaches the
descriptor that it returns.

Each memory is collected into one cell with its write ports (yosys
``memory_collect``) before the cone is taken. The cone follows wires, and a
read port reaches the write ports of its memory only through that cell, so
without the step the write ports are removed and the contents become free.

The figures below are yosys ``stat`` counts of the models in
``build/formal_top``, all in the gate configuration but the last three. The step
times were measured on a machine shared with other jobs, the 7 s on a first
version of the gate model with the same cuts.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Model
     - Cells
     - Step time
   * - elaborated, clock gates as enables (1,460,637 memory bits in 288
       memories, 601 multipliers)
     - 38,802
     - about 18 s a BMC step (smtbmc with yices)
   * - RAM reads and products cut, cone by cell
     - 18,043
     - not run
   * - RAM reads and products cut, cone by bit (first gate model)
     - 35,010
     - about 7 s a BMC step at steps 8 to 22 (smtbmc with yices), about
       40 s a frame near frame 80 (abc bmc3)
   * - RAM macros but the residual FIFO and products cut, the other memories
       kept, cone by bit (``top`` gate)
     - 60,992
     - about 10 s a frame near frame 70 and 145 s near frame 86 (abc
       bmc3)
   * - RAM macros but the residual FIFO cut, the other memories and the
       products kept, cone by bit (completion configuration with MaxPrbs 2)
     - 70,495
     - not run as BMC
   * - completion configuration with MaxPrbs 1 and the earlier memory, every
       RAM read and product cut, cone by bit
     - 41,570
     - BMC check at depth 429 (abc bmc3) undecided after 10 minutes at
       2.6 GB
   * - completion configuration with MaxPrbs 1, cut as stated above, cone by
       bit (``top`` completion)
     - 60,212
     - frames 0 to 1,128 in 30 s without a SAT call (abc bmc3); the
       check of frame 1,129 ran out of 9 GB after 2 min 47 s

The gate model has 8,549 flip-flops and the one-PRB completion model 12,513.
No bounded run reaches the several hundred cycles of a small job on the gate
model at the step times above.

On the completion property with a bound of 2,000 and MaxPrbs 2, pdr reached
frame 49 in about 9 minutes, because it has to find an invariant that ties the
count to the job's progress through every unit. The proof is therefore a BMC
run. abc bmc3 passes every frame below the last without a SAT call, so the
whole cost lies in the one check at frame 1,129, whose formula unrolls the
whole job with a free descriptor and free waits. A trial with a bound of 400
on the same model gives the size of such a check: at depth 429 abc bmc3 held
4.8 GB and was still searching after 15 minutes for a job longer than 400
cycles, which every traced job is. The check at depth 1,129 unrolls 2.6 times
as many frames. The full run ran out of its 9 GB limit (``ulimit -v``) in that
check after 2 min 47 s, at 7.7 GB resident, and so did a run with the Satoko
solver after a ``dc2`` pass that took the model from 154,993 to 129,286 AND
nodes, and a run after ``dc2`` and ``scorr`` (111,982 AND nodes, 11,532
flip-flops, 17 minutes in all). Extrapolated from the trial, the check needs
about 12 GB, and its solve time is not known. A run with a 16 GB limit also
ran out of memory in that check, after 4 min 23 s at 13.2 GB resident.

An earlier trial, whose memory still selected the descriptor beat through a
product, kept every control memory but cut that product. abc bmc3 returned a
counterexample at depth 429 after 458 s and 7.1 GB, in which the job waited
in the sequencer for its slot because the descriptor beat showed slot sequence
64. The free value came from the cut, so the counterexample was spurious, and
the memory now selects the beat with a multiplexer.

Job queue proof
~~~~~~~~~~~~~~~

``dv/formal/cmd`` proves ckd_cmd alone. The harness plays firmware and every
unit around ckd_cmd. Firmware writes one register at a time, at free times and
with free data, to CTRL, STATUS, ABORT, SLOT_READY, DRING_LOG2, DRING_PROD,
CRING_LOG2 and CRING_CONS. It keeps both ring logarithms at 2 or below and
both ring bases at zero, and it never moves CRING_CONS past CRING_PROD, which
the interface chapter requires of firmware. ckd_dma takes a descriptor request at any
time, with any number of fetches in flight, returns exactly eight beats for
each in order with a free error flag, takes a record at any time and answers
it once, with or without an error. Every other input (gather and pilot readies, the
report stream, the commit, read and write error pulses, the idle and phase
flags) is free in every cycle.

Ghost state in the harness follows the interface chapter rather than the RTL. It counts the
descriptors in the block from the oldest without a record, learns of a fetch
from a new descriptor request, of a record from its write response and of a
discard from ENABLE, FATAL and the error responses that set FATAL, and marks the queued jobs that an abort names.
A job counts as running while the sequencer holds it, from its start to its
return to idle. The assertions are these.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Assertions
   * - Ring order
     - each fetch reads the next ring index after those in the block;
       STATUS.QUEUE equals the ghost count; DRING_CONS is the oldest index
       without a record plus that count whenever the block is enabled
       without FATAL or an error response, and when it is idle; the count is zero when STATUS.IDLE is set
       and when the descriptor ring registers are rewritten; every record is that of the
       oldest job in the block, in ring order
   * - Abort
     - ABORT_MISS is set exactly when the abort names no job in the block;
       ABORT_LATE only for the running job; a job marked in the queue gets no
       gather or pilot command and an ABORTED record; an ABORTED record
       belongs to a marked job or to a running job that an abort reached; the
       running job, aborted before its commit, ends ABORTED or BUS_ERROR
   * - Fatal error
     - no record request is raised after a descriptor fetch or record write
       error response while FATAL stays set, and no descriptor request is
       raised while FATAL is set
   * - One job at a time
     - every gather or pilot command and every flush belongs to the oldest job
       in the block while it runs; an OK record follows both the job's report
       and its commit
   * - Completion ring
     - CRING_PROD advances once per record written and never onto CRING_CONS,
       and the record is placed at CRING_PROD
   * - Helper invariants
     - the ghost counts match the ring's fetch and beat counters, the
       sequencer's record wait and index, and the ring's stored indices and
       abort marks

The helper invariants are assertions like the others, and pdr proves the
conjunction of all of them (``abc orpos; pdr``), so each is available to the
others in every frame. The cuts only add behaviours: the queue RAM's read data,
the decoder's computed fields and validation code, and the end of the FIR
coefficient copy are free in every cycle. The sequencer latches the decoder's
answer, so each job still keeps one answer. Indices past the end of an array
read as free values.

Each property that depends on ckd_cmd alone is also a concurrent assertion in
the RTL and runs in every simulation: ``record_of_head``,
``record_at_producer``, ``no_record_after_fatal``, ``fatal_stops_fetch`` and
``no_command_for_aborted_head`` in ckd_cmd, ``queue_in_ring_order`` and
``occupancy_bounded`` in ckd_cmd_ring and ``ok_record_after_report`` in
ckd_cmd_seq. The completion
ring property depends on the firmware rule for CRING_CONS and the abort
outcomes on the ghost marks, so they are checked only by the proof and by the
directed tests.

The proof found that a descriptor fetch error answered in the cycle in which
the sequencer builds a record let that record be raised one cycle later,
after the error, because the sequencer read only the registered FATAL bit. The
sequencer now takes the error response as well. On a copy of the RTL without
that change the proof fails on ``no_record_after_fatal`` with a 48-step trace,
and ``fatal_fetch_race``, which sweeps the error across that cycle at the top
level, fails on the same assertion in ckd_cmd.

With ckd_dma free to take any number of descriptor fetches, an earlier
version of the proof found that the ring's fetch count could pass the queue
depth and wrap, because a disable or a fatal error freed the entries of
fetches still in flight. The ring now keeps a queue entry for every dropped
fetch until its beats are back, and the proof runs without a rule on the
number of fetches in flight. The ring also took FATAL one cycle late, so a
fetch could be issued in the cycle of the error response. It now takes the
error response itself, and the ``cmd`` unit bench places the error beat in
the cycle in which ckd_dma takes a waiting fetch, with more descriptors in
the ring, for each of the eight beats (``test_fatal_fetch_race`` in
``dv/unit/cmd``). On a copy of the RTL without that change the bench fails on
``fatal_stops_fetch``.

Write-once proof
~~~~~~~~~~~~~~~~

The ``once`` task of ``dv/formal/dma/dma_write.sby`` proves that ckd_dma_write
writes each LLR beat address at most once per job. The wrapper watches one free
beat address, held constant through the run, counts the bursts accepted on AW
that cover it and clears the count at the flush that ends a job. The assertion
``llr_written_once`` fails when the count exceeds one. The packer is abstract.
It writes a beat only into room it was given, at most 16 beats per stream and
job, and nothing once it has reported the job packed, and it stays packed until
the flush. A flush comes only when the unit is idle. Each stream's LLR array
starts in a 4 KB region of its own below the records.

The count alone is not inductive. The invariants below make it so. They are
assertions of the same task and are proven together with the count by
k-induction to depth 2 (smtbmc with yices), so none of them is assumed. Two
ghost counts per stream, cleared by the flush, follow the beats taken into the
stream buffer (an abort drops those not yet issued) and the beats issued in
bursts. abc pdr on the same assertions did not finish within 10 minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Statement
   * - ``pointers_follow_counts``
     - the write and issue pointers of each stream buffer equal the two ghost
       counts modulo the pointer range
   * - ``counts_ordered``
     - beats issued ≤ beats taken ≤ beats packed ≤ 16
   * - ``read_behind_issue``
     - the issue pointer leads the read pointer by exactly the beats that the
       stream's bursts in the burst FIFO still owe to W
   * - ``buffer_within_size``
     - those beats and the beats not yet issued fit in the buffer together
   * - ``burst_queue_shape``, ``fetch_within_head``
     - the burst FIFO's count agrees with its entries, and the W fetch index
       stays within the burst at its head
   * - ``cursor_past_issued``
     - each stream's cursor lies from 0 to 3 beats above its base plus the
       beats issued
   * - ``padding_after_last``
     - the cursor is above that sum only after a short last burst, once the
       job is packed and nothing of the stream is left to issue
   * - ``pending_in_stream_block``, ``pending_below_cursor``
     - an LLR burst waiting on AW lies in its stream's region, at or above the
       base and wholly below the cursor
   * - ``watched_below_cursor``, ``watched_below_pending``
     - once the watched beat has been written, it lies below its stream's
       cursor and below the start of any burst of that stream waiting on AW

The cover task reaches ``watched_cover`` at step 6, a job whose watched beat is
written once and which then ends with its flush, so the assumptions admit the write. On
a copy of ckd_dma_write whose cursor stays in the burst just issued instead of
moving past it, the same assertions fail at step 4 of a bounded run.

The invariants that depend on ckd_dma_write alone are concurrent assertions at
the end of ``rtl/ckd_dma_write.sv`` and run in every simulation, the ckd_dma
unit bench (``make -C dv/unit/dma test``) and the top-level tests among them:
``fetch_within_burst``, ``read_behind_issue``, ``cursor_past_issued``,
``padding_after_last``, ``pending_below_cursor`` and ``llr_bursts_ascend``.
The last states the property itself for every beat. Each LLR burst accepted on
AW must start, as an offset from its stream's base, at or above the end of the
stream's previous burst in the job, so a beat written twice fails it. The
block keeps the stream of the burst on AW and the end of each stream's last
accepted burst for these checks. The ghost counts of the wrapper stand on the
packer's assumptions and are not in the RTL.

The proof covers "at most once". "At least once" is checked in simulation.
Every model case (``case_<name>``, run by ``make test``) ends with the LLR image
check of the top-level testbench (``check_llr`` in ``ckd_tb_pkg``), which fails
on any byte of the expected LLR image of any job that was never written, and
on any byte written outside the image. The memory model of the same testbench
also fails a test on an LLR byte written twice in a job.

Gate invariants
~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-inv`` proves the gate assertions with
invariants written by hand. It builds its own model, ``gate_inv_cut.il``, from
the gate configuration and harness, with three checkers bound into the design:
``fv_gate_inv`` into ckd_top, which reads the phase flags of ckd_cmd_seq and the
state of the units through hierarchical references, ``fv_fifo_inv`` into every
ckd_fifo and ``fv_skid_inv`` into every ckd_skid. The product RTL is unchanged.
Every invariant is an assertion, so it is proven together with the gate
assertions and is never assumed unproven.

``cut_gate_inv.ys`` cuts every product and every memory read, except the flop
rings of ckd_fifo and the pass slots of ckd_wgt_ldl. These are kept because
the facts pass through them: the segment FIFO of ckd_dma_gather holds the
pass of each segment, which decides whether a grid entry goes to ckd_ls or to
ckd_eq, and the tag FIFO of ckd_wgt and the pass slots of ckd_wgt_ldl carry the
last-PRB and last-segment flags that end the solves. The script runs
``memory_collect`` before ``cone.ys``. The cone follows wires only, so without
it the write ports of a kept memory are dropped and its contents become free.
The job queue RAM of ckd_cmd_ring is cut as well, so the descriptor that
ckd_cmd_seq loads is free, DFT-s-OFDM jobs included, and the proofs cover the
sequence path that the harness's own descriptors would never start. The model
has 40,003 cells and 4,376 flip-flops, and it holds 195 checks: 4
assumptions of the harness, 22 gate assertions and 169 invariants, 131 of
them from the FIFO and skid checkers.

``gate_inv.sby`` has two tasks. gate_inv proves 15 gate assertions and every
invariant but one by k-induction to depth 6. gate_rest takes everything that
gate_inv proves as assumptions, which is sound because that proof does not
depend on them, and runs abc pdr on the other 7 assertions and the one
unproven invariant. ``INV_TASKS`` selects the tasks, and ``make formal`` runs
neither of them.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Streams
     - Result
     - Invariants used
   * - gather, desc_req, record, pilot_cmd
     - proven
     - ckd_cmd_seq offers gather and pilot commands only inside the run
       window
   * - grid_data
     - proven
     - occupancy of every ckd_fifo agrees with its pointers; a data gather
       held by ckd_cmd_seq, by any stage of ckd_dma_gather or by an occupied
       segment FIFO entry implies est_done_q
   * - eq_llr, eq_tdec
     - proven
     - the pipeline and output skid of ckd_eq hold entries only after
       est_done_q and never outside the run window; the skid entry of
       every ckd_skid fills only behind its output entry
   * - tdec_llr, llr
     - proven
     - ckd_tdec and ckd_llr are idle outside the run window and before
       est_done_q
   * - weights
     - proven
     - ckd_wgt is idle outside the run window and before est_done_q
   * - chan_rsp, cov_rsp
     - proven
     - the responses that ckd_tint and ckd_cov owe, counted with the requests
       still offered by ckd_wgt_seq, never exceed the tags queued in ckd_wgt;
       ckd_cov_norm is busy exactly while a read is in its pipeline, whose
       beats leave in order and without gaps
   * - chan_req, cov_req
     - proven
     - a tag with the last-PRB and last-segment flags is the newest in the tag
       FIFO and is queued only after ckd_wgt_seq is done; once it is at the
       head it is alone; in ckd_wgt_build, ckd_wgt_ldl, ckd_wgt_subst and
       ckd_wgt_out it implies that both of its requests were taken; the
       segment header of ckd_wgt_out follows the last PRB; solve_done_q inside
       the run window implies that ckd_wgt_seq is done with no request
       offered
   * - seq_fill
     - proven
     - the sequence commands and spans of ckd_dma are held only inside the
       run window of a DFT-s-OFDM job; ckd_dma copies the job's mode before
       the first gather command; the descriptor is captured only while it is
       loaded, so the job is constant through its run
   * - grid_est, ls
     - proven by est_chain
     - the unit lemmas and the chain of `Estimation streams`_
   * - pilot, slope, resid, resid_est, chan
     - undecided
     - see `Estimation streams`_

Every unit but ckd_dma is idle outside the run window, and ckd_dma_gather is
empty there. These invariants are proven too. The one left unproven states
that the whole sequence path of ckd_dma, buffer lane included, is idle outside
the run window. Its induction fails on the buffer lane, whose reservations
depend on the reads in flight in ckd_dma_read, and no invariant for them has
been written. The sequence fill does not need it.

The seven estimation streams need the invariant that once est_done_q is set,
ckd_dmrs, ckd_ls and the estimation gathers of ckd_dma hold nothing of the job
and ckd_fint emits no further channel estimate. Proving it by induction needs,
for every stage from ckd_cmd_seq to the channel output of ckd_fint, the fact
that the last entry of the second estimation pass is the newest in the chain.
ckd_ls joins the grid and pilot streams and ckd_fint finds a position's first
pilot through a product, which this model cuts, so these facts also need the
products kept. `Estimation streams`_ below proves part of this chain unit by
unit.

``make test`` runs the proofs that pass in a few minutes (target
``formal-ci``): the ``dmrs_jump``, ``dma``, ``cmd``, ``ls``, ``fint``,
``dmrs_gate`` and ``dma_grid`` proofs and the gate_inv task of the top-level
gate proof. The whole CI already runs past ten minutes
without any top-level proof, so ``make formal`` as a whole is not part of it.
The proofs below run only under ``make formal``. est_chain passes, but with
the build of its own model it takes about 8 minutes, twice the time of
gate_inv. The others are undecided and take far longer than the rest of CI.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Proof
     - Run time
     - Make target
   * - ``top`` gate_rest
     - about 34 minutes with its model
     - ``make -C dv/formal/top formal-inv``
   * - ``top`` est_chain and est_lemmas
     - about 8 minutes with the model for est_chain, and up to 45 minutes
       more for est_cover and est_lemmas at their limits
     - ``make -C dv/formal/top formal-est``
   * - ``top`` gate, seven assertions alone and then the bounded task
     - about 45 minutes with its model
     - ``make -C dv/formal/top formal-gate``
   * - ``top`` completion
     - about 10 minutes with its model, ending out of memory (measured with a
       9 GB limit; the target now sets 7 GB and has not been run with it)
     - ``make -C dv/formal/top formal-completion``

Undefined values
~~~~~~~~~~~~~~~~

A flip-flop without a reset and a RAM word power up unknown in silicon and hold
a free value in the first frame of every top-level proof. ``make -C
dv/formal/top formal-undefined`` lists the flip-flop bits of the completion
model that have neither a reset nor an initial value, by instance and source
line, in ``build/formal_top/completion_undefined.txt``. The model keeps only the
cone of the completion property and its assumptions, with its memories mapped
to flip-flops, so the list holds every such bit that can steer a job. The
product datapaths that the model cuts hold further flip-flops without reset,
which do not appear in it.

The list has 10,289 bits. The harness's descriptor register (1,698 bits) is
loaded in reset, and the latches of its clock-gate model (3 bits) are
transparent in the single-clock model, which leaves 8,588 bits of the RTL in
the groups below. For each group the conditions under which the bits are
loaded and read were checked in the RTL. In every group an unknown value is
either overwritten before it is read or read only together with a valid flag,
pointer or count that the reset clears, so it cannot reach a valid, a record
field or an AXI output. No group was found that breaks this.

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Group
     - Bits
     - Why the unknown value cannot escape
   * - job queue RAM of ckd_cmd_ring, words and read register
     - 3,502
     - a word is read only for a queue entry that its descriptor fetch has
       written, and the entry counts and fetch counters are reset
   * - residual delay RAM of ckd_fint_resid (fakeregfile_128x64 words, read
       output and tile select) and the head and spare registers of its FIFO
     - 2,228
     - the FIFO reads only words it has written, and its pointers, count and
       the valid flags of the head and spare registers are reset
   * - storage and head registers of the flop FIFOs (ckd_dma gather segments
       and spans, sequence spans and commands, grid order, write bursts and
       responses, tags of ckd_wgt, entries of ckd_tdec)
     - 964
     - an entry is written on push and read only while the reset count says
       it is held; the head is read only with its reset valid flag
   * - output and skid registers of ckd_skid in ckd_dmrs, ckd_ls, ckd_eq,
       ckd_llr and ckd_tdec
     - 92
     - loaded together with their valid flags, which are reset
   * - decoder stages of ckd_cmd_decode (job and error code of three stages)
     - 204
     - each stage loads with its valid flag, which is reset, and ckd_cmd_seq
       takes the result only with the decoder's valid
   * - descriptor capture, job, error code and commands of ckd_cmd_seq
     - 475
     - the descriptor is captured beat by beat before the decode starts, job
       and error code are loaded in the decode state before any record is
       built, and the gather and pilot commands load with their valid flags
   * - descriptor request, entry indices and record address of ckd_cmd_ring
     - 83
     - the request address loads with its valid flag, an entry index is
       written when the entry is issued and read only for issued entries, and
       the record address is reloaded in every cycle from reset registers
   * - write address, data and strobes of ckd_cmd_regs
     - 46
     - loaded on the AXI4-Lite handshakes and applied only when both reset
       pending flags are set
   * - stage registers of ckd_dma (gather stages, read response register,
       sequence offsets)
     - 438
     - each loads with its stage's valid flag, and the read response register
       with RVALID, and each is used only with a reset valid flag
   * - estimation payload of ckd_dmrs, ckd_ls, ckd_fint and its slope, ramp
       and residual stages
     - 348
     - each stage's payload loads when its valid flag advances and is read
       only with it
   * - tag pipelines of ckd_eq and ckd_llr and the CFO half flag of
       ckd_llr_report
     - 88
     - the tags shift on every advance, behind empty slots too, but every use
       is qualified by the stage's reset valid flag
   * - payload of ckd_wgt (build, substitution, output stage and covariance
       request)
     - 15
     - loaded on issue, load or advance and read only with the reset valid or
       pending flag
   * - plan and reorder records of ckd_tdec
     - 105
     - the plan is recomputed in every cycle from its reset size register,
       and ckd_tdec takes no input until a reset settle counter has seen the
       plan settle; the records load on a read issue with their valid flags
   * - sum
     - 8,588
     -

The listing is static. It does not show that the reset values of the other
flip-flops are enough. The bounded and unbounded top-level proofs start from
free values in all of these bits, so a proof that passes covers every
initial value. Simulation runs with random initial values are made separately.

Unit lemmas
~~~~~~~~~~~

Four proofs under ``dv/formal`` prove gate lemmas on the units that produce
the estimation streams, each unit alone. A lemma is written once, as a checker
module with a parameter Assume: the unit proof instantiates it with
assertions, and ``dv/formal/top/fv_gate_lemmas.sv`` binds the same module into
ckd_top with assumptions, so the top level assumes exactly the proven
properties, under the same names. Each checker keeps its own ghost flags,
cleared by reset and by the unit's flush: the last entry of the second
estimation pass taken in (end_in_q) and handed on (end_out_q), and any
estimation input taken after that last one (late_q). The same properties are
concurrent assertions at the end of the RTL module of each unit, so they run
in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Lemma
     - Proof
     - Property
   * - ``*_quiet_when_idle``
     - all four
     - while the unit's idle_o is set, none of its estimation outputs is
       valid (for ckd_dma_gather, unless abort_i is set)
   * - ``*_stays_idle``
     - all four
     - an idle cycle in which no input is offered is followed by an idle
       cycle. The inputs are the grid and pilot pair of ckd_ls, the LS and
       residual streams of ckd_fint, the pilot commands and sequence fills of
       ckd_dmrs, and the gather commands and read beats of ckd_dma_gather,
       whose lane buffers must be empty as well, because its idle_o leaves
       them out and a beat stored there reaches the lane heads a cycle later
   * - ``gather_end_follows``, ``ls_end_follows``, ``fint_end_follows``
     - ``dma_grid``, ``ls``, ``fint``
     - the last entry of the second estimation pass (for ckd_fint, the channel
       estimate marked last_of_est) is handed on only after the unit has
       taken its last input of that pass
   * - ``gather_est_ends``
     - ``dma_grid``
     - once the last grid entry of the second estimation pass has been taken,
       ckd_dma_gather offers no further estimation entry unless it has taken
       another estimation command after the last one
   * - ``ls_est_ends``
     - ``ls``
     - once the last LS estimate of the second pass has been taken, ckd_ls
       holds nothing in its pipeline and offers no further LS estimate unless
       it has taken another grid entry after the last one

Each proof runs its unit in the gate configuration of the top-level proofs
(one antenna, one layer, MaxPrbs 2) with every input free in every cycle,
the job included, and starts in reset. Products and memory reads are cut as
in the top-level gate model, except the flop rings of ckd_fifo, and the FIFO
and skid invariants of the top-level proofs are bound in as well and proven
with the lemma. abc pdr proves the conjunction for ckd_ls, ckd_fint and
ckd_dmrs. For ckd_dma_gather, helper assertions in ``fv_gather.sv`` state
that an entry of the last estimation command is the newest estimation entry
in every stage, the segment FIFO and the output, and k-induction to depth 8
proves them with the lemma. The cover task of each proof reaches every output
handshake of the unit and a return to idle after one, so the free inputs
admit traffic on every stream. Every lemma is assumed at the top under its
own name by ``fv_gate_lemmas.sv``, whose header names the four proofs that
discharge them. The argument of `Estimation streams`_ uses
ls_quiet_when_idle, gather_est_ends, ls_end_follows and fint_end_follows for
grid_est and ls, and ls_est_ends in addition for ls. The other lemmas, and
every lemma of ckd_dmrs, are assumed as well but no step of that argument
uses them. The run times below are those of one ``make formal-ci`` run on a
shared machine at a load of about 33 on eight cores, with the model build
given separately.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Proof
     - prove
     - cover
     - Model
   * - ``ls``
     - PASS, 3 s
     - PASS, 5 s
     - 452 cells, 98 flip-flops, built in 4 s
   * - ``fint``
     - PASS, 182 s
     - PASS, 31 s
     - 3,252 cells, 364 flip-flops, built in 6 s
   * - ``dmrs_gate``
     - PASS, 3 s
     - PASS, 19 s
     - 1,872 cells, 76 flip-flops, built in 2 s
   * - ``dma_grid``
     - PASS, 33 s
     - PASS, 21 s
     - 9,508 cells, 1,102 flip-flops, built in 108 s

An attempt to prove on ckd_fint alone that no channel estimate follows the
last one failed with a counterexample. ckd_fint copies its job fields in every
cycle, and with a free job the PRB count can change between the last
estimate and the columns still in the window, so a later column ends a PRB
again. The property needs the job to be constant while the unit holds an
entry, which is an input assumption that the top level would have to prove,
and it is not part of the lemmas. A pending slope of the first pass is
likewise not ruled out on the unit alone, because only ckd_ls makes the
second pass wait for it.

Estimation streams
~~~~~~~~~~~~~~~~~~

``make -C dv/formal/top formal-est`` builds ``gate_est_cut.il``, the gate_inv
model with the unit lemmas of ``fv_gate_lemmas.sv`` assumed and the
invariants of ``fv_gate_est.sv`` added, and runs the three tasks of
``gate_est.sby``. All three assume everything that gate_inv proves, as
gate_rest does.

The argument for the seven streams follows the last entry of the second
estimation pass from ckd_cmd_seq to the channel output of ckd_fint. Once
est_done_q is set, ckd_fint has handed on the estimate marked last_of_est
(``est_done_after_end``), so by ``fint_end_follows`` it has taken the last LS
estimate. That is the handshake in which ckd_ls hands it on
(``end_ls_to_fint``), so by ``ls_end_follows`` ckd_ls has taken the last grid
entry, which ckd_dma_gather handed on (``end_gather_to_ls``). ckd_cmd_seq
offers no estimation command after the last one (``end_command_last``,
``no_command_after_end``), so ckd_dma_gather takes none late
(``no_gather_after_end``) and by ``gather_est_ends`` offers no further grid
entry to ckd_ls. ckd_ls therefore takes none late (``no_grid_after_end``) and
by ``ls_est_ends`` offers no further LS estimate. Outside the run window both
units are idle by the invariants of gate_inv and quiet by the lemmas. This
covers grid_est and ls, and task est_chain proves them with these invariants
by k-induction. The other five need facts that no lemma states yet: that
ckd_fint emits no channel estimate after the last one (chan), that the slope
of the first pass is taken before the second pass starts (slope), that
ckd_dmrs has no pilot left when ckd_dma_gather has no grid entry left, which
needs the counts of both units per command (pilot), and that the residual
paths of ckd_ls and ckd_fint drain before est_done_q and solve_done_q are set
(resid, resid_est). Task est_lemmas runs abc pdr on all seven with the lemmas
only.

Assuming the lemmas at the top is sound for the following reasons. Each lemma
is proven on its unit with every input free, so it holds for every input
sequence and depends on no assumption that the top level would have to
discharge. In ckd_top the unit sees its inputs only at the edges of its gated
clock, and that is one such sequence. The checkers at the top run on the
ungated clock. In a cycle in which the unit's clock is off, its state does not
change. The lemmas read that state, the abort input of ckd_dma_gather, whose
term only weakens them, and ghost flags. The flag of a stays-idle lemma
records an idle cycle without input: if the unit's clock is off in that
cycle, the unit is still idle in the next, and if it is on, the unit steps
with exactly the inputs that the flag has seen. Every other ghost flag moves
on a handshake of the unit's streams. An output
handshake happens only while the unit is clocked, because an output is valid
only while the unit is not idle (or, for ckd_dma_gather, while abort_i is set,
which is inside the run window). An input handshake seen by the producer while
the consumer is not clocked is a failure of the gate assertion on that
stream, which is either proven by gate_inv (gather) or asserted in the same
task (grid_est, ls). Up to the first cycle in which any of these assertions
fails, every ghost flag at the top therefore equals the flag in the unit
proof's view, and every assumed lemma holds, so a trace of the design that
fails an assertion also satisfies every assumption up to that cycle, and the
proof would find it.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Task
     - Assumed lemmas
     - Result
   * - est_chain
     - all lemmas of `Unit lemmas`_
     - proven unbounded: k-induction to depth 6 passed its base case and
       induction step for grid_est, ls and the eight invariants in 1 min 13 s
       at 0.17 GB, after a model build of 6 min 25 s (40,296 cells, 4,412
       flip-flops)
   * - est_cover
     - all lemmas of `Unit lemmas`_
     - not reached: smtbmc checked steps 0 to 77 without a trace and ended
       at its 1,500 s limit in step 78, at 0.18 GB. Each step then took about
       50 s. The proof of est_chain therefore stands without a formal
       witness that its assumptions admit a grid entry for ckd_ls, and the
       assumptions are not shown to be free of contradiction beyond the six
       steps of its base case
   * - est_lemmas
     - ``*_quiet_when_idle`` and ``*_stays_idle``; the run was made before
       the ordering lemmas were added
     - undecided at the 1,200 s limit, abc pdr at frame 20 with none of the
       seven proved, 20 min in SymbiYosys, 0.33 GB peak, after a model build
       of 8 min 39 s
   * - est_inv (earlier version of the task, since replaced by est_chain)
     - ``*_quiet_when_idle`` and ``*_stays_idle``
     - FAIL: k-induction to depth 6 on the seven with invariants that state
       what is empty once est_done_q is set; the base case passed, and
       induction failed on the claims that ckd_dmrs and ckd_ls are idle then,
       because nothing tied the setting of est_done_q to the units upstream
       (2 min 19 s, 0.26 GB)

Harness in simulation
~~~~~~~~~~~~~~~~~~~~~

``make formal-sim`` (``make -C dv/formal/top sim``) runs the top-level
harness under Verilator, in one build with the parameters of the completion
proof and one with those of the gate proof, both taken from
``dv/formal/top/Makefile``. The testbench ``dv/formal/top/sim/fv_sim_tb.sv``
drives the clock and the free inputs of ``fv_top`` from a seed. The harness
keeps its own reset counter, register script and memory. Every assumption of
``fv_top`` stays active except the one that holds the clock input low for the
single-clock formal model, which is left out under Verilator, so a driver that
breaks an assumption stops the run. The 22 assertions of ``fv_gate_bind.sv``
are bound in both builds, next to the concurrent assertions of ckd_top and its
units, and the completion build also checks ``record_in_bound``. Assertions
are enabled from the second clock edge, once the first edge in reset has
cleared the random initial state.

In the completion build a run is one job. Its descriptor is drawn from the
seed over the legal ranges of the interface chapter, with the one PRB, one
antenna, one layer, CP-OFDM, slot sequence 0 and LLR arrays outside the
completion ring that the assumptions require. Half of the seeds favour long
allocations, three or four DMRS positions, 256QAM, and grid rows and an LLR
stream that cross a 4 KB boundary. The testbench checks the record's tag,
status, end-of-slot flag and LLR byte counts against the descriptor, the
interrupt against the descriptor's ``irq`` flag, and that every unit but
ckd_cmd is gated within 64 cycles of the record. The memory stalls in one of
three modes: never, always (so that every wait reaches its limit of MaxWait
cycles), or at random with a probability drawn per channel and seed. The
latency is counted as the harness counts it, from the doorbell to the write
response of the record, so ``record_in_bound`` holds for a job exactly when
its latency is at most the bound. A sweep run (``SIM_OPTIONS=--sweep``) adds
every legal combination of mapping type, first symbol, length, DMRS type,
double symbol, additional positions, l0 and CDM groups without data, 7,112 in
all (the count the model's DMRS table also gives), each with 256QAM, a symbol
stride of 4,096 bytes and every grid row and the LLR stream split at a 4 KB
boundary. ``--focus`` then runs the slowest configurations of the sweep again
with other seeds, which change the PRB, the carrier start, the grid and LLR
addresses within their 4 KB pages and the stall probabilities.

In the gate build a new descriptor appears at random times, legal three times
in four and otherwise random in every field that the assumptions leave free,
and writes of random data to ABORT, CTRL, DRING_PROD, SLOT_READY and
CRING_CONS follow the script at random times, so a run can complete several
jobs (``make formal-sim`` completes 104 in its 30 gate runs, 48 of them
OK).

The target fails on any assertion or assumption failure, a job without a
record within the bound, a record that disagrees with its descriptor, a log
without exactly one result line, or when no gate run writes a record with
status OK. It also runs four jobs that each break one assumption (``dfts``,
``slot_seq``, ``prb_count`` and an LLR base inside the ring) and fails unless
each of them stops on an assumption of ``fv_top``. The summary is written to
``build/formal_sim/latency.txt``.

.. list-table::
   :header-rows: 1
   :widths: 36 8 10 8 10 28

   * - Run
     - MaxWait
     - Jobs
     - Min
     - Max
     - Descriptor of the maximum
   * - ``make formal-sim``: seeds 1 to 40 per stall mode, 10 gate seeds per
       mode
     - 2
     - 120
     - 713
     - 942 (always)
     - type B, symbols 0 to 13, type 2, three additional positions, CDM
       groups without data 1, 256QAM; 24 read bursts of 60 beats, 5 write
       bursts of 40 beats
   * - ``make -C dv/formal/top sim SIM_SEEDS=300 SIM_GATE_SEEDS=40
       SIM_OPTIONS="--sweep --focus 8 --focus-seeds 500"``: seeds 1 to 300
       per stall mode, the sweep in the always and random modes, and the 8
       slowest configurations of the sweep with 500 more seeds each per mode
     - 2
     - 23,124
     - 675
     - 955 (always)
     - type A, symbols 0 to 13, type 2, double symbol, one additional
       position, CDM groups without data 2, 256QAM, with every row split at
       4 KB; 45 read bursts of 74 beats, 5 write bursts of 36 beats
   * - ``make -C dv/formal/top sim SIM_SEEDS=100 SIM_GATE_SEEDS=0
       SIM_OPTIONS=--sweep``, with ``completion_PARAMS`` set to MaxWait 8
       and ``SIM_BUILD`` set to ``build/formal_sim_wait8`` on the command
       line
     - 8
     - 14,524
     - 675
     - 1,474 (always)
     - the sweep's type B, symbols 0 to 13, type 2, three additional
       positions, CDM groups without data 2, 256QAM, with every row split at
       4 KB; 45 read bursts of 74 beats, 5 write bursts of 36 beats

At MaxWait 2 the largest latency over all 23,124 jobs is 955 cycles, against
the completion bound of 1,100, and every record was correct. These runs used
the completion build with MaxPrbs 2 and a bound of 2,000, before the proof moved
to MaxPrbs 1 and 1,100. Stalling every
channel at its limit adds about 50 cycles over a memory that never stalls,
because the block overlaps most of its memory waits with its own pipeline. At
MaxWait 8 the same stalls add 573 cycles to the sweep's worst descriptor (901
cycles without stalls), so at that limit the memory, which serves one burst at
a time, sets much of the pace. The sweep's slowest configurations, run again
with other seeds, gained at most 5 cycles over the sweep's own maximum of 950,
so the PRB, carrier start and addresses matter little next to the symbol and
DMRS configuration. These figures are measurements over the sampled
descriptors and memory timings, not a bound.

A build of the same testbench with Bound 800 confirms that the latency
reported here is the harness's own measure. Jobs measured at 799 and 800
cycles passed on it, and jobs measured at 801 cycles failed on
``record_in_bound`` at 800 cycles after the doorbell.

``make formal-sim`` takes about 4 minutes on a shared machine, nearly all of
it in the two Verilator builds of about 2 minutes each; the runs take 5 to
15 s. The run with the sweep and the slowest configurations took 11 minutes
more.

Mutation
--------

``make mutants`` applies the one-line faults of ``dv/mutants/mutants.tsv`` to
copies of the RTL and runs each one against the unit bench that should catch
it. ``dv/mutants/draw.py`` drew the first 30 rows with seed 20261220, before
any run: two rows from each of the twelve RTL groups (ckd_cmd is split into
its sequencing and its decode, which have separate benches) and a third from
the six groups with the most candidate lines, alternately from control and
datapath lines, so that 15 rows of that draw are control and 15 datapath.
shuf draws the lines, with a random source derived from the seed. A candidate is a statement
line of a unit's RTL files outside the port list and the assertions. A line is
counted as control when it names a handshake, state, counter, flag or address.
The fault is the first operator of the list below that applies to the line.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Replacement
   * - eq-ne, ne-eq
     - ``==`` and ``!=`` swapped
   * - and-or, or-and
     - ``&&`` and ``||`` swapped
   * - lt-le, gt-ge, ge-gt
     - ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
   * - not-drop, inv-drop
     - a ``!`` or ``~`` removed
   * - true-false, false-true
     - ``1'b1`` and ``1'b0`` swapped
   * - add-sub, sub-add
     - binary ``+`` and ``-`` swapped
   * - ashr-shr
     - ``>>>`` to ``>>``
   * - xor-or
     - ``^`` to ``|``

``dv/mutants/run.py`` copies ``rtl/`` for each row, finds the row's old text
in its file (the match nearest the recorded line, so that a row survives line
moves) and replaces it with the new text, then builds and runs the bench with
``ROOT`` pointing at the copy. A row is killed only when its bench fails and
the bench's output, or the simulation log that its failure message names,
holds the line of a failing check, a failing assertion or an expired cycle
watchdog. That line is written to ``build/mutants/results.tsv`` beside the
row. A bench that fails without such a line (a crash, or the wall-clock limit
that the ckd_dma and leaf benches set in their own Makefiles) is reported as
``no-check``. A row whose old text is gone is reported as gone, one that does
not build (a Verilator error in the copy) as not building, and a run cut off
by the wall-clock limit of ``run.py`` (900 s a row) as undecided. Gone and
non-building rows leave the table, later draws only append rows
(``draw.py`` keeps every existing row), and at most two rows may carry a
waiver, each with its reason.

A row whose ``proof`` column holds ``eqy`` and whose bench passes is then
compared by eqy with the unchanged RTL. The module is the one that the row's
file holds, read with read_slang from ``rtl/`` as gold and from the copy as
gate. eqy partitions the pair at matched nets and proves each partition by
SAT induction, or by SymbiYosys with bitwuzla where SAT has not finished in
10 s. The row is reported as equivalent only when every partition is proved,
and as a survivor otherwise, and a proof cut off by its limit (1,800 s) is
undecided. A proved row is not a waiver. ``make mutants`` fails on any
survivor without a waiver, any ``no-check``, undecided, gone or non-building
row, and any harness error, so a row whose line has gone must be taken out of
the table before the target passes again.

The first draw of 30 rows was run once on the design before its size work.
The size work removed the lines of six rows, and each left the table: m11
in ckd_ls, m27 and m28 in ckd_tdec_bfly, m19 in ckd_cov_resid, m07 in
ckd_dma_gather (its line moved into ckd_dma_lanes), and m35 in ckd_wgt_out,
itself a replacement. Later draws only appended rows, each with the command
below on the RTL of its time and the table without the rows it replaced
(m36 was drawn before m35 was taken out). Every row of the table is
reproduced by rerunning its command on that RTL and table. Rows m34 and m36
were drawn with seed 1, which was then the default of ``draw.py``, and not
with the seed of the first draw. The default is now 20261220. Rows m37 to
m42 were drawn with ``--kind datapath``, which takes every row from datapath
lines and ranks the units for ``--extra`` by their datapath candidates, so
one row came from each of ckd_wgt, ckd_tdec, ckd_eq, ckd_fint, ckd_llr and
ckd_cov. The option leaves the default draw unchanged, and every earlier
command still gives its rows.

.. list-table:: Mutant draws
   :header-rows: 1
   :widths: 16 52 32

   * - Rows
     - Command
     - Replacing
   * - m01 to m30
     - ``draw.py --seed 20261220``
     - first draw
   * - m31 to m33
     - ``draw.py --seed 20261220 --per-unit 0 --extra 3``
     - m11, m27, m28
   * - m34
     - ``draw.py --seed 1 --per-unit 0 --extra 1``
     - m19
   * - m35
     - ``draw.py --seed 20261220 --per-unit 0 --extra 1``
     - m07
   * - m36
     - ``draw.py --seed 1 --per-unit 0 --extra 1``
     - m35
   * - m37 to m42
     - ``draw.py --seed 20261220 --kind datapath --per-unit 0 --extra 6``
     - none
   * - m50
     - written by hand for a low-power rule assertion, operator
       ``enable-drop`` (an enable term removed)
     - none
   * - m55 to m57
     - written by hand for the low-power rule assertions of ckd_ls,
       ckd_cov_resid and ckd_llr, operator ``and-or`` on the lane enable
     - none
   * - m60 to m64
     - written by hand, operator drop-enable (see below)
     - none
   * - m65
     - written by hand for the macro select assertion of ``ckd_ram_sp``
     - none

Rows m60 to m64 were not drawn. Each removes the enable of one operand
register of an unused lane (operator drop-enable), so that the low-power
assertions have a fault to catch: the FIR window write of ckd_fint (m60), the
antenna slot load of ckd_tint (m61), the complex multiplier of a ckd_wgt_subst
lane (m62), the ramp factor capture of ckd_fint_ramp (m63) and the z operand
load of ckd_wgt_subst (m64). Each of the first four is killed by a hold
assertion of the table in the low-power section.

The table holds 46 rows, 28 control and 18 datapath. Before the
datapath draw it held 18 control and 12 datapath rows, because four of the six
removed rows were datapath rows and every one-row replacement draw starts from
control. Rows m50, m55 to m57 and m60 to m65 were written for the low-power
assertions and are all control rows. On the present design ``make mutants``
(run from a clean clone with ``.ci/run``) killed 42 rows, each with a failing
check, assertion or cycle watchdog in its bench, proved m38 and m40
equivalent with eqy, and left m17 and m64 with their waivers.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1
   :widths: 16 8 8 14 18 36

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Survived
     - Bench
   * - ckd_cmd
     - 4
     - 4
     - 0
     - 0
     - ``dv/unit/cmd``
   * - ckd_cmd_decode
     - 2
     - 2
     - 0
     - 0
     - ``dv/unit/decode``
   * - ckd_dma
     - 4
     - 4
     - 0
     - 0
     - ``dv/unit/dma``
   * - ckd_dmrs
     - 2
     - 2
     - 0
     - 0
     - ``dv/unit/dmrs``
   * - ckd_ls
     - 2
     - 2
     - 0
     - 0
     - ``dv/unit/ls``
   * - ckd_fint
     - 6
     - 6
     - 0
     - 0
     - ``dv/unit/fint``
   * - ckd_tint
     - 3
     - 2
     - 0
     - 1 (m17, waived)
     - ``dv/unit/tint``
   * - ckd_cov
     - 4
     - 3
     - 1 (m38)
     - 0
     - ``dv/unit/cov``
   * - ckd_wgt
     - 8
     - 7
     - 0
     - 1 (m64, waived)
     - ``dv/unit/wgt``
   * - ckd_eq
     - 4
     - 3
     - 1 (m40)
     - 0
     - ``dv/unit/eq``
   * - ckd_tdec
     - 2
     - 2
     - 0
     - 0
     - ``dv/unit/tdec``
   * - ckd_llr
     - 4
     - 4
     - 0
     - 0
     - ``dv/unit/llr``
   * - leaf library
     - 1
     - 1
     - 0
     - 0
     - ``dv/unit/lib``

Row m17 replaces ``>>>`` by ``>>`` where ckd_tint_cfo scales the correlation
down to the CORDIC input. The two differ only when the correlation's real or
imaginary part is exactly -2^37, the one value whose magnitude sets bit 37.
The unit's own ``magnitude_fits`` assertion fails on that value, so a test
that kills m17 also fails on the unchanged design. The row is waived with
that reason in the table. A SymbiYosys miter of ckd_tint_cfo and its mutant
under that input contract did not finish within 15 minutes, with abc pdr or
with k-induction, so the equivalence rests on the argument, not on a proof.
It is listed in doc/known_issues.rst.

Row m64 lets a disabled layer's z operands in ckd_wgt_subst load from that
layer's accumulators, which are never written while it is disabled. The
mutant makes the copy on every idle cycle, reset included, so the operand
takes its one new value in reset, where the hold assertion is off, and every
later load carries the value it already holds. It would differ only if a
flush in mid-solve were followed, without an idle cycle, by a job that
disables the layer, which the unit bench does not produce. The row is waived
with that reason. The bench's run that starts a one-layer job from random
state (seed 5) was added for it and did not kill it.

Rows m38 and m40 change a saturating compare, ``>`` to ``>=`` in
ckd_cov_norm and ``<`` to ``<=`` in ckd_eq_layer. The two compares differ
only when the value equals the limit, and there the clamp returns the value
it was given, so no input can tell the mutant from the design. eqy proves
each one equivalent to its module in every ``make mutants`` run. It
elaborates the module with its default parameters, which are those of its
instance in the shipped build. In the last run the proofs took 106 s for
m38 (647 partitions) and 137 s for m40 (208), all by SAT induction. The
same proof run once on m42, which changes the result and which its bench
kills, found unequal partitions and failed after about 5 minutes.

Row m31 leaves ckd_wgt, ckd_tint and ckd_cov clocked after the last segment is
solved and changes no output. The ckd_cmd bench catches it, because once the
bench has signalled the last solve and those units report idle, their clock
enables must be low within four cycles and stay low until the job ends.

CI runs every row (target ``mutants``) from ``make test``, with half the
cores as parallel jobs, so every unit's rows are in CI. One row takes 25 s to
5 minutes, most of it the bench's Verilator build, and a proved row about
2 minutes more. On the present design ``make mutants MUTANT_JOBS=2`` took
24 minutes for the 36 rows on a shared machine with a load of about 11 on
eight cores. With 30 rows and no proofs, ``make mutants MUTANT_JOBS=1`` had
taken 22 to 27 minutes at a load of about 7.

Proof properties in simulation
------------------------------

Every property of the ``dmrs_jump`` and ``dma`` proofs is also a concurrent
assertion in the assertion section of the module it is about, so it is
checked in the ckd_dmrs or ckd_dma unit bench and in every top-level test.
Where the proof compares against a model of the bus in its wrapper, the RTL
keeps the same counts in its assertion section, taken from the real AXI
channels. The proofs cover reduced configurations and, for ``dmrs_jump``,
start offsets below 64. The assertions run in the shipped configuration and
on every jump the tests make.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Proof
     - Wrapper property
     - Assertion in the RTL
   * - ``dmrs_jump`` jump
     - jump state equals serial stepping (x1 and x2)
     - ``jump_x1_serial``, ``jump_x2_serial`` in ckd_dmrs_jump, against a
       serial stepper run from the same start, for every enabled engine
   * - ``dmrs_jump`` jump
     - the jump is done within the bound
     - ``jump_done_in_time``: done is high 16 cycles after the start (15
       stages and the done register) unless a flush intervenes
   * - ``dmrs_jump`` table
     - stage 0 is one step and stage k+1 is stage k applied twice
     - ``stage_tables_double``, on the 31 unit vectors of both tables
   * - ``dma`` read
     - ``outstanding_matches``
     - ``every_burst_one_response`` in ckd_dma_read
   * - ``dma`` read
     - ``only_client_ids``, ``descriptor_one_at_a_time``,
       ``reads_within_limit``, ``stray_flagged``, ``idle_means_quiet``,
       ``responses_taken``
     - ``ar_client_id``, ``descriptor_one_at_a_time``,
       ``reads_within_limit``, ``stray_flagged``, ``idle_means_quiet``,
       ``responses_taken``
   * - ``dma`` read
     - ``desc_beat_delivered``, ``grid_beat_delivered``,
       ``seq_beat_delivered``, ``beats_apart``, ``data_error_reported``
     - the same names in ckd_dma_read
   * - ``dma`` read
     - ``ar_in_4k``
     - ``ar_no_4k_crossing``
   * - ``dma`` write
     - ``outstanding_matches``
     - ``every_burst_one_response`` in ckd_dma_write
   * - ``dma`` write
     - ``writes_within_limit``, ``stray_flagged``, ``idle_means_quiet``,
       ``responses_taken``
     - the same names in ckd_dma_write
   * - ``dma`` write
     - ``aw_in_4k``
     - ``aw_no_4k_crossing``
   * - ``dma`` write order
     - ``w_behind_aw``
     - ``w_behind_aw``
   * - ``dma`` write order
     - ``llr_written_once``
     - ``stream_address_in_order``: each burst of a stream starts at the
       stream's base plus the beats that the stream has issued in the job,
       so no LLR beat is written twice in a job. The proof watches one free
       beat address instead.
   * - ``top`` gate
     - valid implies the consumer's clock enable, 22 streams
     - the 22 assertions at the end of ``ckd_top``
   * - ``top`` completion
     - the record is written within the bound
     - none, because the bound depends on the latency of the memory

Coverage
--------

``make coverage`` builds the top-level testbench a second time with
Verilator's line, branch and covergroup coverage
(``--coverage-line --coverage-user``, and ``--coverage-toggle`` as well with
``COV_TOGGLE=1``), runs on it the tests of ``make tb-test`` with their seeds,
one coverage database per test, and merges the databases with
``verilator_coverage`` into ``build/cov/merged.dat``. It also writes annotated
RTL sources to ``build/cov/annotated``. ``dv/coverage_summary.py`` reads the
merged database and writes ``build/cov/summary.txt``. The functional figures
come from the database because Verilator's ``get_coverage()`` returns zero.

The target is part of ``make test`` and fails if a test fails, if less than
90 % of the line points or of the branch points are hit in the RTL as a whole
or in any one of the groups ckd_cmd, ckd_dma, ckd_dmrs, ckd_ls, ckd_fint,
ckd_tint, ckd_cov, ckd_wgt, ckd_eq, ckd_tdec, ckd_llr and the leaf library,
if a group has no line or branch point at all, or if a functional bin is not
hit and is not listed with its reason in ``dv/tb/coverage_waivers.txt``. A
unit's group holds every file named after it (``ckd_wgt_ldl.sv`` belongs to
ckd_wgt), and the leaf library holds the other ``ckd_`` files under ``rtl``
except ``ckd_top.sv``. ckd_top is printed in the table and counted in the
whole, but has no check of its own, because it holds one line point and
no branch point. ``build/cov/summary.txt`` gives the table per group. Toggle
coverage is reported when asked for and is not checked.

Line and toggle coverage count the RTL under ``rtl`` only.
``dv/tb/coverage.vlt`` switches them off for the testbench and for the
simulation models of the platform's memory macros in ``dv/macros``, which are
not part of the design. Each figure is per module, summed over the module's
instances, so a point counts as hit when any instance hits it. Toggle coverage
leaves out signals wider than 256 bits (Verilator's default
``--coverage-max-width``). A line point is a block of statements, and a branch
point is one arm of an ``if`` or ``case``.

The testbench's covergroups are in ``dv/tb/ckd_tb_coverage.sv``, except the
response group, which sits in the memory model. A covergroup that is never
sampled writes meaningless counts into the database, so every group is sampled
once at time zero with values that fall in no bin. Crosses with excluded
combinations are written as one coverpoint over a combined value with explicit
bins, because Verilator ignores ``binsof``.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 18 30 52

   * - Group
     - Sampled
     - Points
   * - ``job_cg``
     - each record with status OK, on the job's descriptor
     - layers with antennas (the ten valid pairs), stream count, DMRS type
       with single or double symbol and mapping type, DMRS positions
       (mapping type, length and additional positions, the twelve table
       columns), type A l0, waveform, DMRS of DFT-s-OFDM jobs, DFT-s-OFDM
       size by prime factors and the largest size, CDM groups without data
       per type, CDM-group scrambling, PRB range (full band, one PRB at either
       edge or inside, ranges touching either edge, inside), PRB count,
       N_grid^start (0, inside, 2,199), slot number (0, inside, 19),
       covariance group, FIR bank, allocation start and end, beat-aligned or
       packed grid rows
   * - ``layer_cg``
     - each used layer of such a job
     - modulation per waveform, layer index with modulation, CDM group per
       type, w_f and w_t signs, n_SCID, c_init mode (no CDM-group scrambling,
       λ = 0, λ = 1 with n_SCID swapped, λ = 2), selected N_ID of 65535, stream
   * - ``record_cg``
     - each record firmware reads
     - status, and the sixteen validation codes
   * - ``ring_cg``, ``cring_fill_cg``
     - each record, and each service of the completion ring
     - first, middle and last ring index of both rings, a wrap of each ring,
       ring sizes of 2 to 8, 16 to 64 and 128 or more entries; completion
       ring empty, holding records, full
   * - ``status_cg``, ``irq_cg``
     - each read of ``STATUS`` and ``IRQ_STATUS``
     - ``FATAL``, ``ABORT_MISS``, ``ABORT_LATE``, ``UNEXPECTED``,
       ``COEF_BUSY``, queue empty, partly filled and full (16); each
       interrupt cause
   * - ``abort_cg``
     - each ``ABORT`` write that the AXI4-Lite port accepts, on the clock
       enables of the units
     - the block with no job, in fetch or drain only, in estimation, in the
       solves without ckd_llr, in detection; estimation and solves with a read
       burst in flight, detection with read and write bursts in flight
   * - ``gates_cg``
     - each change of the clock enables
     - every unit but ckd_cmd gated, ckd_dma alone, the estimation set, the
       solves with estimation closed, CP-OFDM and DFT-s-OFDM detection,
       detection with and without the solves
   * - ``cinit_cg``
     - each pilot of symbol 13 in a model case
     - a pilot of slot 19 symbol 13, and the corner of the requirements
       (slot 19, symbol 13, CDM-group scrambling with λ = 1 selecting an N_ID
       of 65535)
   * - ``response_cg``
     - each error or unexpected response that the block accepts
     - read errors on descriptor, grid and sequence data, write errors on LLR
       data and records, unexpected read and write responses; SLVERR and
       DECERR

.. list-table:: Code coverage of the RTL (``make coverage``, points in parentheses)
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Line
     - Branch
   * - ckd_top
     - 100.0 % (1)
     - no branch
   * - ckd_cmd
     - 99.6 % (255)
     - 100.0 % (250)
   * - ckd_dma
     - 100.0 % (190)
     - 100.0 % (202)
   * - ckd_dmrs
     - 100.0 % (78)
     - 100.0 % (94)
   * - ckd_ls
     - 98.6 % (69)
     - 98.0 % (98)
   * - ckd_fint
     - 98.6 % (147)
     - 95.7 % (184)
   * - ckd_tint
     - 100.0 % (67)
     - 100.0 % (96)
   * - ckd_cov
     - 95.2 % (104)
     - 97.8 % (134)
   * - ckd_wgt
     - 97.8 % (324)
     - 93.8 % (320)
   * - ckd_eq
     - 100.0 % (80)
     - 92.1 % (126)
   * - ckd_tdec
     - 91.2 % (445)
     - 91.5 % (448)
   * - ckd_llr
     - 100.0 % (119)
     - 96.7 % (122)
   * - leaf library
     - 94.7 % (321)
     - 95.6 % (456)
   * - all RTL
     - 96.7 % (2,200)
     - 95.8 % (2,530)

The figures are those of ``make coverage`` on a clean clone of the present
design, in which all 81 top-level tests passed and every unit met the 90 %
check. The layout functions of ``ckd_ram_sp`` run only at elaboration and are
kept out of line coverage with a reason at the pragma.
The functional groups have 208 bins, and 206 are hit. The two bins left are
the abort in the solves without ckd_llr, alone and with a read burst in
flight, and they are waived. ckd_llr opens when estimation ends, together
with ckd_wgt, so the enables never show the solves without ckd_llr.
The ``abort_in_flight`` test still aborts during the solves, placed by the
ckd_wgt counter, and ``abort_cg`` counts those aborts as aborts in detection.

The whole RTL and every unit meet the 90 % of lines and branches. The units
that were below it, and other low figures, are listed below with what the
tests leave out. The RTL is not read by the
verification, so the points are named by their file, and
``build/cov/annotated`` shows them in the source.

* ckd_cmd, 99.6 % of lines. It was 88.5 % because Verilator counts no line
  point on a branch that ends in ``return``. The register offset decoder of
  ckd_cmd_regs returned from each of its branches, so its 19 case arms and
  two ``if`` arms read zero, although every register access passes through
  them. The decoder now assigns its result and returns once. Two table
  functions of ckd_cmd_decode run only at elaboration and two ``default``
  arms of ckd_cmd_regs follow a complete list of kinds, so no simulation
  reaches them. They are excluded with Verilator coverage pragmas, each with
  its reason in the source. The one line left is the ``default`` arm of the
  mapping type B table in ckd_cmd_positions (a symbol count of 0 or 15),
  which no top-level test sends and the ckd_cmd_decode bench reaches.
* ckd_llr read 89.6 % of its branches while its clamps returned from inside
  an ``if``, whose taken arm Verilator 5.052 does not count. With one exit
  per clamp it reaches 96.7 %. The top-level tests leave four branch points
  that the ckd_llr bench reaches: a transfer without data inside a symbol,
  which ckd_eq and ckd_tdec never send, the two waits of the report
  formatter, because the job's last transfer is always waiting and ckd_cmd
  always takes the report, and the upper clamp of the timing report, which
  needs a slope within 128 of -2^23. The lower clamp of the timing report is
  unreachable, because the slope is at most 2^23 - 1, and the table
  functions of ckd_llr_report and ckd_sincos run only at elaboration. These
  are kept out of coverage with a reason at the pragma.
* ckd_tdec, 91.2 % of lines and 91.5 % of branches, most of the misses in
  ckd_tdec_bfly and the twiddle package. The cases run 33 of the 53 valid
  DFT-s-OFDM sizes, so some butterfly arms and twiddle rows may belong to
  sizes not run.

Toggle coverage was measured once on the present RTL with ``make coverage
COV_TOGGLE=1``. Its build took 21 minutes, its 81 tests 18 minutes and the
merge of their databases (4.1 GB) 11 minutes, 48 minutes in all at a load of
about 30 on eight cores. Its line and branch figures are those of the table
above on the RTL of that time, and its per-unit check failed on ckd_cmd
and ckd_llr, which were below 90 % before the changes described above. Of the 100,080
toggle points that ckd_dmrs leaves unhit, 99,980 lie in the nets
``g_table[].g_stage[]`` of ckd_dmrs_jump (``x1_once``, ``x1_twice``,
``x2_once`` and ``x2_twice``), which by their names hold the stage tables
that the ``stage_tables_double`` assertion checks. In
the leaf library ckd_lzc leaves 11,327 of its 16,618 points unhit, because
the values it normalizes span a narrow range of leading-zero counts.

.. list-table:: Toggle coverage of the RTL (``make coverage COV_TOGGLE=1``, points in parentheses)
   :header-rows: 1
   :widths: 40 60

   * - Unit
     - Toggle
   * - ckd_top
     - 96.4 % (3,052)
   * - ckd_cmd
     - 94.9 % (10,932)
   * - ckd_dma
     - 98.6 % (21,140)
   * - ckd_dmrs
     - 15.7 % (118,654)
   * - ckd_ls
     - 99.9 % (15,064)
   * - ckd_fint
     - 99.7 % (21,892)
   * - ckd_tint
     - 98.8 % (8,510)
   * - ckd_cov
     - 99.6 % (17,568)
   * - ckd_wgt
     - 99.2 % (39,568)
   * - ckd_eq
     - 99.5 % (8,908)
   * - ckd_tdec
     - 95.5 % (49,076)
   * - ckd_llr
     - 96.8 % (7,732)
   * - leaf library
     - 77.4 % (59,244)
   * - all RTL
     - 69.2 % (381,340)

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Value
     - Measured by
   * - Use case 1 job, descriptor fetch to record (limit 90,000)
     - 78,959 cycles
     - ``make tb-test``, ``case_full_band_uc1``
   * - Use case 3 enabled unit-cycles against use case 1 (limit 15 %)
     - 8.1 %
     - ``make tb-test``, ``light_load``
   * - 24-PRB job at PRB 0, 124 and 249 of a 273-PRB carrier (margin 64
       cycles between positions)
     - 5,830, 5,827 and 5,815 cycles; unit counters within 15 cycles
     - ``make tb-test``, ``prb_position``
   * - Use case 5, the job after an abort with bursts in flight against the
       same job run alone after reset
     - identical LLR image and record, no write outside the LLR regions and
       the completion ring, at 5 abort points for each of 4 seeds
     - ``make tb-test``, ``abort_in_flight``
   * - Fixed-point model SINR against the float model (limit 0.5 dB)
     - 0.06 dB worst
     - ``make model-test``
   * - RTL SINR report against the float model (limit 0.5 dB)
     - 0.13 dB worst of 44 layers
     - ``make accuracy-test``
   * - RTL SINR report against the float model (limit 0.5 dB)
     - 0.10 dB worst of 672 layers
     - ``make accuracy``
   * - RTL LLR sign agreement with the float model where the raw BER is below
       1 % (limit 99.5 %)
     - 99.95 % lowest of 21 layers, 16 of them in four-layer jobs
     - ``make accuracy-test``
   * - RTL LLR sign agreement with the float model where the raw BER is below
       1 % (limit 99.5 %)
     - 99.91 % lowest of 237 layers, 177 of them in four-layer jobs
     - ``make accuracy``
   * - ckd_wgt initiation interval (limit 32 cycles)
     - 32 cycles
     - ``make unit-test``, ``dv/unit/wgt``
   * - RTL line and branch coverage of the top-level tests (target 90 %)
     - 96.7 % and 95.8 %; every unit at or above 90 %
     - ``make coverage``
   * - Functional cover points of the top-level tests
     - 206 of 208 bins
     - ``make coverage``

Not yet run or written
----------------------

``make coverage`` measures the top-level tests only, and the unit benches
are not in its figures. The top-level proofs
prove 17 of the 22 gate assertions unbounded and leave the other five and
the completion bound undecided (see Formal proofs). The accuracy sweeps use
only the two channels of
``dv/tests/cases/accuracy``. The four-layer 64QAM points keep a raw bit error
rate of 1 % to 3 % on most layers even at 30 dB, so the four-layer bits under
the sign agreement limit come mostly from the QPSK and 16QAM points.
