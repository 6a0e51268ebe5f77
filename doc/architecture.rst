Architecture
============

Chickadee-PUSCH reads one job's resource elements from the grid image in
memory, estimates the channel from DMRS, solves MMSE-IRC weights per PRB,
equalizes and writes 8-bit LLRs to one memory region per stream. The block runs
on one 360 MHz clock with one asynchronous active-low reset. Every datapath unit
sits behind its own clock gate, which ckd_cmd opens only while that unit has
work.

.. code-block:: text

               AXI4-Lite                           AXI4 (256-bit)
                   |                                     |
               +---v----+   gather, desc, record    +----v----+
               |ckd_cmd |-------------------------->| ckd_dma |<-------------+
               +---+----+                           +-+-----+-+              |
                   | pilot commands          grid est |     | grid data      | LLR
               +---v-----+  pilots   +--------+       |     |                |
               |ckd_dmrs |---------->| ckd_ls |<------+     |            +---+----+
               +---------+           +-+----+-+             |            |ckd_llr |
                             LS, resid |    ^ slope         |            +-^----^-+
                                     +-v----+--+            |              |    |
                                     |ckd_fint |            |              |  +-+-------+
                                     +-+-----+-+            |              |  |ckd_tdec |
                            resid+est  |     | channel      |              |  +-^-------+
                                  +----v-+ +-v-------+      |              |    |
                                  |ckd_cov| |ckd_tint|      |           +--+----+-+
                                  +----+--+ +--+-----+      +---------->| ckd_eq  |
                                       |  R    | H, CFO                 +----^----+
                                     +-v-------v-+        weights            |
                                     |  ckd_wgt  |---------------------------+
                                     +-----------+

Job flow
--------

Firmware writes 256-byte descriptors into a ring and advances a producer
index. ckd_cmd fetches up to 16 descriptors ahead into its job queue, validates
and decodes each one, and runs the jobs one at a time. A job that fails
validation completes at once with an error status and touches neither grid nor
LLR memory. Completion records are written to a second ring in queue order.

A job runs in three phases.

1. Estimation. Every DMRS position (one symbol, or a pair of symbols for
   double-symbol DMRS) is read twice. Pass 1 runs over all positions:
   ckd_ls forms despread least-squares estimates and ckd_fint accumulates the
   phase slope across pilots, giving one timing slope per layer for the whole
   job. Pass 2 reads every position again. ckd_ls rotates each layer's LS values
   by the slope before despreading, ckd_fint filters across pilots, ckd_cov
   accumulates the residual covariance and ckd_tint stores one channel estimate
   per PRB and position.
2. Weights. ckd_tint estimates the CFO per PRB and layer from the stored
   positions. ckd_wgt solves every PRB of a segment and writes weights, SINR,
   bias and derotation into one bank of the ckd_eq weight RAM.
3. Detection. Data symbols are read in increasing symbol order, one RE position
   (four antennas) per cycle. ckd_eq applies the weights of the symbol's
   segment, ckd_tdec transforms DFT-s-OFDM symbols, ckd_llr demaps and ckd_dma
   writes the LLR streams.

A segment is the set of data symbols that use one DMRS position. Each data
symbol belongs to the position nearest in time, a tie going to the earlier one,
so segments are visited in order. A position's time is the midpoint of its
symbols, carried in half-symbol units, and the same time is used for the
segment map, for the CFO estimate between positions and for derotation. The
weight RAM has two banks, so ckd_wgt solves segment s+1 while ckd_eq reads
segment s.

The timing ramp is removed before despreading because the two REs of a CDM
pair lie one or two subcarriers apart, and despreading a ramped channel leaks
one port into its CDM partner (about 20 dB of isolation at 0.5 µs for type 1).
One slope per job keeps the stored positions comparable, so the phase between
two positions measures CFO and not slope noise.

