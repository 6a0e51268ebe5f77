Design review
=============

The architecture was reviewed before any RTL by reviewers who had no part in
it and worked from the requirements and the plan alone. DR-14 covers the
ckd_wgt schedule of one solve every 32 cycles on shared engines, and DR-15 the
placement of transform stages on the ckd_tdec slots, both of which changed the
architecture and had the same review. Each finding was checked against the
plan, and the plan was changed as stated. The last two columns name the tests,
assertions or proofs that cover the finding and their result on the present
design, with the make target that ran them.

.. list-table::
   :header-rows: 1
   :widths: 6 24 7 23 22 18

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Last result
   * - DR-1
     - The gating plan clocked only tint, cov and wgt while wgt wrote segment-0
       weights into the eq weight RAM, CP-OFDM data crossed a gated tdec,
       reports went to a gated llr and coefficient registers sat in a gated
       fint. Every job would hang or lose data.
     - critical
     - eq is clocked from the first segment's solve, llr selects eq or tdec so
       CP-OFDM bypasses tdec, reports travel in band, coefficient banks are
       registers in cmd.
     - Concurrent assertion per inter-unit stream in ``ckd_top`` (valid
       implies the consumer's clock enable), on in every top-level test;
       top-level test ``coef_job``; proof ``top`` gate with its invariants
       (gate_inv and gate_rest); the 22 assertions also run in the proof
       harness under Verilator.
     - Assertions hold in every top-level test and ``coef_job`` passes
       (``make tb-test``). The harness runs hold every assertion (``make
       formal-sim``). The proof fails: gate_inv and est_chain prove 17 of the
       22 assertions unbounded, and pilot, slope, resid, resid_est and chan
       stay undecided (``make formal``).
   * - DR-2
     - The timing slope stopped in tint, so eq had nothing to restore the ramp
       with and every RE kept a phase of θ·k (0.19 rad per subcarrier at 1 µs).
     - critical
     - The slope goes with the channel-read response and the weight segment
       header to eq.
     - Top-level case ``case_timing_1us_256qam`` against the model.
     - Passes (``make tb-test``).
   * - DR-3
     - Each position was stored with its own slope, so the phase between
       positions held (θ₁ − θ₀)·k, up to 0.33 rad at PRB 272.
     - high
     - Pass 1 runs over all positions before any pass 2, giving one slope per
       layer per job.
     - Top-level case ``case_cfo_three_positions`` against the model, records
       with the CFO report and SINR included.
     - Passes (``make tb-test``).
   * - DR-4
     - Frequency despreading came before ramp removal, so a port leaked into
       its CDM partner at about sin α, near 20 dB of isolation at 0.5 µs.
     - high
     - In pass 2 ls rotates each layer's LS values by the job's slope before
       despreading.
     - Model test ``test_shared_cdm_group_with_timing_offset`` on the
       channel ``two_layers_shared_group_1us``, in the fixed-point and float
       models. Top-level case ``case_cdm_pairs_timing_1us`` against the
       model: CDM pairs of type 1, type 2 and double-symbol DMRS at timing
       offsets of 0.9 to 1 µs of either sign, one pair with unequal slopes.
     - Both pass (``make model-test``, ``make tb-test``). The case fails on
       an RTL copy with the ckd_ls slope held at zero and on one that
       despreads before removing the ramp, where the SINR report of the first
       job falls from 41.0 and 42.1 dB to 14.7 and 14.6 dB, as the
       fixed-point model gives with the same change.
   * - DR-5
     - A reset in mid-traffic would strand an open write burst and outstanding
       reads if the interconnect kept running; a fatal error could let a late
       record land in reinitialised rings.
     - high
     - rst_ni is ARESETn of both AXI ports; an unexpected response is dropped
       and flagged; a fatal error drains, writes no further record and sets
       IDLE after the drain; disabling also drains.
     - Top-level tests ``reset_traffic``, ``reset_solo``, ``reset_access``,
       ``fatal_fetch``, ``fatal_record``, ``unexpected``.
     - All pass (``make tb-test``).
   * - DR-6
     - Held operands of unused lanes kept values from an earlier job and were
       still summed, biasing a 2-antenna job that followed a 4×4 job.
     - high
     - Products of disabled lanes are forced to zero at adder inputs, with an
       assertion.
     - Top-level case ``case_lanes_4x4_then_2x1`` against the model, which
       computes each job alone. In every simulation the assertions
       ``disabled_lane_zero`` (ckd_cov, ckd_fint_filter, ckd_fint_resid,
       ckd_fint_slope), ``disabled_term_zero`` (ckd_cov_resid),
       ``disabled_layer_zero`` (ckd_eq) and ``disabled_antenna_zero``
       (ckd_eq_layer) check that a disabled lane adds zero.
     - Passes, with no assertion failing (``make tb-test``).
   * - DR-7
     - An abort naming a job that had just finished could write a second
       record or abort the next job; an abort in the same cycle as a read
       error had no defined status.
     - high
     - Abort compares the stored ring index; a job commits when its last LLR
       write response is counted; a later abort sets a status bit; BUS_ERROR
       wins a same-cycle tie.
     - Top-level tests ``abort_queued``, ``abort_running``, ``abort_miss``,
       ``abort_bus_error``, ``abort_commit``. At the top level the abort can
       only be swept across the error, so ``abort_bus_error`` checks both
       outcomes and their order. The ckd_cmd unit bench lines up the exact
       cycles: an abort of a running job before its commit, in its commit
       cycle and after it, and an abort in the same cycle as a read error.
     - All pass (``make tb-test``, ``make unit-test``).
   * - DR-8
     - The Gold start was taken from the PRB index, so every carrier with a
       nonzero N_grid^start got every pilot wrong.
     - high
     - The descriptor carries N_grid^start and the jump target counts from
       CRB 0, 15 jump stages.
     - ckd_dmrs unit bench against py3gpp at the largest CRB; top-level case
       ``case_carrier_edges`` with the pilot monitor; proof ``dmrs_jump`` and
       its assertions ``jump_x1_serial`` and ``jump_x2_serial`` in
       ckd_dmrs_jump.
     - All pass: the ckd_dmrs bench (``make unit-test``), the case
       (``make tb-test``) and the proof (``make formal``).
   * - DR-9
     - A 32-byte rule on grid strides refused the packed 273-PRB row of
       13,104 bytes, so the full-band job could not run.
     - high
     - Grid bases, strides and the sequence base need 4-byte alignment;
       ckd_dma aligns each antenna on its own.
     - ckd_dma unit bench with packed rows and every offset modulo 32;
       top-level cases ``case_full_band_packed`` and ``case_full_band_uc1``.
     - All pass: the ckd_dma bench (``make unit-test``) and both cases
       (``make tb-test``).
   * - DR-10
     - A 32-bit sequence RAM took one value per cycle while fill beats carry
       eight, holding RREADY low for about 1,400 cycles.
     - low
     - Sequence RAM words are 256 bits, one fill beat per word.
     - ckd_dmrs bench, ``dr10_largest_270prb`` and
       ``dr10_full_last_beat_240prb``: every beat of a symbol's fill is taken
       one cycle after the one before it, and every value reaches its pilot.
     - Passes (``make -C dv/unit/dmrs test``).
   * - DR-11
     - With one exponent per PRB and 16-bit mantissas, later LDL pivots at
       30 dB kept only a few significant bits.
     - advisory
     - Each pivot and its reciprocal keep their own exponent.
     - Model accuracy test at 30 dB with four layers (fixed against float)
       and the ckd_wgt unit bench, bit-exact against the fixed-point solve
       and within its bounds of a double-precision solve. The RTL's LLRs are
       within 1 LSB of the model on every top-level CP-OFDM case.
     - All pass: the model test (``make model-test``), the ckd_wgt bench
       (``make unit-test``) and every CP-OFDM case (``make tb-test``).
   * - DR-12
     - After a disable or a fatal error the plan left the fetched but unstarted
       descriptors and the ring indices undefined, so a restart could run
       stale jobs into reused buffers or silently lose them.
     - high
     - Queued jobs are discarded without records before IDLE is set and
       DRING_CONS is set back to the oldest descriptor without a record.
       Re-enabling fetches them again; rewriting the ring registers drops them
       and zeroes both indices.
     - Top-level tests ``disable``, ``disable_running`` and ``fatal_fetch``;
       ``reg_access`` for the indices zeroed by a ring register write.
     - All pass (``make tb-test``).
   * - DR-13
     - A double-symbol position had no defined time. With pairs {3, 4} and
       {10, 11}, symbol 7 is nearer the second pair by first symbol but ties
       by midpoint, and derotating from symbol 3 instead of 3.5 leaves
       0.056 rad at 500 Hz, an error floor near −25 dB.
     - high
     - A position's time is the midpoint of its symbols in half-symbol units,
       used for the segment map, the CFO estimate and derotation.
     - ckd_cmd_decode unit bench (segment ties, including double symbol);
       model test of ``double_symbol_cfo`` against the transmitted symbols;
       top-level case ``case_double_symbol_cfo``.
     - All pass: the decode bench (``make unit-test``), the model test
       (``make model-test``) and the case (``make tb-test``).
   * - DR-14
     - ckd_wgt starts one PRB-segment solve every 32 cycles, and each
       substitution lane has one complex multiplier whose product is added to
       its row four steps after issue. With the ops of one solve issued in
       dependence order, an op reads a row of z before the op that updates it
       has been added, and an op issued after step 26 of the 32 is still in
       flight at the frame boundary and lands in the next solve's
       accumulator.
     - high
     - The forward substitution of the newer solve and the back substitution
       of the older one are interleaved in one fixed op table, so an op reads
       a row five steps after the last op that wrote it, and the last op ends
       before the frame boundary (assertions ``schedule_fits`` and
       ``no_op_at_frame_end``). Segment 0 of use case 1 then takes 273 × 32 =
       8,736 cycles.
     - ckd_wgt bench: the first job of every run goes at full rate, bit-exact
       against the fixed-point solve, and fails if two PRB transfers are more
       than 32 cycles apart. Top-level case ``case_full_band_uc1`` (use
       case 1) against its 90,000-cycle limit.
     - Both pass: the bench with a longest interval of 32 cycles in all five
       runs (``make -C dv/unit/wgt test``), and ``case_full_band_uc1`` in
       78,959 cycles (``make tb-test``).
   * - DR-15
     - The plan named the stage delay RAMs of ckd_tdec but not which hardware
       stage runs which stage of a transform. With six slots and radix 5 built
       in the last three only, stages placed in plan order from slot 0 put
       radix 5 of N = 125 (M = 1,500, stages 4, 5, 5, 5 and the radix-3 point)
       into slots 1 and 2, which have neither a radix-5 butterfly nor a fourth
       bank. N = 5, 25, 75 and 250 fail the same way.
     - high
     - The 4s, the 2 and the 3s of the plan run from slot 0 upwards and the 5s
       end in slot 5. The slots between them pass their input straight on, and
       each slot's bank depths are the longest lengths that this order gives
       it.
     - ckd_tdec unit bench: every one of the 53 sizes N = 2^a·3^b·5^c up to
       273 runs to its end, checked bit for bit against the fixed-point model
       and with an error below −55 dB against ``numpy.fft``, with two seeds.
     - Passes, 53 of 53 sizes (``make -C dv/unit/tdec test``).

PT-RS phase tracking
--------------------

The PT-RS addition had the same review before its RTL, by a reviewer with no
part in it who read the requirements and the whole plan. The findings keep
the labels below.

.. list-table::
   :header-rows: 1
   :widths: 6 24 7 23 22 18

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Last result
   * - PR-1
     - Symbols between the segment's DMRS and a PT-RS symbol on its far side
       took a CPE measured across the DMRS. With DMRS at 2, 5, 8 and 11 and
       L = 2, symbols 3, 6 and 9 took the CPE from the far side of their own
       DMRS, and a drift of 0.1 rad per symbol tripled their phase error.
     - high
     - The segment's DMRS symbols are reference points with a CPE of 0.
       CP-OFDM interpolates between the nearest reference points on either
       side and holds beyond the outermost.
     - Top-level case ``case_ptrs_drift`` (DMRS at 2, 5, 8, 11 with L = 2, at
       2 and 11 with L = 4, and a drift that wraps the interpolation) against
       the fixed-point model; ckd_eq bench drift cases, which compare every
       interpolated CPE; model tests ``test_ptrs_phase``.
     - ``case_ptrs_drift`` passes (``make tb-test``). The ckd_eq bench passes
       seeds 1 to 3 (``make -C dv/unit/eq test``), and the model tests pass
       (``make model-test``).
   * - PR-2
     - A one-PRB job with K = 2 and k_ref^RB = 1 passed validation with no
       PT-RS PRB in the allocation. The PT-RS gather read nothing and sent no
       last transfer, and ckd_eq waited for ever.
     - high
     - k_ref^RB must be below N_RB mod K where that is not zero, else below
       K. Every PT-RS gather, an empty one included, ends with its last
       transfer, and a zero correlation sum gives a CPE of 0.
     - Top-level test ``ptrs_validation`` (k_ref^RB at and past its limit at
       N_RB 1, 2, 3 and 273 with K 2 and 4); ckd_cmd_decode bench; the empty
       PT-RS symbol in the ckd_dma and ckd_eq benches. The rule leaves every
       valid port at least one PRB, so no valid job has an empty PT-RS
       symbol and the top-level case cannot be built.
     - ``ptrs_validation`` passes (``make tb-test``), and the decode, ckd_dma
       and ckd_eq benches pass (``make unit-test``).
   * - PR-3
     - Sparse single-beat PT-RS reads issued between the weight solve and the
       data pass pushed use case 6 past 100,000 cycles at a read round trip
       above about 51 cycles (105,300 at 64).
     - high
     - PT-RS REs are fetched one symbol ahead on read ID 3 into a one-symbol
       buffer while the data reads stream, and ckd_eq spends one cycle per
       PT-RS RE.
     - Top-level case ``case_ptrs_uc6`` against 90,000 cycles with the
       memory settings of use case 1, and ``ptrs_round_trip`` at a fixed read
       round trip of 64 cycles.
     - ``case_ptrs_uc6`` completes in 79,917 cycles, and ``ptrs_round_trip``
       reports 74,454 cycles at a 64-cycle round trip (``make tb-test``).
   * - PR-4
     - (N_group, N_samp) = (8, 2) passed the range checks but is no row of
       the group pattern table, and PT-RS fields of the other waveform were
       accepted.
     - low
     - Validation checks the pair against the rows of the table and rejects
       the PT-RS fields of the other waveform (codes ``PTRS_PATTERN`` and
       ``PTRS_WAVEFORM``).
     - Top-level test ``ptrs_validation`` and cases ``case_ptrs_pattern`` and
       ``case_ptrs_invalid`` (every pair outside the table, each
       cross-waveform field); ckd_cmd_decode bench.
     - ``ptrs_validation``, ``case_ptrs_pattern`` and ``case_ptrs_invalid``
       pass (``make tb-test``), and the decode bench passes (``make
       unit-test``).
