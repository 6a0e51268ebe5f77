Known issues
============

Each line names the issue, where it shows and why it is open. Tests listed in
``dv/tests/known_failing.txt`` run in every ``make test`` and are reported as
known failures there.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Layout
     - ``make pnr`` places and routes ckd_dmrs and ckd_cmd, the two units
       under 45,000 cells, as tops of their own (doc/synthesis.rst, section
       Layout). No routed figure is known yet. ckd_dmrs meets setup, hold
       and the reset checks after clock tree synthesis. Its detailed
       routing was stopped by the kernel for lack of memory at 12.1 GB,
       while other builds held most of the rest of the 24 GB, and two later
       runs were stopped for time, the last in its second pass with 2,131
       violations left (doc/synthesis.rst, section Layout). A run alone on
       the machine needs about 13 GB and more than an hour of detailed
       routing. ckd_cmd stops
       in clock tree synthesis (see Missed targets). The other units were
       not tried, because a run takes several hours on the shared machine.
       The ckd_dmrs run peaked at 0.9 GB in global placement and at more
       than 12 GB in detailed routing, so the placement of the next smallest unit, ckd_dma
       (67,448 cells), would fit in 20 GB but its detailed routing would
       not, by the same measure.
   * - Layout of ``ckd_top``
     - ``ckd_top`` cannot be placed and routed on a 24 GB machine. The
       detailed routing of ckd_dmrs took more than 12 GB for 32,000 cells,
       so the 1.67 million cells and macros of ``ckd_top`` would need more
       than 500 GB by the same measure. Its timing is the whole-block figure of
       ``make synth``, taken before placement with an unbuffered reset, so
       the recovery and removal checks of the synchronized reset are timed
       only in the unit layouts.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Failure
   * - ``make formal``, proof ``top`` gate
     - Five of the 22 assertions are undecided: pilot, slope, resid,
       resid_est and chan. gate_inv proves 15 of them by k-induction with
       hand-written invariants (``make formal``, target ``formal-inv``), and
       est_chain proves grid_est and ls with the proven lemmas of
       ckd_dma_gather, ckd_ls and ckd_fint assumed (target ``formal-est``).
       Its cover task, which would show that these assumptions admit a grid
       entry taken by ckd_ls, reached no trace up to step 77 and ended at its
       1,500 s limit in step 78 (smtbmc with yices, 0.18 GB), so the two
       proofs are not shown to be free of vacuity.
       Two attempts on the other five with unit lemmas did not decide them.
       abc pdr on the seven open ones with the idle lemmas of the four units
       assumed ended at its 1,200 s limit at frame 20 with none proved, at
       0.33 GB (task est_lemmas). k-induction to depth 6 with invariants on
       what is left once est_done_q is set failed its induction step on
       ckd_dmrs and ckd_ls after 2 min 19 s, at 0.26 GB. On each alone, pdr
       without the lemmas ends at its 300 s limit at frames 19 (pilot), 21
       (slope), 16 (resid), 23 (resid_est) and 20 (chan) (target
       ``formal-gate``). Each needs a fact that no lemma states yet. chan
       needs ckd_fint to emit no channel estimate after the last one, which
       fails on the unit alone because ckd_fint copies a free job in every
       cycle, so the lemma needs a constant job as an input assumption that
       the top level proves. slope needs the slope of the first pass to be
       taken before the second pass, pilot needs ckd_dmrs and ckd_dma_gather
       to give the same number of entries per command, and resid and
       resid_est need the residual paths of ckd_ls and ckd_fint to drain
       before est_done_q and solve_done_q are set. The invariant that the
       sequence path of ckd_dma is idle outside the run window is not proven
       either, because the reservations of its buffer lanes have no
       invariant yet. The gate property holds in every simulation through
       the concurrent assertions in ``ckd_top``.
   * - ``make formal``, proof ``top`` completion
     - Not decided, so the completion bound of 1,100 cycles for a one-PRB job
       is not proven. Four runs ended undecided. The best, abc bmc3 with a
       16 GB limit, passed frames 0 to 1,128 of 1,132 and ran out of memory
       in the one check that decides the property, at frame 1,129, after
       4 min 23 s at 13.2 GB resident (a 9 GB limit ended the same way after
       2 min 47 s). abc signal correspondence ahead of bmc3 had not finished
       after 24 min (7 GB limit), and abc pdr ended at its 1,200 s limit at
       frame 46 (3.5 GB limit, 0.55 GB peak). The six phase bounds sum to
       1,064 cycles. Those of pass 2, the solves and detection are derived
       from the RTL, but the solves and detection take a few fixed latencies
       from a trace, pass 2 relies on pass 1 ending before it starts, which
       is traced, and no bound per phase has been proven. A bounded run of
       the pass 2 bound alone (task phase, 5 GB limit) ended with a
       counterexample to its own start assertion in frame 386, most likely
       from a descriptor that fails validation; the assertion was narrowed
       and the task has not been run again.