The grid is read twice in estimation instead of being stored. Holding one
DMRS symbol of pilots would take about 420 kbit of SRAM, which leaks while the
clocks are stopped. The second read costs 1,638 beats per DMRS symbol and fits
the cycle budget.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Unit
     - Function
     - Main storage
   * - ckd_cmd
     - AXI4-Lite registers, descriptor ring fetch, job queue, validation and
       mode decode (DMRS position table, segment map), job and slot
       sequencing, abort, completion ring, interrupt, clock gates and
       enabled-cycle counters, FIR coefficient banks
     - job queue 16 × 2,048 bits, coefficient banks
   * - ckd_dma
     - the AXI4 manager for every client: descriptor, sequence and grid reads,
       gather of up to four antennas into RE positions, four LLR write
       streams, record writes, abort drain
     - read buffer per antenna, write buffer per stream
   * - ckd_dmrs
     - c_init per layer and symbol, Gold generators with GF(2) jump-ahead,
       QPSK pilots with cover codes, sequence RAM for transform-precoded jobs
     - sequence RAM 2 × 203 × 256 bits, jump matrix table
   * - ckd_ls
     - LS estimates against each layer's pilot, ramp removal in pass 2, CDM
       despreading in frequency and over the two symbols of a pair, raw DMRS
       REs forwarded for residuals
     - one chunk of the first symbol of a pair
   * - ckd_fint
     - phase-slope timing estimate per layer (pass 1), FIR across pilots with
       edge coefficient sets (pass 2), per-PRB estimates, ramp-restored pilot
       estimates for residuals
     - FIR delay lines
   * - ckd_tint
     - channel RAM with per-PRB estimates of every position, CFO per PRB and
       layer, segment service to ckd_wgt, RSRP sums
     - channel RAM 273 × 4 × 512 bits
   * - ckd_cov
     - residual at every DMRS RE, covariance per PRB group over all positions,
       diagonal loading
     - covariance RAM 273 × 16 × 36 bits
   * - ckd_wgt
     - per PRB and segment, A = H·Hᴴ + R, 4×4 Hermitian LDL in block floating
       point, W = (A⁻¹H)ᴴ, β, SINR and bias; segment mean of β for
       DFT-s-OFDM
     - pipeline registers
   * - ckd_eq
     - 4×4 complex weight apply, per-layer rotation restoring the timing ramp
       and removing CFO, bias removal
     - weight RAM 2 banks × 273 PRBs
   * - ckd_tdec
     - IDFT of 12·2^a·3^b·5^c points up to 3,240 for single-layer DFT-s-OFDM;
       gated for CP-OFDM
     - stage delay RAMs, reorder buffer
   * - ckd_llr
     - input select (ckd_eq or ckd_tdec), max-log demapping from pi/2-BPSK to
       256QAM, SINR scaling, 8-bit saturation, per-job reports
     - none

The leaf library holds the RAM wrappers (single-port and one-read-one-write),
the FIFO, the skid buffer, the clock gate, the reset synchronizer, the complex
multiplier, the CORDIC, the sine and cosine table, the reciprocal and the
leading-zero count. RAMs, clock gates and the synchronizer are used only
through their wrappers. ``ckd_pkg`` holds the configuration struct, the
descriptor and record layouts, the decoded job struct, the register map and
every stream payload.

Streams
-------

Every link between units is a valid/ready stream whose payload is a struct
from ``ckd_pkg``. Payloads carry in-band tags (pass, DMRS position or data
symbol, first and last of a symbol, of a pass and of the job), so units
sequence themselves from the data. ckd_cmd commands only ckd_dma, ckd_dmrs and
the clock gates. The decoded job is one registered struct that ckd_cmd
broadcasts and holds while the job runs.

.. list-table::
   :header-rows: 1
   :widths: 16 18 46 20

   * - Stream
     - From, to
     - Payload
     - Peak rate
   * - gather
     - cmd, dma
     - pass, symbol or symbol pair, position or segment (``gather_cmd_t``)
     - one per symbol
   * - pilot command
     - cmd, dmrs
     - the gather commands of the estimation passes
     - one per position
   * - grid
     - dma, ls (estimation) and dma, eq (detection)
     - one RE position: four antennas of 16-bit I and Q, subcarrier, tags
     - one per cycle
   * - sequence fill
     - dma, dmrs
     - one 256-bit beat of sequence values
     - one per cycle
   * - pilot
     - dmrs, ls
     - per layer: present and cover-signed QPSK signs, or a 16-bit complex value
     - one per cycle, one per grid entry
   * - LS
     - ls, fint
     - one pilot index: 4 layers × 4 antennas
     - one per 4 cycles (type 1)
   * - slope
     - fint, ls
     - timing slope per layer, held through pass 2
     - one per job
   * - residual
     - ls, fint, cov
     - raw DMRS RE with its layers' pilots; after ckd_fint, with the estimates at that RE
     - one per cycle
   * - channel
     - fint, tint
     - PRB, position, 16 complex estimates; the job's slope with the last
     - one per 12 cycles
   * - covariance read
     - wgt, cov
     - request a group, response the loaded R
     - one per solve
   * - channel read
     - wgt, tint
     - request a segment and PRB, response H and CFO per layer; slope and report sums with the first PRB
     - one per solve
   * - weights
     - wgt, eq
     - bank, PRB, W, 1/β, SINR, CFO; segment header with slope, position time and report sums
     - one per solve
   * - equalized
     - eq, llr (CP-OFDM) or eq, tdec, llr (DFT-s-OFDM)
     - one RE position: 4 layers of 16-bit I and Q, SINR per layer, tags; reports with the last
     - one per cycle
   * - LLR
     - llr, dma
     - per layer up to 8 LLR bytes, packed per stream in ckd_dma
     - one per cycle
   * - report
     - llr, cmd
     - per-layer timing offset, CFO, RSRP and SINR in record format
     - one per job

