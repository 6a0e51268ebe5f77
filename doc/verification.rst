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
       λ = 1 and the largest CRB), position table entries typed from
       TS 38.211, c_init corner cases, descriptor and validation codes, the
       shared operators, the transform decoder against numpy.fft, fixed
       against float accuracy (SINR within 0.5 dB, LLR sign agreement of
       99.5 % where the raw BER is below 1 %) for 2 and 4 layers at 0 to
       30 dB with timing and frequency offsets, DR-4 and DR-13 checks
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
   * - Formal
     - SymbiYosys: ckd_dmrs jump-ahead against serial stepping; ckd_dma burst
       accounting and write-once
     - ``make formal``

``make test`` runs the model tests, every unit bench and the top-level tests.
Assertions are on in every simulation, including the assertion in
``ckd_top`` that a valid stream never meets a gated consumer (DR-1).

Top-level testbench
-------------------

The memory model holds a sparse image of 32-byte beats. Each channel has its
own random latency and backpressure from the test's seed. Reads of different
IDs may complete out of order, and error responses and unexpected responses
can be injected. Monitors fail a test on a write outside the running job's
LLR regions and the completion ring, on an LLR byte written twice in a job, on
a burst that crosses 4 KB and on any grid read of a job that must not touch
memory. LLR bytes compare within ±1 LSB of the model, record reports within
±1 LSB, and status, error code, tag and byte counts exactly. A cycle watchdog
ends a test that makes no progress.

The testbench starts from random initial state. Because a reset synchronizer
that starts from random state sees no reset edge, the testbench runs a few
cycles, then asserts reset, and turns its checks and the RTL assertions on two
cycles into the reset.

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
     - aborts just before and at or after the commit point (DR-7)
   * - ``read_error``
     - grid read error ends the job with BUS_ERROR
   * - ``fatal_fetch``, ``fatal_record``
     - fatal descriptor fetch and record write errors, rewind (DR-5, DR-12)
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

Model cases
-----------

Each case in ``dv/tests/cases`` runs at the top level as ``case_<name>``.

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
   * - ``cfo_three_positions``
     - CFO with three DMRS positions (DR-3)
   * - ``double_symbol_cfo``
     - double-symbol DMRS with CFO (DR-13)
   * - ``back_to_back``, ``antennas_1_2_4``
     - back-to-back jobs of different kinds, 1, 2 and 4 antennas
   * - ``lanes_4x4_then_2x1``
     - a 4-antenna 4-layer job followed by a 2-antenna one-layer job (DR-6)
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
     - use case 4, 16 jobs with DFT-s-OFDM and pi/2-BPSK
   * - ``dfts_bpsk_qpsk``, ``dfts_low_snr``
     - DFT-s-OFDM jobs, the second at low SNR so that its LLRs are not clipped

Formal proofs
-------------

``make formal`` runs SymbiYosys on reduced configurations. Each property is
an immediate assertion in a wrapper under ``dv/formal`` and the same property
is a concurrent assertion in the RTL. The proofs are not yet part of CI.

.. list-table::
   :header-rows: 1
   :widths: 24 48 28

   * - Proof
     - Property
     - Depth and scope
   * - ``dmrs_jump`` jump
     - jump-ahead equals serial stepping for any x2 state
     - start offsets below 64, bounded to depth 84, which completes every
       offset in that range
   * - ``dmrs_jump`` table
     - stage 0 is one step and stage k+1 is stage k applied twice, for both
       matrix tables
     - unbounded (the map is linear, so the 31 unit vectors cover every state)
   * - ``dma`` read
     - one response per read burst and per ID, unexpected responses flagged
       exactly, at most MaxReads outstanding, no 4 KB crossing
     - unbounded (abc pdr); IdWidth 2, MaxReads 4, two antennas
   * - ``dma`` write
     - one response per write burst, unexpected responses flagged exactly, at
       most MaxWrites outstanding, no 4 KB crossing
     - unbounded (abc pdr); MaxWrites 2, one layer, 4-beat bursts
   * - ``dma`` write order
     - each LLR beat address written at most once per job, W never ahead of AW
     - bounded to depth 14

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Value
     - Measured by
   * - Use case 1 job, descriptor fetch to record (limit 90,000)
     - 77,438 cycles
     - ``make tb-test``, ``case_full_band_uc1``
   * - Use case 3 enabled unit-cycles against use case 1 (limit 15 %)
     - 8.1 %
     - ``make tb-test``, ``light_load``
   * - Fixed-point model SINR against the float model (limit 0.5 dB)
     - 0.06 dB worst
     - ``make model-test``
   * - ckd_wgt initiation interval (limit 32 cycles)
     - 27 cycles
     - ``make unit-test``, ``dv/unit/wgt``

Not yet run or written
----------------------

``make coverage`` and ``make mutants`` do not exist yet, so line, branch and
cover-point coverage has not been measured and no mutation table has been
drawn. The formal properties "no valid reaches a gated unit" and "a small-grid
job completes within a bound" are not written. The accuracy cases with two and
four layers at 0 to 30 dB run in the model only, not through the RTL.