Missed targets
--------------

* Size and leakage budget. ``make synth`` of ``ckd_top``, with every unit
  mapped flat, gives 1,549,393 cells and macros and 90,433 flip-flops,
  against the architecture's budget of 1.2 million and 80,000
  (doc/synthesis.rst has the figures by unit). After three rounds of size
  work, the items below are what is left. The largest units are ckd_wgt
  (340,770 cells), ckd_fint (241,270), ckd_tdec (193,351), ckd_eq (188,020)
  and ckd_cov (157,132). The short stage banks of ckd_tdec moved from macros
  into flops for their leakage, which added about 2,900 flip-flops. The unit
  items below quote ``make synth SYNTH_TOPS=<unit>`` runs made while unit
  runs still kept their stage modules, so their cell counts are higher than
  the flat figures of the top run.
* Layout of ckd_cmd (``make pnr-ckd_cmd``): the run stops in clock tree
  synthesis. Hold repair at BC needs more than 8,066 buffers, the resizer's
  limit of 20% of the instances, because the minimum input delays are set
  against the ideal clock and the unit's registers see the insertion delay
  of its own clock tree, so every short path from an input port falls short
  of hold. With the limit raised to 40% (``syn/pnr_cts.tcl``) hold is met
  with 12,372 buffers, and detailed placement then fails to place 73 of them
  (DPL-0036). The best figure is 816.4 ps of worst setup and recovery slack
  after placement, with ideal clocks. The next step is a minimum input delay
  that includes the insertion delay of the clock tree at the launching
  flops in ``ckd_top``.
* ckd_ls and ckd_cov keep the multipliers that one RE per cycle needs.
  ``make synth SYNTH_TOPS=ckd_ls`` gives 113,355 cells and 10,897 flip-flops
  with 755.9 ps of setup slack, against 115,159 cells, 10,897 flip-flops and
  765.3 ps on the same flow before the two rotator slots read one two-angle
  sine table and the rotators were built from ckd_cmul. ``make synth
  SYNTH_TOPS=ckd_cov`` gives 171,507 cells, 7,105 flip-flops and 13 macros
  with 1,044.1 ps, against 170,470 cells and 7,261 flip-flops before the
  layer 0 residual term of both waveforms moved onto the twelve multipliers
  that served DFT-s-OFDM only. The residual stage ckd_cov_resid went from
  54,668 to 52,267 cells and from 2,464 to 2,320 flip-flops, while the
  unit's own logic, whose RTL did not change, was mapped to 3,523 more
  cells. The cause of that difference is not established. The twelve
  multipliers now also switch on the CP-OFDM residual REs that carry a
  layer 0 pilot, where a sign change sufficed before. In pass 2 of use case
  1 every RE carries the pilots of two layers on four antennas and every RE
  is a residual RE, so ckd_ls rotates eight values per cycle on eight
  rotators of three products, and ckd_cov forms four squares, six pair
  products of three multiplies and the layer 0 term of four antennas for
  every residual. Sharing them would halve the rate of pass 2, about 6,500
  cycles in use case 1. The despread chunk buffers of ckd_ls (four of
  912 bits) stay flops, because each layer writes its own buffer in the same
  cycle as the others and a 6-word buffer would fill under a fifth of a
  register-file macro.
