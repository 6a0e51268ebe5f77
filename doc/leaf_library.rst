Leaf library
============

The leaf library holds the small modules that every unit shares. They are
listed in ``rtl/ckd_lib.f`` and carry no configuration struct, so a unit
instantiates them with plain parameters. The arithmetic of ``ckd_cmul``,
``ckd_sincos``, ``ckd_cordic`` and ``ckd_recip`` is defined in the shared
operators section of the numerics chapter and is not repeated here.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 42 14 26

   * - Module
     - Function
     - Latency
     - Storage
   * - ckd_ram_sp
     - single-port RAM, read data held until the next read
     - 1 cycle
     - flops or fakeram7 macros
   * - ckd_ram_1r1w
     - one write and one read port, a read of the word being written returns
       the old contents
     - 1 cycle
     - flops or fakeregfile macros
   * - ckd_fifo
     - FIFO with a registered output and full throughput
     - 1 cycle when empty
     - flops, or ckd_ram_1r1w above 4,096 bits
   * - ckd_skid
     - two-entry skid buffer with registered ``in_ready_o``
     - 1 cycle
     - flops
   * - ckd_clk_gate
     - latch-based clock gate, ICGx1_ASAP7_75t_R in synthesis
     - none
     - latch
   * - ckd_rst_sync
     - asynchronous assertion, release after ``Stages`` rising edges
     - ``Stages`` cycles
     - flops
   * - ckd_cmul
     - complex multiply with rounding and saturation; with ``OperandSums``
       three products of operands and operand sums that the caller registers
     - 2 cycles
     - pipeline
   * - ckd_sincos
     - sine and cosine of ``Angles`` 16-bit phases from a quarter-wave table,
       each angle with its own enable
     - 2 cycles
     - pipeline
   * - ckd_cordic
     - vectoring (``Rotate = 0``) or rotation (``Rotate = 1``), two
       iterations per stage after a fold stage, or with ``Folded = 1`` the
       seven stages in turn on one register set
     - 8 cycles
     - pipeline, or one stage for ``Folded = 1``
   * - ckd_recip
     - reciprocal of a normalised 16-bit value
     - 5 cycles
     - pipeline
   * - ckd_lzc
     - leading-zero count as a binary tree, ``count_o = Width`` for zero
     - combinational
     - none
   * - ckd_round_robin
     - index of the first request after ``last_i``, the request at ``last_i``
       itself taken last; ``Count`` is 2 or more
     - combinational
     - none

``ckd_cmul`` with ``OperandSums`` set takes ``a_i`` as {a_re + a_im, a_im,
a_re} and ``b_i`` as {b_im - b_re, b_re + b_im, b_re}, one bit wider for each
sum, and forms re = b_re (a_re + a_im) - a_im (b_re + b_im) and im = b_re (a_re
+ a_im) + a_re (b_im - b_re). The sums are exact, so the result equals that of
the four-product form. ``conj_i`` is not used in that form, and a caller that
needs the conjugate negates b_im before it forms the sums. ckd_ls uses it for
its ramp rotators, whose b operand and sums are shared by the four antennas of
a slot.

``ckd_sincos`` with one angle reads the 257-entry quarter table twice, at the
sine and the cosine entry. With two or more angles each angle reads one row of
a 129-entry octant table that holds T[m] and T[256 - m], because the cosine
entry of a phase is 256 minus its sine entry, and picks the two magnitudes by
the octant. Both forms give the values of the numerics chapter, and an
assertion compares the octant read with the quarter table on every lookup.
ckd_ls reads the ramp of both rotator slots from one two-angle instance.

The latency of a pipelined operator counts cycles in which ``en_i`` is high.
When ``en_i`` is low every register holds, including the valid bits of
``ckd_cordic`` and ``ckd_recip``. A result therefore leaves these two modules
at a rising edge where both ``en_i`` and ``valid_o`` are high. Their data
registers load only when the valid bit of their stage is set, so idle stages
do not toggle.

The folded ``ckd_cordic`` (``Folded = 1``) takes one input every eight cycles
and gives the same result with the same latency as the pipeline. A new
``valid_i`` while it is busy is an assertion failure. ``ckd_fint_slope`` uses it
for its one angle per layer and job.

