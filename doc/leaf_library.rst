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
     - complex multiply with rounding and saturation
     - 2 cycles
     - pipeline
   * - ckd_sincos
     - sine and cosine of a 16-bit phase from a quarter-wave table
     - 2 cycles
     - pipeline
   * - ckd_cordic
     - vectoring (``Rotate = 0``) or rotation (``Rotate = 1``), two
       iterations per stage after a fold stage
     - 8 cycles
     - pipeline
   * - ckd_recip
     - reciprocal of a normalised 16-bit value
     - 5 cycles
     - pipeline
   * - ckd_lzc
     - leading-zero count as a binary tree, ``count_o = Width`` for zero
     - combinational
     - none

The latency of a pipelined operator counts cycles in which ``en_i`` is high.
When ``en_i`` is low every register holds, including the valid bits of
``ckd_cordic`` and ``ckd_recip``. A result therefore leaves these two modules
at a rising edge where both ``en_i`` and ``valid_o`` are high. Their data
registers load only when the valid bit of their stage is set, so idle stages
do not toggle.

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

An array of up to 4,096 bits is built from flops. A larger array is tiled onto
the platform macros, which are used as black boxes in synthesis.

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

The macro is chosen once per array. For each macro the wrapper counts the
tiles of a tiling that rounds both dimensions up, and charges each tile its
own bits plus 4,096. The macro with the lowest charge is used, so a few large
macros win over many small ones of equal waste. Whole rows and columns of that
macro are then placed. A shallower or narrower array than the macro uses one
partly filled macro. Rows left below the last whole tile and columns left
beside it form two smaller arrays, each of which is again a wrapper instance
and follows the same rule, so a small leftover becomes flops.

Only the tile row that holds the address is enabled on an access. The wrapper
registers which tile row was read and selects its output, and the leftover
arrays hold their own outputs. The wrapper relies on the macro output changing
only on a read and holding through writes and idle cycles. The simulation
models in ``dv/macros`` behave that way, and the fakeregfile model returns the
old contents when a word is read and written in one cycle.

The benches and the elaboration check give these mappings:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Array (words × bits)
     - Mapping
   * - ckd_ram_sp 100×100
     - one 128×64, leftover 100×36 in flops
   * - ckd_ram_sp 273×512
     - eight 64×256, leftover 17×512 on two 64×256
   * - ckd_ram_sp 3240×36
     - one 2048×39, leftover 1192×36 on one 2048×39
   * - ckd_ram_sp 16×2048
     - eight 64×256, each with 16 of its 64 words used
   * - ckd_ram_sp 1000×16
     - three 256×32, leftover 232×16 in flops
   * - ckd_ram_1r1w 300×100
     - two 128×64, leftover 44×64 in flops, leftover 300×36 on two 128×64
       and 44×36 in flops
   * - ckd_ram_1r1w 40×256
     - four 64×64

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
``ckd_cordic`` and ``ckd_recip`` in mid-traffic.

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
   * - ram_sp and ram_1r1w, ten sizes
     - random reads and writes against an array in the testbench, read data
       checked every cycle until the next read, same-address read and write
       on the 1R1W port
   * - clk_gate, rst_sync
     - one full pulse per enabled edge with the enable also moving while the
       clock is high, asynchronous assertion and release after 2 and 3 edges

``make -C dv/unit/lib lint`` runs Verilator ``-Wall`` and slang
``-Weverything`` with every leaf as top and once more on ``lint_leaves``,
which instantiates the larger parameter sets. Two warnings are waived in that
Makefile, each with its reason.