* ckd_wgt is still the largest unit. ``make synth SYNTH_TOPS=ckd_wgt`` gives
  338,786 cells and 20,808 registers with 193 ps of setup slack, down from
  about 644,000 cells and 30,400 registers in its four stages synthesized
  alone before the multipliers were shared. The registers lie in the substitution engine (9,085), the LDL engine
  (5,138), the output stage (3,284), the build (2,758) and the unit top. The
  multipliers are shared: each layer lane of the build forms the data scale
  and H·Hᴴ on one complex multiplier of three products, the substitution
  engine runs two layers per lane, the LDL engine runs its column and Schur
  ops on one complex multiplier, and the output stage lends its multiplier,
  reciprocal, beta normaliser and SINR shifter to the segment mean. With the
  normaliser and the shifter shared, ``make synth SYNTH_TOPS=ckd_wgt_out``
  gives 40,270 cells and 3,285 registers with 857 ps of setup slack, against
  41,986 cells, 3,286 registers and 878 ps before. The worst path of both
  runs goes from ``job_i`` to ``weights_o`` and does not pass the shared
  logic. The figures of the whole unit above were not measured again. The solve state is still held in flops:
  the accumulators and the copy of Z in the substitution engine (4,416 bits),
  the three solve slots of the LDL engine (3 × 1,037 bits), the copy of X in
  the output stage (1,280 bits) and the matrix registers of the build. Each
  of these arrays is read and written on several ports in one cycle and is
  below the 4,096 bits at which ``ckd_ram_1r1w`` chooses a macro, so moving
  it into a register file needs a new schedule. The limb multipliers of the
  two engines still register their partial products.
* ckd_tdec still misses its share of the size budget. Synthesized alone
  (``make synth SYNTH_TOPS=ckd_tdec``) it holds 197,168 cells, 10,793
  flip-flops and 67 macros, with 1,237.8 ps of setup slack. Its eight stage
  banks of 15 and 3 words moved from macros into flops for their leakage,
  which added 14,810 cells and 2,872 flip-flops to the 182,358 cells, 7,921
  flip-flops and 75 macros before (doc/synthesis.rst compares the two). The
  stream brings one sample every cycle, so every slot keeps a whole butterfly
  and a three-multiply rotation. The 18 rotation multipliers, the three radix-5
  butterflies and the radix-3 products of five slots and the point hold most
  of the cells, and the pipeline registers of six slots most of the
  flip-flops. Going further needs a transform that reads several samples of a
  symbol from RAM per cycle instead of a delay-feedback chain.

* Verilator 5.052 never counts the taken arm of an ``if`` whose body is a
  ``return`` inside a function, so such a clamp reads as missed however
  often it acts. ckd_llr wrote its clamps that way and reached 89.6 % of
  its branches in ``make coverage``. Its clamps now end in one ``return``,
  and the same target gives ckd_llr 100.0 % of 119 line points and 96.7 %
  of 122 branch points (doc/verification.rst gives the misses). The functions of ckd_cmul, ckd_cov_resid,
  ckd_eq_layer, ckd_fint, ckd_fint_rotate, ckd_ls_despread, ckd_tdec,
  ckd_tdec_pkg, ckd_wgt_ldl, ckd_wgt_pkg, ckd_wgt_seq and ckd_wgt_subst
  still return inside an ``if``, so their branch figures are lower than what
  the tests reach.
* ckd_fint is still among the largest units. Synthesized alone (``make
  synth SYNTH_TOPS=ckd_fint``) with its stage modules kept, it held 278,731
  cells and 12,167 flip-flops, with 652 ps of setup slack, before the slope
  angle moved to the folded ``ckd_cordic``. The unit was not synthesized
  again after that change. ``make synth SYNTH_TOPS=ckd_fint_slope`` gives
  14,545 cells, 1,098 flip-flops and 899 ps of setup slack with the folded
  ``ckd_cordic``, against 14,469 cells, 1,098 flip-flops and 883 ps with the
  CORDIC written out in the module. The same run on the old module with one
  register renamed gave 14,398 cells and 893 ps, so the difference lies
  within the mapping's variation. Most of its cells are multipliers
  that the rate needs. A type 1 pilot index arrives every four cycles with
  four layers and four antennas, so the filter keeps its 56 multipliers busy
  on every cycle of pass 2, and the ramp restore of two pilot REs per layer
  keeps 24 more. Fewer would need
  a slower filter, and at half rate pass 2 of use case 1 would take about
  6,500 cycles longer (two positions of 3,276 RE positions).
* ckd_eq synthesized alone (``make synth SYNTH_TOPS=ckd_eq``) holds 187,441
  cells, 7,284 flip-flops and 28 macros in 46,534 µm², with 660 ps of setup
  slack (184,910 cells, 7,308 flip-flops and 40 macros in 60,213 µm² before
  the weight RAM took 256 × 256 macros). Its 48
  multipliers of the 4×4 weight apply, 12 of the rotation and 8 of the bias
  removal each serve one layer of one RE position in every cycle, because
  the architecture's rate is one RE position per cycle. Only the CFO drift is
  formed once per PRB, on one shared multiplier.