Reports travel in band down the chain (ckd_fint to ckd_tint to ckd_wgt to
ckd_eq to ckd_llr), so every hop is between units that are clocked at that
time. A job with no data REs still sends its last transfer.

Rates and cycle budget
----------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Rate
   * - grid gather
     - one RE position per cycle, 0.5 read beats per cycle with four antennas
   * - ckd_ls, ckd_cov, ckd_eq, ckd_tdec, ckd_llr
     - one RE position or sample per cycle, sustained across symbols
   * - LLR write
     - up to one beat per cycle (four layers of 256QAM)
   * - ckd_wgt
     - one PRB-segment solve started every 32 cycles or fewer
   * - ckd_dmrs
     - every layer positioned at any start subcarrier within 32 cycles

The budget of the full-band job (273 PRBs, four layers, type 1, mapping type A
at symbol 2 with one additional position at 11, 12 data symbols) is about
63,000 cycles against the 90,000 allowed: descriptor fetch 300, estimation
14,000 (2 positions × 2 passes × 3,276 RE positions with fill and drain), CFO
600, weights of segment 0 8,736 (273 solves × 32), detection 39,312
(12 × 3,276, segment 1 solved in parallel) and the last responses with the
record 300. The margin absorbs write backpressure, because four 256QAM layers
need one write beat every cycle.

Memories
--------

ASAP7 offers single-port SRAM macros and small 1R1W register files. A buffer
that is read and written in the same cycle is built from two banks or from
double-width words. Arrays of 4,096 bits or less are flops. Every RAM is
selected only on the cycles that access it, and no RAM word is read in a job
before that job has written it.

.. list-table::
   :header-rows: 1

   * - RAM
     - Owner
     - Size
   * - job queue
     - ckd_cmd
     - 16 × 2,048 bits
   * - read buffers
     - ckd_dma
     - 4 antennas × 64 beats × 256 bits
   * - write buffers
     - ckd_dma
     - 4 streams × 32 beats × 256 bits
   * - sequence RAM
     - ckd_dmrs
     - 2 × 203 × 256 bits, one fill beat per word
   * - channel RAM
     - ckd_tint
     - 273 × 4 × 512 bits
   * - covariance RAM
     - ckd_cov
     - 273 groups × 16 sums × 36 bits
   * - weight RAM
     - ckd_eq
     - 2 × 273 × about 700 bits
   * - IDFT stage banks
     - ckd_tdec
     - 3,933 words × 36 bits over 23 banks
   * - IDFT reorder buffer
     - ckd_tdec
     - 2 × 3,328 × 32 bits

Transform decoder
-----------------

ckd_tdec is a chain of single-path delay-feedback stages that takes and
delivers one sample per cycle. Six stage slots and a final radix-3 point run
the stage plan of the numerics chapter front aligned, so slot s runs stage s
and the slots past the job's last stage pass their input straight to the
point. Slot 0 is built for radix 4, slots 1 to 4 for radix 2, 3, 4 and 5, and
slot 5 for radix 3 and 5, which covers every plan up to 273 PRBs.
``ckd_tdec_plan`` derives each slot's radix, length, twiddle step and
reorder increment from the PRB count through the size table of
``ckd_tdec_twiddle_pkg``. It needs about 20 cycles after the count changes.
The input port opens only once the plan is settled, closes in the cycle a new
count arrives, and closes after the last transfer of a job until that job's
last sample has left. Behind the port
a skid buffer registers each transfer, so the stage enables and RAM selects
start from flops.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Slot
     - Radices
     - Bank depths (bank 0 first)
   * - 0
     - 4
     - 810, 810, 810
   * - 1
     - 2, 3, 4, 5
     - 405, 243, 192, 75
   * - 2
     - 2, 3, 4, 5
     - 135, 135, 75, 75
   * - 3
     - 2, 3, 4, 5
     - 45, 45, 15, 15
   * - 4
     - 2, 3, 4, 5
     - 15, 15, 3, 3
   * - 5
     - 3, 5
     - 3, 3, 3, 3

