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
   * - DFT-s-OFDM sequence pilots
     - The sequence-RAM path of ckd_dmrs and the sequence reads of ckd_dma
       are not built. ckd_dmrs ties the sequence-fill ready high and emits
       QPSK signs, so DFT-s-OFDM jobs use wrong pilots. The top-level cases
       ``case_dfts_bpsk_qpsk``, ``case_dfts_low_snr`` and
       ``case_mixed_slot_16`` fail on the first pilot. The DR-10 test is not
       written. ckd_tdec, the DFT-s-OFDM parts of ckd_eq, ckd_wgt, ckd_cov
       and ckd_llr are built and pass their unit benches.
   * - Top-level formal properties
     - No proof yet that no valid reaches a gated unit (the concurrent
       assertion in ``ckd_top`` runs in every simulation) or that a
       small-grid job completes within a bound.
   * - Coverage and mutation targets
     - ``make coverage`` and ``make mutants`` are not written yet.
   * - Synthesis and layout
     - ``make synth`` runs, but the whole top level has not been synthesized
       to the end, and ckd_wgt alone ran out of memory in abc. Ten units
       synthesized alone meet 2.78 ns before placement (doc/synthesis.rst)
       and hold 2.55 million cells, far past the size that the layout flow
       can take whole, so ``make pnr`` does not exist yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Failure
   * - ``case_dfts_bpsk_qpsk``, ``case_dfts_low_snr``, ``case_mixed_slot_16``
     - DFT-s-OFDM pilots, see above.

Weaknesses
----------

* The LLR scale ``gq`` keeps no fraction bits, so at low SINR the scale of the
  higher orders is coarse (for 256QAM at 0 dB it is 2 instead of 1.5).
* ``recip(0x8000)`` returns 65532, so the DFT-s-OFDM segment mean of beta is
  about 6e-5 low for a power-of-two PRB count, which moves the segment SINR
  by up to about 10 % above 30 dB.
* The covariance is kept in units of 64 grid LSB², which is coarse when the
  noise is small against the signal. The cases use a diagonal loading of 4.
* ckd_wgt is still over its share of the size budget (about 100,000 cells
  and 8,000 flip-flops). The LDL and substitution engines share their
  multipliers between solves, but the substitution engine keeps Z, X and the
  accumulators of both its solves in registers, every limb multiplier
  registers its partial products, and the build and output stages keep
  multipliers of their own. ``make synth SYNTH_TOPS=ckd_wgt`` still ends with
  abc stopped by the kernel on the shared build machines, so the stages were
  synthesized as tops of their own with the same settings. Each meets
  2.78 ns before placement with at least 698 ps of setup slack, and together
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
* The ckd_wgt unit bench bounds the weight error by 2^-10 + 2^10 / λmin(An),
  a bound fitted to the reference's results over 60 seeds, not derived.
* ckd_fint holds the LS stream for up to 13 cycles at the end of each position
  in pass 2 to flush the filter, about 50 cycles per four-position job.
* Internal stream readies of ckd_dmrs and ckd_dma can be high while the block
  is in reset. No port of the block accepts a transfer then.
* The ckd_dmrs jump proof checks offsets below 64 by bounded model checking
  to depth 84 and proves the table stage by stage; the engine at larger
  offsets is covered by simulation only. The ckd_dma write-once proof is
  bounded at depth 14.
* The DMRS position table rows for double-symbol duration 4 and for mapping
  type B durations 5 to 7 were typed from the standard and have been checked
  against one other reading of it only.
