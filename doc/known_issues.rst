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
   * - Coverage target
     - ``make coverage`` is not written yet.
   * - Synthesis and layout
     - ``make synth`` of the whole ``ckd_top`` has not run to the end
       (doc/synthesis.rst), so the block's size and its paths between units
       are known only from units synthesized alone. ``make pnr`` does not
       exist yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Failure
   * - ``make formal``, proofs ``top`` gate and ``top`` completion
     - Undecided: abc pdr on the reduced models ends at its time limit, the
       gate proof after 1,200 s at frame 93 with 5 of its 22 assertions
       proved (about 24 minutes in all) and the completion proof after 600 s
       at frame 49 (about 22 minutes in all). Neither "no valid reaches a
       gated unit" nor the completion bound of a small job is proven, and the
       bound of 2,000 cycles is a choice from simulation, not a derived
       figure. The gate property holds in every simulation through the
       concurrent assertions in ``ckd_top``.

Missed targets
--------------

* Size and leakage budget. The units synthesized alone (doc/synthesis.rst)
  sum to about 2.42 million cells and 127,000 flip-flops, against the
  architecture's budget of 1.2 million cells and macros and 80,000
  flip-flops for ``make synth`` of ``ckd_top``. The sum is not a top-level
  figure, because the top has not been synthesized to the end. The largest
  units are ckd_wgt, ckd_fint, ckd_tdec, ckd_eq and ckd_ls.
* ckd_wgt holds about a quarter of the cells. The LDL and substitution
  engines share their multipliers between solves, but the substitution
  engine keeps Z, X and the
  accumulators of both its solves in registers, every limb multiplier
  registers its partial products, and the build and output stages keep
  multipliers of their own. ``make synth SYNTH_TOPS=ckd_wgt`` still ends with
  abc stopped by the kernel on the shared build machines, so the stages were
  synthesized as tops of their own with the same settings. Each meets
  2.78 ns before placement with at least 699 ps of setup slack, and together
  they hold about 644,000 cells and 30,400 registers.

  .. list-table::
     :header-rows: 1

     * - Top (``make synth SYNTH_TOPS=...``)
       - Cells
       - Registers
     * - ckd_wgt_build
       - 114,772
       - 4,400
     * - ckd_wgt_ldl
       - 116,749
       - 5,327
     * - ckd_wgt_subst
       - 334,388
       - 16,406
     * - ckd_wgt_out
       - 77,943
       - 4,259

  Moving Z, X and the accumulators into register files and running the build
  and output multiplies on the shared units are the open steps.
* ckd_tdec is the third largest unit. Synthesized alone (``make synth
  SYNTH_TOPS=ckd_tdec``) it holds 292,827 cells, 12,358 flip-flops and 64 macros, with 815 ps of
  setup slack. Its six stage slots and final point keep about 80 adders per
  slot in the butterflies, and 2,808 flops hold stage banks of 15 words or
  fewer, which the RAM wrappers keep in flops below 4,096 bits.

Weaknesses
----------

* Mutant m17 (``>>>`` to ``>>`` in the CORDIC input scaling of
  ckd_tint_cfo) survives and is waived. The shift keeps bits length-15 up to
  length of the 38-bit correlation, and a logical shift differs only in bits
  that reach the kept ones when the magnitude needs all 38 bits, which the
  unit's ``magnitude_fits`` assertion excludes. The argument is written in
  the table; an equivalence proof did not finish in 15 minutes.
* The ckd_eq weight RAM uses about 65 % of its macro bits (273 of 320 rows,
  196 of 256 columns), because a PRB's weights are read in one cycle and a
  273-word array does not tile the 64-word macros.
* ``recip(0x8000)`` returns 65532, so the DFT-s-OFDM segment mean of beta is
  about 6e-5 low for a power-of-two PRB count, which moves the segment SINR
  by up to about 10 % above 30 dB.
* The covariance is kept in units of 64 grid LSB², which is coarse when the
  noise is small against the signal. The cases use a diagonal loading of 4.
* The ckd_wgt unit bench bounds the weight error by 2^-10 + 2^10 / λmin(An),
  a bound fitted to the reference's results over 60 seeds, not derived.
* ckd_fint holds the LS stream for up to 13 cycles at the end of each position
  in pass 2 to flush the filter, about 50 cycles per four-position job.
* ckd_tint sweeps a PRB in four cycles per position, so a four-position job
  ends its CFO sweep about 4 cycles per PRB (about 1,100 cycles at 273 PRBs)
  after the last channel transfer. Jobs of up to three positions are not
  delayed.
* The FIR coefficient banks of ckd_cmd (3,584 bits) and the pilot window of
  ckd_fint (3,584 bits) stay flops. The bank reaches ckd_fint as part of the
  job struct, and the window is read in full every cycle.
* Internal stream readies of ckd_dmrs and ckd_dma can be high while the block
  is in reset. No port of the block accepts a transfer then.
* The ckd_dmrs jump proof checks offsets below 64 by bounded model checking
  to depth 84 and proves the table stage by stage; the engine at larger
  offsets is covered by simulation only. The ckd_dma write-once proof is
  bounded at depth 14.
* DFT-s-OFDM jobs with double-symbol DMRS have no top-level model case. They
  run in the ckd_dmrs and ckd_dma benches only. Each pair takes both sequence
  banks, so the fill of the next pair waits for the last pilot of the current
  one and the pilot stream stops for the fill, about 2·6N/8 beats per pair.