* ckd_llr synthesized alone (``make synth SYNTH_TOPS=ckd_llr``) holds 119,122
  cells and 4,983 flip-flops, with 366 ps of setup slack. Each of its four
  demappers forms eight bit metrics of one RE position in every cycle, with a
  product, a rounding shift and a clamp per bit, because four layers of
  256QAM need all 32 in every cycle.

Weaknesses
----------

* ckd_dma_gather reports idle while a read beat still waits in one of its
  lane buffers, because the buffer counts are not part of ``idle_o``. The
  ``dma_grid`` lemma proof therefore adds empty lane buffers to its stays-idle
  condition. Whether a beat can be left in a buffer while no segment is
  pending, and so let ckd_cmd close the gate of ckd_dma over it, was not
  shown either way.
* Mutant m17 (``>>>`` to ``>>`` in the CORDIC input scaling of
  ckd_tint_cfo) survives and is waived. The shift keeps bits length-15 up to
  length of the 38-bit correlation, and a logical shift differs only in bits
  that reach the kept ones when the magnitude needs all 38 bits, which the
  unit's ``magnitude_fits`` assertion excludes. The argument is written in
  the table; an equivalence proof did not finish in 15 minutes.
* Mutant m64 (the z operand load of a disabled layer in ckd_wgt_subst made
  unconditional) survives and is waived. The load copies the layer's
  accumulators, which are never written while it is disabled, and the mutant
  makes that copy on every idle cycle, reset included, so the operand changes
  only in reset, where the hold assertion is off. A flush in mid-solve
  followed without an idle cycle by a job that disables the layer would show
  it, and the unit bench has no such case.
* In ckd_wgt_build the channel operands of a disabled antenna or layer lane
  are written with zero at every solve instead of holding, because the
  entries of A for unused antennas must be zero before the normalisation. They
  change at most once per job, at the first solve, and never take the lane's
  channel value (assertion ``lane_operand_held``).
* After a flush, the folded CORDIC of ckd_fint_slope finishes the angle it
  is working on, at most seven cycles, and its result is dropped because no
  slope solve is running. The slope's idle output does not include this, so
  the unit clock can stop while the CORDIC is busy, and it then finishes on
  the first cycles of the next job, long before that job's first angle.
* The DR-4 criterion (two layers in one CDM group at a 1 µs timing offset,
  SINR within 1 dB of the zero-offset case) is measured in the fixed-point
  and float models only (``make model-test``), because its channel is not
  among the accuracy cases that run through the RTL. Through the RTL,
  ``case_cdm_pairs_timing_1us`` holds CDM pairs at timing offsets near 1 µs
  to the fixed-point model's LLRs and reports within 1 LSB (``make
  tb-test``). On RTL copies that skip the pass-2 rotation of ckd_ls or
  despread before removing the ramp, the case fails.
* The ckd_eq weight RAM uses 86 % of its macro bits (428,064 of 499,712). A
  weight array of 273 words is one 256 × 256 and one 64 × 256 macro, so 273
  of its 320 rows are used, and a value array of 1,092 words is four rows of
  256 × 34 macros and a last row of 128 × 64 macros, so 1,092 of 1,152 rows
  are used, in 68 of 128 bits in the last row. A 273-PRB carrier does not
  tile the 64-word and 256-word macros, and only the 32-word register file
  would fit the weight arrays more closely (88 % of its bits, in 54 macros
  per array instead of two).
* The macro choice of the RAM wrappers charges each macro 4,096 bits on top
  of its own bits, but the Liberty file of every macro gives the same leakage
  of 128.9 µW, that of about 19,000 flip-flops of the kind the flow maps
  (DFFHQx4_ASAP7_75t_R, 6.7 nW). By leakage fewer and larger macros would
  often win. The 75 macros of ckd_tdec before its short banks moved to flops
  leaked 9,668 µW of the unit's 10,027 µW, and its two reorder banks take 26
  macros of 256 × 32 where four of 2048 × 39 would hold them with 2,836 µW
  less leakage and 4,472 µm² more macro area. The rule is unchanged, and
  ``ckd_ram_sp`` only uses the leakage to refuse a last-row macro that adds
  macros.
* ``recip(0x8000)`` returns 65532, so the DFT-s-OFDM segment mean of beta is
  about 6e-5 low for a power-of-two PRB count, which moves the segment SINR
  by up to about 10 % above 30 dB.
