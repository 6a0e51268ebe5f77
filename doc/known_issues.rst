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
       and the reset checks after clock tree synthesis, and its detailed
       routing was stopped by the kernel for lack of memory at 12.1 GB,
       while other builds held most of the rest of the 24 GB. ckd_cmd stops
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
     - Seven of the 22 assertions are undecided. Hand-written invariants make
       15 of them inductive, and k-induction proves those unbounded (``make
       formal``, target ``formal-inv``, task gate_inv). The seven estimation
       streams (grid_est, pilot, slope, ls, resid, resid_est and chan) need
       the invariant that nothing of the estimation passes is left once
       est_done_q is set, which needs ordering facts for every stage of
       ckd_ls and ckd_fint and a model that keeps the products they use for
       control. On them abc pdr with the 15 proven ones assumed ends at its
       1,800 s limit at frame 36 (task gate_rest), pdr on each alone ends at
       its 300 s limit at frames 16 to 34, and the bounded task (abc bmc3)
       reaches frame 80 of the 1,000 that a one-PRB job needs in 1,200 s
       (target ``formal-gate``). The invariant that the sequence path of
       ckd_dma is idle outside the run window is not proven either, because
       the reservations of its buffer lanes have no invariant yet. The gate
       property holds in every simulation through the concurrent assertions
       in ``ckd_top``.
   * - ``make formal``, proof ``top`` completion
     - Not decided: abc bmc3 passes frames 0 to 1,128 of 1,132 at
       once, but the one check that decides the property, at frame 1,129,
       ran out of the 9 GB memory limit after 2 min 47 s (``make formal``,
       9 min 56 s with the model build). A second run with a 16 GB limit
       ran out of memory in the same check after 4 min 23 s, at 13.2 GB
       resident. The completion bound of 1,100 cycles for a
       one-PRB job is therefore not proven. Three of its six phases are
       traced maxima and not derived figures.

Missed targets
--------------

* Size and leakage budget. ``make synth`` of ``ckd_top`` gives 1,669,449
  cells and macros and 88,998 flip-flops, against the architecture's budget
  of 1.2 million and 80,000 (doc/synthesis.rst has the figures by unit). After
  two rounds of size work on every unit, the items below are what is left.
  The largest units are ckd_wgt, ckd_fint, ckd_eq, ckd_tdec and
  ckd_cov. Within a unit, ``make synth`` keeps each stage module as a module
  of its own, so no optimization crosses a stage boundary. ckd_fint and
  ckd_wgt synthesized flat as tops of their own come to 241,333 and 338,786
  cells, against 278,731 and 395,942 in the top's run. The figures below
  that say "synthesized alone" come from ``make synth SYNTH_TOPS=<unit>``
  runs made while a unit run still mapped the unit flat, before stage modules
  were kept, so the same target now gives somewhat larger figures.