Stream buffers
--------------

``ckd_fifo`` and ``ckd_skid`` follow the stream rules of the interface
specification. ``in_ready_o`` of both is a register, so it never depends on
``out_ready_i`` in the same cycle. It is low during reset and in the first
cycle after it, so no transfer is accepted while the buffer is in reset.
``flush_i`` empties the buffer in the cycle it is asserted, and a transfer
offered in that cycle is dropped.

``ckd_fifo`` accepts while ``count_o`` is below ``Depth``, so a FIFO of depth 1
passes one entry every other cycle and a depth of 2 or more gives full
throughput. For ``Depth`` × ``$bits(T)`` up to 4,096 bits the head entry sits in
an output register in front of a flop ring of ``Depth - 1`` entries. Above that
size the entries are held in a ``ckd_ram_1r1w`` of ``Depth`` words, behind a
two-entry prefetch stage that covers the read latency. An entry written into
an empty FIFO bypasses the RAM, so the RAM is enabled only when entries queue
up. In the RAM form ``out_valid_o`` can follow a write by up to two cycles,
and ``count_o`` still counts every entry held.

``ckd_skid`` holds at most two entries and passes one per cycle. Its output
register and its skid register both load only on a transfer.

Memory mapping
--------------

An array of up to ``FlopBits`` bits (4,096 unless the instance sets it) is
built from flops. A larger array is tiled onto the platform macros, which are
used as black boxes in synthesis. An array that is read one word per access
can set ``FlopBits`` to 0, so it takes a macro even when it is small.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Wrapper
     - Macros (words × bits)
     - Ports used
   * - ckd_ram_sp
     - fakeram7 64×21, 64×25, 64×28, 64×256, 128×64, 256×32, 256×34, 256×256,
       2048×39
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
   * - ckd_ram_1r1w
     - fakeregfile 32×46, 64×64, 128×64
     - ``rclk``, ``wclk``, ``ren_in``, ``wen_in``, ``raddr_in``, ``waddr_in``,
       ``wdata_in``, ``wmask_in`` (all ones), ``rdata_out``

The macro tables (``RamSpMacros``, ``Ram1r1wMacros``) and the choice rule
(``ram_macro_choice``) are in ``ckd_pkg``, and both wrappers call the same
function. An array of W words of B bits placed on a macro of D words of M bits
takes ceil(W / D) rows and ceil(B / M) columns of that macro, so every bit
lives in a macro and no flops are added beside them. The rule charges each
macro its own bits plus 4,096 and takes the macro with the lowest total, so a
few large macros win over many small ones of equal waste. The words past W in
the last row and the bits past B in the last column are never used. A unit
that shapes its words so that W and B fill whole macros wastes nothing, for
example a 273 × 512 array kept as 546 words of 256 bits.

``ckd_ram_sp`` can also give the last row a shallower macro than the full rows
above it. It takes such a pair when the pair costs less under the same charge
and needs no more macros than the single macro of ``ram_macro_choice``,
because every macro of the platform leaks the same 128.9 µW in its Liberty
file whatever its size. The last row then takes the low address bits of its
own macro. A 273 × 256 array, for example, is one 256 × 256 macro and one
64 × 256 macro instead of five 64 × 256 macros, with the same 81,920 bits and
4,269 µm² of macro area instead of 7,587 µm². ``ckd_ram_1r1w`` tiles with one
macro only.