A stage of radix R and length L uses banks 0 to R - 2, each read and written
at index j. In phase p < R - 1 of a block the input goes into bank p, and the
bank gives back result p + 1 of the previous block for the output. In phase
R - 1 the banks give the butterfly its first R - 1 inputs, and results 1 to
R - 1 are written back. Inputs and results are written at one pipeline
position (two cycles after the input for radix 2 and 4, three for radix 3 and
5), so a bank sees at most one read and one write per cycle and maps to a 1R1W
register file. Banks of 15 words or fewer are flops. For radix 3 and 5 with
L = 3 that write comes too late, so the stage takes the input of bank R - 2
from its input pipeline and reads each result two cycles before its output
position instead of at the input. No other length is at or below a write
position.

Each slot has one butterfly for all its radices, and only the job's radix is
clocked. Radix 2 and 4 are combinational between the registered bank outputs
and the bank write. Radix 3 and 5 register their constant products and add in
the next cycle, and the radix-5 products are rearranged exactly
(C1 + C2 is -2^15). The twiddle phase is accumulated per slot and looks up
one octant-folded table that gives the sine and the cosine in one read. The
rotation uses three multiplies. After the point, one multiply applies the
unitary gain.

The reorder buffer has two banks of single-port SRAM. One bank is written in
the stage digit order (a digit counter with a per-digit address increment)
while the other is read in sample order, and they swap when a symbol is
complete. Tag-only transfers and symbol tags wait in an 8-entry queue and
rejoin the samples at the read side. The bank address, enable and data are
registered one cycle before the RAM.

Ordering and flow control
-------------------------

Every stream is in order and no unit drops data. Backpressure runs from the
AXI write channel back through ckd_llr and ckd_eq to the grid reads. ckd_dma
keeps one AXI ID per read client, issues a read burst only when its buffer has
room for the whole burst and a write burst only when the whole burst is
buffered. A stalled unit therefore never holds the bus, and an abort can always
drain.

Clock gating and power
----------------------

.. list-table::
   :header-rows: 1

   * - Phase
     - Units clocked
   * - descriptor fetch, record write
     - dma
   * - estimation
     - dma, dmrs, ls, fint, cov, tint
   * - CFO and first segment
     - tint, cov, wgt, eq
   * - detection
     - dma, eq, llr; tdec for DFT-s-OFDM only; wgt, tint and cov until the last segment is solved

A gate opens before any stream into its unit can be valid and closes only when
the unit reports idle and its phase is over. ckd_cmd marks the phases from the
streams that end them: the channel transfer that carries ``last_of_est`` ends
estimation (ckd_dmrs, ckd_ls and ckd_fint close, ckd_wgt and ckd_eq open), the
segment header with ``last`` ends the solves (ckd_wgt, ckd_tint and ckd_cov
close), and the first data gather taken by ckd_dma starts detection (ckd_eq,
ckd_llr and, for DFT-s-OFDM, ckd_tdec open). ckd_dmrs closes once its last pilot
command is taken. Every gate is open in the flush cycle that ends a job and
while the block is in reset, so each unit clears its state with a running
clock. An assertion in ``ckd_top``
checks every stream for a valid into a gated unit. The FIR coefficient banks
are registers in ckd_cmd and reach ckd_fint through the job struct, so a
register write never meets a gated unit. Multiplier operands of unused
antenna and layer lanes are registered with an enable that stays low, so they
hold, and their products are forced to zero at the adder inputs, so values
left from an earlier job never reach a sum. Only allocated PRBs are read,
estimated, solved or equalized.

Timing
------

At the ASAP7 slow corner the clock period is 2.78 ns. A 16×16 multiply takes
about 1.5 ns, so each pipeline stage holds at most one multiply and an add
that follows a multiply goes into the next stage. A 32-bit add takes about
1.1 ns. RAM outputs are registered before arithmetic.