* Setup at 2.78 ns in ``make synth`` of ``ckd_top``: the paths from the reset
  synchronizer into the bank requests of ckd_tdec's reorder RAMs fail by up
  to 29.4 ns, because ckd_tdec_reorder gates each request with the synchronized
  reset (``port_request_q[bank] && rst_ni``), and before placement that reset
  is one unbuffered net with tens of thousands of loads. Every other unit's
  worst path meets with at least 803.7 ps. Two fixes were tried. Dropping the
  reset term, which changes no function because ``port_request_q`` is cleared
  by the same reset, made the RAM wrapper's address assertion fire in the
  ckd_tdec bench on the first clock edge, before the reset had cleared the
  random initial request, so it was reverted. Declaring the synchronizer's
  output an ideal network in the report script did not change the timing in
  OpenSTA and was reverted. The next step is a bench reset that falls after
  time zero, or the request held low by a flop that the reset clears.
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
* ckd_ls (115,159 cells) and ckd_cov (162,057 cells) keep the multipliers
  that one RE per cycle needs. In pass 2 of use case 1 every RE carries the
  pilots of two layers on four antennas and every RE is a residual RE, so
  ckd_ls rotates eight values per cycle on eight rotators of three products,
  and ckd_cov forms four squares and six pair products of three multiplies
  for every residual. Sharing them would halve the rate of pass 2, about
  6,500 cycles in use case 1. The twelve sequence multiplies of ckd_cov serve
  DFT-s-OFDM jobs only. The despread chunk buffers of ckd_ls (four of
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
  ops on one complex multiplier, and the output stage lends its multiplier
  and reciprocal to the segment mean. The solve state is still held in flops:
  the accumulators and the copy of Z in the substitution engine (4,416 bits),
  the three solve slots of the LDL engine (3 × 1,037 bits), the copy of X in
  the output stage (1,280 bits) and the matrix registers of the build. Each
  of these arrays is read and written on several ports in one cycle and is
  below the 4,096 bits at which ``ckd_ram_1r1w`` chooses a macro, so moving
  it into a register file needs a new schedule. The limb multipliers of the
  two engines still register their partial products.
* ckd_tdec still misses its share of the size budget. Synthesized alone
  (``make synth SYNTH_TOPS=ckd_tdec``) it holds 178,483 cells, 7,877
  flip-flops and 75 macros, with 1,223 ps of setup slack. The stream brings
  one sample every cycle, so every slot keeps a whole butterfly and a
  three-multiply rotation. The 18 rotation multipliers, the three radix-5
  butterflies and the radix-3 products of five slots and the point hold most
  of the cells, and the pipeline registers of six slots most of the
  flip-flops. Going further needs a transform that reads several samples of a
  symbol from RAM per cycle instead of a delay-feedback chain.

* Coverage of lines and branches per unit (``make coverage``). The RTL as a
  whole reaches 95.1 % of its line points and 95.3 % of its branch points,
  but ckd_cmd reaches 88.5 % of its lines and ckd_llr 89.6 % of its branches.
  The misses lie in ckd_cmd_regs and ckd_cmd_decode and in the demapper and
  report formatter of ckd_llr, and their cause is not established.
  doc/verification.rst lists them with the other low figures.
* ckd_fint is still among the largest units. Synthesized alone (``make
  synth SYNTH_TOPS=ckd_fint``) it holds 241,333 cells and 12,111
  flip-flops, with 709 ps of setup slack. Most of its cells are multipliers
  that the rate needs. A type 1 pilot index arrives every four cycles with
  four layers and four antennas, so the filter keeps its 56 multipliers busy
  on every cycle of pass 2, and the ramp restore of two pilot REs per layer
  keeps 24 more. Fewer would need
  a slower filter, and at half rate pass 2 of use case 1 would take about
  6,500 cycles longer (two positions of 3,276 RE positions).
* ckd_eq synthesized alone (``make synth SYNTH_TOPS=ckd_eq``) holds 184,910
  cells, 7,308 flip-flops and 40 macros, with 642 ps of setup slack. Its 48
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

* Mutant m17 (``>>>`` to ``>>`` in the CORDIC input scaling of
  ckd_tint_cfo) survives and is waived. The shift keeps bits length-15 up to
  length of the 38-bit correlation, and a logical shift differs only in bits
  that reach the kept ones when the magnitude needs all 38 bits, which the
  unit's ``magnitude_fits`` assertion excludes. The argument is written in
  the table; an equivalence proof did not finish in 15 minutes.
* The DR-4 criterion (two layers in one CDM group at a 1 µs timing offset,
  SINR within 1 dB of the zero-offset case) is measured in the fixed-point
  and float models only (``make model-test``), because its channel is not
  among the accuracy cases that run through the RTL. Through the RTL,
  ``case_cdm_pairs_timing_1us`` holds CDM pairs at timing offsets near 1 µs
  to the fixed-point model's LLRs and reports within 1 LSB (``make
  tb-test``). On RTL copies that skip the pass-2 rotation of ckd_ls or
  despread before removing the ramp, the case fails.
* The ckd_eq weight RAM uses about 85 % of its macro bits (273 of 320 rows of
  the weight arrays, 1,092 of 1,280 rows of the value arrays), because a
  273-PRB carrier does not tile the 64-word and 256-word macros.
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
* Internal stream readies of ckd_cmd, ckd_dmrs and ckd_dma can be high while
  the block is in reset. No port of the block accepts a transfer then.
* The ckd_dmrs jump proof checks offsets below 64 by bounded model checking
  to depth 84 and proves the table stage by stage; the engine at larger
  offsets is covered by simulation only. The ckd_dma write-once proof is
  bounded at depth 14.
* A DFT-s-OFDM job with double-symbol DMRS takes both sequence banks for each
  pair, so the fill of the next pair waits for the last pilot of the current
  one and the pilot stream stops for the fill, about 2·6N/8 beats per pair.
  ``case_dfts_double_symbol`` runs such jobs at the top level.
* Two functional cover bins of ``make coverage`` cannot be hit: an abort in the
  weight solves while ckd_llr is gated, alone and with a read burst in flight.
  ckd_llr opens when ckd_dma takes the first data gather, at the end of
  estimation, so the clock enables never show that phase. Aborts during the
  solves are made by ``abort_in_flight`` and counted as aborts in detection.
* ``make coverage`` leaves 20 of the 53 valid DFT-s-OFDM sizes unrun, and
  ckd_lzc toggles about 32 % of its points.
* A disable or a fatal error frees the queue entries of descriptor fetches
  still in flight, so ckd_cmd_ring can issue new fetches before the dropped
  ones return. Its fetch counter stays within QueueDepth, as its
  ``outstanding_bounded`` assertion requires, only because ckd_dma takes one
  descriptor fetch at a time. With a ckd_dma that took more, the count could
  pass QueueDepth and, at twice the depth, wrap, and the beats of a dropped
  fetch would then be queued as a job and get a record. The ``cmd`` proof
  found this with ckd_dma free (a wrap in its two-entry queue) and now
  assumes ckd_dma's rule.
* After a descriptor fetch error while a job runs, DRING_CONS first points
  one past the running job and moves back to that job's own index only when
  its drain ends, because the ring keeps the running job's entry until then.
  The value is final before STATUS.IDLE is set, which is when firmware reads
  it. The ``cmd`` proof checks DRING_CONS only while the block is enabled
  without FATAL, and when it is idle.
* With the default ring bases a model case holds at most 255 jobs, because
  the completion ring starts 64 KB above the descriptor ring. The generator
  refuses a case whose rings overlap.