Only the macro row that holds the address is enabled on an access, and no
macro is enabled on a cycle without an access. Assertions at the end of both
wrappers compare the row enables in every cycle with the address range of
each row (``macro_selected_on_access`` in ckd_ram_sp, and
``write_selected_on_access`` and ``read_selected_on_access`` in
ckd_ram_1r1w). The write enable of ckd_ram_sp is shared by its macros and
acts only with the row enable. The wrapper registers which
row was read and selects its output. It relies on the macro output changing
only on a read and holding through writes and idle cycles. The simulation
models in ``dv/macros`` behave that way, and the fakeregfile model returns
the old contents when a word is read and written in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Array (words × bits)
     - Macros
     - Bits used
   * - ckd_ram_sp 100×100
     - 1 row × 2 columns of 128×64
     - 61 %
   * - ckd_ram_sp 273×256
     - 1 × 1 of 256×256, last row 1 of 64×256
     - 85 %
   * - ckd_ram_sp 273×512
     - 1 × 2 of 256×256, last row 2 of 64×256
     - 85 %
   * - ckd_ram_sp 546×256
     - 2 × 1 of 256×256, last row 1 of 64×256
     - 95 %
   * - ckd_ram_sp 1092×68
     - 4 × 2 of 256×34, last row 2 of 128×64
     - 86 %
   * - ckd_ram_sp 1092×512
     - 5 × 2 of 256×256
     - 85 %
   * - ckd_ram_sp 3240×36
     - 2 × 1 of 2048×39
     - 73 %
   * - ckd_ram_sp 16×2048
     - 1 × 8 of 64×256
     - 25 %
   * - ckd_ram_sp 1000×16
     - 4 × 1 of 256×32
     - 49 %
   * - ckd_ram_1r1w 300×100
     - 3 × 2 of 128×64
     - 61 %
   * - ckd_ram_1r1w 40×256
     - 1 × 4 of 64×64
     - 62 %
   * - ckd_ram_1r1w 8×128, ``FlopBits`` 0
     - 1 × 2 of 64×64
     - 12 %

Every fakeregfile size tiles, so ``ckd_ram_1r1w`` never falls back to two
single-port banks.

Clock gate and reset synchronizer
---------------------------------

With ``SYNTHESIS`` defined, ``ckd_clk_gate`` instantiates ICGx1_ASAP7_75t_R
(``CLK``, ``ENA``, ``SE``, ``GCLK``) with ``test_en_i`` on ``SE``. The
platform lists ICG cells as do-not-use for mapping, so the cell is placed by
instance. Otherwise a behavioural latch, transparent while ``clk_i`` is low,
holds ``en_i | test_en_i``. ``ckd_rst_sync`` needs at least two stages.

Verification
------------

``make -C dv/unit/lib test`` builds one Verilator binary with assertions on,
random initial state and a fixed seed, and prints one line per case. The
vectors of the four operators are written at build time by
``dv/unit/lib/leaf_ref.py``, an independent Python version of the shared
operators. The benches drive ``en_i`` and ``valid_i`` at random and reset
``ckd_cordic`` and ``ckd_recip`` in mid-traffic. These benches cover the
pipelined ``ckd_cordic`` only. The folded form is checked through the slope
of the ckd_fint bench, which is compared with the fixed-point model.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cases
     - Check
   * - cmul_a, cmul_b, cmul_c
     - 4,648 vectors each with edge operands, for (16, 16, 16, 15),
       (12, 18, 20, 10) and (16, 16, 24, 0)
   * - sincos
     - all 65,536 phases
   * - cordic_vector16, cordic_rotate16, cordic_vector20
     - 4,044 vectors each, latency checked
   * - recip
     - all 32,768 normalised inputs, latency checked
   * - lzc32, lzc24, lzc5
     - zero, every leading-one position, random words
   * - fifo_depth1, 2, 5, fifo_ram_100x64, fifo_ram_200x40, skid_struct,
       skid_256
     - scoreboard under random valid and ready, flushes, a reset in
       mid-traffic, occupancy against ``in_ready_o`` and ``count_o``, the full
       state reached, ready low in reset and in the cycle after it, and at
       least 996 transfers in 1,000 full-rate cycles for a depth of 2 or more
   * - ram_sp and ram_1r1w, thirteen sizes
     - random reads and writes against an array in the testbench, read data
       checked every cycle until the next read, same-address read and write
       on the 1R1W port; the sizes include partly used last rows and columns
       and a small array forced onto a macro
   * - clk_gate, rst_sync
     - one full pulse per enabled edge with the enable also moving while the
       clock is high, asynchronous assertion and release after 2 and 3 edges

``make -C dv/unit/lib lint`` runs Verilator ``-Wall`` and slang
``-Weverything`` with every leaf as top and once more on ``lint_leaves``,
which instantiates the larger parameter sets. Every waiver in that Makefile
carries its reason.