* The covariance is kept in units of 64 grid LSB², which is coarse when the
  noise is small against the signal. The cases use a diagonal loading of 4.
* The ckd_wgt unit bench bounds the weight error by 2^-10 + 2^10 / λmin(An),
  a bound fitted to the reference's results over 60 seeds, not derived.
* ckd_fint holds the LS stream at the end of each position in pass 2 to flush
  the filter. Its LS input register takes a pilot only when empty, so the
  stream catches up more slowly after the flush. In the unit bench's
  full-rate four-position job the LS stream runs up to 23 cycles late and the
  last estimate ends 32 cycles after an ideal unit (limit 48).
* ckd_tint sweeps a PRB in four cycles per position, so a four-position job
  ends its CFO sweep about 4 cycles per PRB (about 1,100 cycles at 273 PRBs)
  after the last channel transfer. Jobs of up to three positions are not
  delayed.
* The running job's FIR bank (1,792 bits) is copied from the coefficient RAM
  of ckd_cmd into flops, and the pilot window of ckd_fint (3,584 bits) stays
  flops. The bank reaches ckd_fint as part of the job struct. The window is
  read one antenna per cycle, but a push writes all four antennas of a cell at
  once, and a RAM per cell would need a register of its own output before the
  multipliers.
* The second estimation pass of a job waits for the copy of its FIR bank,
  which ends about 115 cycles after the job starts, so a job whose first
  pass is shorter (a few PRBs with one or two positions) starts its second
  pass later than before.
* The list of flip-flops without reset in the verification chapter (Undefined
  values) is static and covers only what the completion model keeps. The
  product datapaths that the model cuts hold further flip-flops without
  reset, which are not listed.
* Internal stream readies of ckd_cmd, ckd_dmrs and ckd_dma can be high while
  the block is in reset. No port of the block accepts a transfer then.
* The ckd_dmrs jump proof checks offsets below 64 by bounded model checking
  to depth 84 and proves the table stage by stage; the engine at larger
  offsets is covered by simulation only. The ckd_dma write-once property is
  proven unbounded, but the W-ordering property of ckd_dma_write
  (``w_behind_aw``) is still bounded at depth 14, and "every LLR byte of a
  job written at least once" is checked in simulation only, by the LLR image
  check of the top-level model cases.
* A DFT-s-OFDM job with double-symbol DMRS takes both sequence banks for each
  pair, so the fill of the next pair waits for the last pilot of the current
  one and the pilot stream stops for the fill, about 2·6N/8 beats per pair.
  ``case_dfts_double_symbol`` runs such jobs at the top level.
* Two functional cover bins of ``make coverage`` cannot be hit: an abort in the
  weight solves while ckd_llr is gated, alone and with a read burst in flight.
  ckd_llr opens at the end of estimation, together with ckd_wgt, so the clock
  enables never show that phase. Aborts during the
  solves are made by ``abort_in_flight`` and counted as aborts in detection.
* ``make coverage`` leaves 20 of the 53 valid DFT-s-OFDM sizes unrun, and
  ckd_lzc toggles about 32 % of its points.
* After a descriptor fetch error while a job runs, DRING_CONS first points
  one past the running job and moves back to that job's own index only when
  its drain ends, because the ring keeps the running job's entry until then.
  The value is final before STATUS.IDLE is set, which is when firmware reads
  it. The ``cmd`` proof checks DRING_CONS only while the block is enabled,
  FATAL is clear and no error response arrives, and when it is idle.
* With the default ring bases a model case holds at most 255 jobs, because
  the completion ring starts 64 KB above the descriptor ring. The generator
  refuses a case whose rings overlap.
* The grid-read check of a model case allows the windows of every job of the
  case, because jobs overlap in the pipeline and the memory model cannot tell
  which job a read belongs to. A job that read the rows of another job of the
  same case would pass it. Only ``prb_position``, which runs one job at a
  time, holds each read to the running job's own PRB range and symbols.
* The testbench sees the rule that SRAM banks are selected only on access
  from outside the RAM wrappers. It counts macro selects, checks that none
  happens while the block is idle and that a job makes the same number at
  every PRB position, but it cannot tell a select whose data is used from one
  whose data is dropped.
* ``prb_position`` holds the positions to 64 cycles with a fixed read latency
  and no backpressure only. Under the random latency of the other tests the
  position cost is not measured.
