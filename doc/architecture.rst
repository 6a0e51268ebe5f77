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
     - job queue 16 × 2,048 bits, coefficient RAM 256 × 16 bits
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
     - pilot window, column store 4 × 8 × 256 bits, residual delay buffer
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
     - LDL solve registers 3 × 1,037 bits, channel buffer 64 × 128 bits
   * - ckd_eq
     - 4×4 complex weight apply, per-layer rotation restoring the timing ramp
       and removing CFO, bias removal
     - weight RAM per bank: 2 × 273 × 256 bits of weights and 1,092 × 68
       bits of per-layer values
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
the clock gates. The decoded job is one struct that ckd_cmd broadcasts and
holds while the job runs. Its fields copied from the descriptor are read
straight from the descriptor register, which is held until the job completes,
and only the fields that the decoder computes are stored a second time. The
FIR coefficients (``fir_coef``) are the exception: they are copied from the
coefficient RAM after the job starts and are complete before the first gather
command of the second estimation pass, the first one that uses them.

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
     - the gather commands of the estimation passes, and the PT-RS commands
     - one per position or PT-RS symbol
   * - grid
     - dma, ls (estimation) and dma, eq (detection and PT-RS)
     - one RE position: four antennas of 16-bit I and Q, subcarrier, tags, the per-layer data mask; for a PT-RS RE its PRB and port
     - one per cycle
   * - sequence fill
     - dma, dmrs
     - one 256-bit beat of sequence values
     - one per cycle
   * - PT-RS reference
     - dmrs, eq
     - the uncovered QPSK signs of one PT-RS RE and its port, or the end of a PT-RS symbol
     - one per cycle, one per PT-RS grid entry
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

DFT-s-OFDM pilots
-----------------

The pilots of a DFT-s-OFDM job are the low-PAPR sequence values that firmware
writes to memory, one sequence per DMRS symbol. ckd_dma reads the sequence of
every DMRS symbol of each estimation gather command, in both passes, on its own
read ID (``ckd_dma_seq``). The bursts follow the grid's rules: at most 16
beats, none across a 4 KB boundary, and each issued only when its 32-beat
sequence buffer has room for the whole burst. The buffer is a 1R1W RAM whose
output register holds the next beat. A realigning stage combines it with the
previous beat, so every fill beat carries eight consecutive values of one
symbol, value 8i to 8i+7 in beat i, whatever the word offset of the sequence
in memory. An abort stops the bursts and drops the returning data like grid
data, and a read error response on sequence data ends the job with
BUS_ERROR.

ckd_dmrs writes each fill beat into one 256-bit word of its sequence RAM
(``ckd_dmrs_seq``), two single-port banks of 203 words through ``ckd_ram_sp``,
enough for the 1,620 values of a 270-PRB symbol. Symbols fill the banks in
turn, and a bank accepts beats only while it holds no unread symbol, so the
fill runs at one beat per cycle until its bank is full. A single-symbol
position reads one bank while the next position fills the other. A
double-symbol position reads both banks, chunk by chunk as the grid arrives,
so the next pair is filled only after the last pilot of the current pair. A
pilot command of a DFT-s-OFDM job starts when its banks are full. The pilot
generator reads a word at the first of its eight values, and the RAM output
holds the word while the next stage picks each value, so every word is read
once per symbol and a bank is selected only on the cycles that access it.
Layer 0 gets the value as ``seq_value`` and zero sign bits, and ckd_ls forms
its LS estimate with a complex multiply instead of the QPSK sign flips. The
multiply runs on the second ramp rotator of ckd_ls, which a one-layer job
leaves free.

Ramp rotation in ckd_ls
-----------------------

ckd_ls places two modules of its own. ``ckd_ls_rotate`` contains the ramp
rotators, their shared sine table, the two stages in which a second layer's
values wait, and the layer choice at the input. It takes the entering RE,
the tags of stages 0 to 3 and the stage 2 grid values, and returns every
layer's rotated values at stage 8. One ``ckd_ls_despread`` per layer then
despreads in frequency and over the symbols of a pair, with its chunk RAM.
ckd_ls keeps the handshakes, the slope, the PRB and pilot index stages, the
sequence multiply of a build with one rotator slot, and the LS and residual
outputs.

Layers 0 and 1 share one ramp rotator per antenna, and layers 2 and 3
another. The two slots read their ramps from one sine table instance with an
angle per slot. A layer has a pilot on every other RE in type 1 and
on two REs of six in type 2, and the grid stream keeps that pattern across
chunks, symbols and positions. When the two layers of a rotator have
different CDM groups their pilots never meet. When they share a group, the
second layer's values wait one RE (type 1) or two (type 2) and are rotated on
REs where the first layer has none. A waiting value could meet the first
layer's pilot only if the stream had a gap, so ckd_ls holds an RE back for
one cycle when that would happen. At one RE per cycle the stream never
waits.

Because the schedule follows from the pilot pattern, the layer that will take
a rotator is known when the RE enters the unit. The ramp phase of that layer
alone is computed there, from the subcarrier of the entering RE or of the
waiting one, and the shared table is looked up in the following stages. A
waiting value keeps only its grid value and pilot signs. The LS value
y·conj(p) is formed at the rotator from the chosen grid value, except for a
DFT-s-OFDM job, whose LS values come from the sequence multiply.

Each rotator forms the complex product from three real products,
b_re·(a_re + a_im), a_im·(b_re + b_im) and a_re·(b_im − b_re), with the
operand sums registered ahead of the multipliers. The ramp operand and its
sums are registered once per slot for its four antennas. The sums are exact,
so the result equals the four-product form bit for bit. Every rotated value is then
held until the RE reaches the despread stage, so the despreading sees the
values of all layers of an RE together, three stages later than with a
rotator per layer.

Covariance in ckd_cov
---------------------

ckd_cov takes one residual RE per cycle. The pilot terms h·p of layers 1 to
3 are formed by sign changes in the first stage and summed in the second.
Layer 0 takes its term from three products per antenna in both waveforms,
with the QPSK pilot entered as ±2^14 ± j·2^14 in CP-OFDM and the sequence
value s in DFT-s-OFDM, and the term meets the sum in the third stage. The
residual e is ready in the fourth stage together with e_re + e_im and
e_re − e_im of each antenna. Each of the six antenna pairs then forms
e_a·conj(e_b) from three real products, b_re·(a_re + a_im),
a_im·(b_re − b_im) and a_re·(b_re + b_im), and each diagonal entry from two
squares.

A run of residuals of one PRB group is summed in registers and added to the
group's earlier sum from the covariance RAM in the cycle in which the run
closes. Every run holds at least four REs, so the read that opens the next
run never falls in that cycle, and an assertion checks it. The covariance
is served from the RAM word of the requested group by two normalization
lanes over eight beats. A response takes about 16 cycles from the request, and
a repeated group is answered at once, which keeps up with one solve every 32
cycles. A build for a single PRB keeps a two-word covariance RAM, because the
RAM wrappers need two words.

Filter and ramp restore in ckd_fint
-----------------------------------

The pilot window of ckd_fint_filter holds the seven pilot indices around the
filtered one, every layer and antenna, in flops. A push writes the newest pilot into one cell of a
ring, and each cell's coefficient follows its tap. A column is issued one
antenna per cycle, so 56 multipliers (seven taps, four layers, real and
imaginary part) serve all four antennas in the four cycles that a type 1
pilot index takes. In pass 1 the multipliers of cells 0 and 1 form the
slope's correlation of the newest pilot with the one before it, and the slope
unit has no multipliers of its own. The seven products of a layer are summed
in two stages, each half of the taps two adds deep.

The ramp is restored once per column and not at every residual RE. A layer
has exactly two pilot REs in a column, k = 4m + Δ and k + 2 for type 1 and
k = 6m + Δ and k + 1 for type 2, so each filtered antenna is rotated for both
by eight rotators (four layers, two REs). Each layer looks up the factors of
its two REs from one sine table, one at the column's first issue and one a
cycle later, and holds both for the column, so a column takes at least two
cycles even with one antenna. The phase slope · k is kept modulo
2^24 as a sum over the columns of a position, with the rounding of the
numerics chapter, so the rotated values are the ones a rotation at each RE
would give. The column store keeps both values of every layer, and a residual
selects its RE by subcarrier bit 1 (type 1) or bit 0 (type 2) and drives
ckd_cov straight from the store's output.

The LS stream enters through one register that takes a pilot only when it is
empty. That accepts a pilot every two cycles, twice the type 1 rate.

CFO sweep in ckd_tint
---------------------

A PRB is swept once its last position is stored, one antenna per beat. Every
other beat reads one position from the channel RAM and keeps two antennas of
it, pair by pair and position by position within a pair, so the position
before is the one read before and only two antennas of two positions are
held. A channel transfer waits a cycle when it meets a read, which the
output register of ckd_fint absorbs. The correlation with the
previous position uses three real products per layer, and the power for the
RSRP two. The CFO of a PRB runs through one CORDIC and one scaling multiply,
a layer per cycle, so PRBs finish at least four cycles apart. Responses to
ckd_wgt come straight from the RAM outputs and the job's sums, so the next
job's first channel transfer waits while a response is pending.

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

The budget of the use case 1 job (273 PRBs, four layers, type 1, mapping type
A at symbol 2 with one additional position at 11, 12 data symbols) is below.
The margin absorbs write backpressure, because four 256QAM layers need one
write beat every cycle.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - descriptor fetch
     - 300
   * - estimation, 2 positions × 2 passes × 3,276 RE positions with fill and
       drain
     - 14,000
   * - CFO
     - 600
   * - weights of segment 0, 273 solves × 32
     - 8,736
   * - detection, 12 × 3,276 RE positions, segment 1 solved in parallel
     - 39,312
   * - last responses and the record
     - 300
   * - total, against the limit of 90,000
     - about 63,000

Memories
--------

ASAP7 offers single-port SRAM macros and small 1R1W register files. A buffer
that is read and written in the same cycle is built from two banks or from
double-width words. Arrays of 4,096 bits or less are flops, except an array
that is read one word per access and is smaller as a macro. Every RAM fills
whole macros, with no rows or columns of flops beside them, and units shape
their words to waste little of the last macro row and column. Every RAM is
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
   * - coefficient RAM
     - ckd_cmd
     - 256 × 16 bits, one word per coefficient of 2 banks × 16 sets
   * - read buffers
     - ckd_dma
     - 4 antennas × 64 beats × 256 bits
   * - write buffers
     - ckd_dma
     - 4 streams × 32 beats × 256 bits
   * - sequence buffer
     - ckd_dma
     - 32 beats × 256 bits
   * - PT-RS buffer
     - ckd_dma
     - 4 antennas × 548 × 32 bits, one bank per antenna
   * - sequence RAM
     - ckd_dmrs
     - 2 × 203 × 256 bits, one fill beat per word
   * - channel RAM
     - ckd_tint
     - 273 × 4 × 512 bits
   * - FIR column store
     - ckd_fint
     - 4 antennas × 8 columns × 256 bits
   * - covariance RAM
     - ckd_cov
     - 273 groups × 16 sums × 36 bits, kept as 512 and 64 bits
   * - channel buffer
     - ckd_wgt
     - 16 solves × 4 antennas × 128 bits
   * - weight RAM
     - ckd_eq
     - 2 banks × (2 × 273 × 256 bits and 1,092 × 68 bits)
   * - IDFT stage banks
     - ckd_tdec
     - 3,960 words × 36 bits over 21 banks
   * - IDFT reorder buffer
     - ckd_tdec
     - 2 × 3,328 × 32 bits

Command unit
------------

ckd_cmd fetches descriptors into a single-port queue RAM of one beat per word.
Descriptor beats arrive from ckd_dma without backpressure, so a beat write wins
the RAM port, and the sequencer loads the head descriptor into its descriptor
register on the cycles between beats. A beat is registered and written in the
cycle after it arrives, so the RAM pins are driven from flops of ckd_cmd and
not from its input. The last beat of an entry is therefore still being written
in the first cycle that the entry is at the head, and the head is held for
that cycle as for any beat write. The completion record is formed from
the registers that hold the job's state until its record is written, and is
not stored a second time.

The two FIR coefficient banks are a 256-word RAM (``ckd_ram_sp``, one
fakeram7 macro) at ``{bank, set, tap}``, cleared in the 256 cycles after
reset so that the banks read as zero. Register accesses take the RAM port
ahead of the copy below. A register read sets the RAM address from the
AXI4-Lite address, so the word is out when the read is registered, and a
coefficient write waits until the clear is done. While a job runs, its bank
is locked against writes and copied, one coefficient per free RAM cycle, into
a 1,792-bit register that is the job's ``fir_coef``. The copy takes 112
cycles. The gather commands of the second estimation pass wait for it, which
delays only a job whose first pass is shorter.

A disable or a fatal error drops the descriptor fetches in flight. Their beats
still arrive and are not written, and each dropped fetch keeps a queue entry
until its last beat is in, so the fetches in flight never exceed the 16
entries, however many fetches ckd_dma takes at once. The ring and the
sequencer take a fatal error in the cycle of its error response, so no fetch
is issued and no record is raised after it.

The status pulses of ckd_dma are registers, and a pulse set at the last edge
before its clock gate closes stays high while the gate is closed. ckd_cmd
therefore passes a pulse to its registers only in a cycle that follows a
clocked edge of ckd_dma. ckd_cmd_seq reads the pulses without that mask. It reads the commit
and the read and write errors only while a job runs and the record responses
only while it waits for one, and ckd_dma raises these pulses only in those
phases, for the bursts, LLRs and record of the running job. The gate of
ckd_dma is open in each of those phases, so it is clocked in the cycle after
every such pulse and a closed gate always holds them low. The assertion
``pulses_clocked`` in ckd_cmd checks this in every simulation.

Memory access unit
------------------

ckd_dma keeps one AXI ID per read client. Descriptor beats leave from the
read response register with no buffer. The grid gather and the sequence
reader share one burst module, ``ckd_dma_lanes``, with one lane per antenna
in the gather and one lane in the sequence reader. A lane queues spans of
whole beats, cuts them into bursts that end on 16-beat boundaries, reserves
room in its read buffer for a whole burst before the burst is issued, and
offers the head beat from the buffer's output register. The gather's lanes
take turns round robin, through the ``ckd_round_robin`` leaf that also picks
the next LLR stream in the write unit. The gather keeps up to 16 segments (a symbol, or one
chunk of a symbol pair) between its address stage and its output, which
covers the 64-beat buffers at one RE position per cycle.

The LLR packer places the bytes of every enabled layer of a transfer into one
32-byte vector, ordered by stream and then by layer, since the layers of a
transfer carry at most 32 bytes in total. Each stream rotates the vector so
that its own bytes start at the stream's fill level, merges them into its
partial beat, and passes a full beat to its write buffer. The write unit
drives W from the output register of the stream buffer that holds the beat,
and reads the next beat only when W takes the present one. The completion
record is read in place from ckd_cmd, which holds it until ckd_dma takes it
with the last W beat of the record.

Transform decoder
-----------------

ckd_tdec is a chain of single-path delay-feedback stages that takes and
delivers one sample per cycle. ckd_eq sends one RE position per cycle and a
DFT-s-OFDM job has one layer, so no cycle of the stream is free. Six stage
slots and a final radix-3 point run the stage plan of the numerics chapter.
The 4s, the 2 and the 3s of the plan run from slot 0 upwards, the 5s run in
the last slots up to slot 5, and the slots between them pass their input
straight on. A plan holds at most three 5s, so only slots 3 to 5 are built
for radix 5.
``ckd_tdec_plan`` derives each slot's radix, length, twiddle step and
reorder increment from the PRB count through the size table of
``ckd_tdec_twiddle_pkg``. It needs about 20 cycles after the count changes.
The count compare is registered, so the input port closes one cycle after a
new count arrives, and a transfer taken in that cycle waits in the input skid
buffer until the plan has settled. The port also closes after the last
transfer of a job until that job's last sample has left. The skid buffer
registers each transfer, so the stage enables and RAM selects start from
flops.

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
     - 2, 3, 4
     - 405, 243, 192
   * - 2
     - 2, 3, 4
     - 135, 135, 48
   * - 3
     - 2, 3, 4, 5
     - 75, 75, 75, 75
   * - 4
     - 2, 3, 4, 5
     - 15, 15, 15, 15
   * - 5
     - 3, 5
     - 3, 3, 3, 3

A stage of radix R and length L uses banks 0 to R - 2, each read and written
at index j. In phase p < R - 1 of a block the input goes into bank p, and the
bank gives back result p + 1 of the previous block for the output. In phase
R - 1 the banks give the butterfly its first R - 1 inputs, and results 1 to
R - 1 are written back. Inputs and results are written at one pipeline
position (two cycles after the input in slot 0, three in the other slots),
so a bank sees at most one read and one write per cycle and maps to a 1R1W
register file. The banks of slots 4 and 5 (15 and 3 words) are flops and
every other bank is a macro, because a macro leaks far more than the flops of
so short a bank. With L = 3 in
slots 1 to 5 the write comes too late, so the stage takes the input of
bank R - 2 from its input pipeline and reads each result two cycles before
its output position instead of at the input. No other length is at or below
a write position.

Each slot has one butterfly for all its radices, and only the job's radix is
clocked. In slot 0, radix 4 is combinational between the registered bank
outputs and the bank write. In the other slots every radix registers its
products and adds in the next cycle, so radix 2 and 4 use the output adders
of radix 3 and 5, with shifts for products. The radix-5 products are
rearranged exactly (C1 + C2 is -2^15) and the constant products are sums of
shifted operands in canonical signed digits. Each rounding constant is added
once, into the term that every output of its shift shares. A butterfly is
busy in one phase out of R, but it must then deliver one group per cycle.
Spreading a group over R cycles would hold its inputs while the next block
arrives, which takes about twice the bank words, so the butterflies are not
shared in time.

The twiddle phase is accumulated per slot and looks up an octant-folded
table that gives the sine and the cosine in one read. A slot builds only the
entries that its phases reach over all sizes (``pair_used`` in
``ckd_tdec_twiddle_pkg``): 512 of the 513 in slot 0, then 503, 344, 229, 58
and 10. The rotation uses three multiplies, and its rounded sums go to the
next stage unregistered, because every stage and the point register their
input first. After the point, one multiply applies the unitary gain.

The reorder buffer has two banks of single-port SRAM. One bank is written in
the stage digit order (a digit counter with a per-digit address increment)
while the other is read in sample order, and they swap when a symbol is
complete. Tag-only transfers and symbol tags wait in an 8-entry queue and
rejoin the samples at the read side. The bank address, enable and data are
registered one cycle before the RAM. The report sums and the timing slope that come with
the job's last transfer are held for layer 0 only, the layer of a DFT-s-OFDM
job, and leave with the other layers at zero.

Each bank of the weight RAM holds two arrays. The weights of a layer pair
fill one 256-bit word per PRB, so each bank has two arrays of 273 words (a
256 × 256 macro and a 64 × 256 macro each), read together at the first RE of a
PRB. The values of one layer (weight exponent, 1/β with its exponent, SINR and
CFO, 68 bits) fill one word per PRB and layer, 1,092 words in eight 256 × 34
macros and two 128 × 64 macros, read one layer per cycle from the first RE of
the PRB on. The word of the fourth layer arrives in time for the exponent shift
of that RE. The 28 macros of both banks hold 499,712 bits, of which 428,064 are
used (86 %). A PRB transfer from
ckd_wgt writes one value word per cycle, so ckd_eq holds it for three cycles,
which the 32-cycle solve interval hides.

The CFO drift over the distance to the position is the same for every RE of a
PRB, so it is formed when the value word is read, on one multiplier for the
four layers, and it replaces the CFO in the slot register. The segment header
keeps the position time and the DFT-s-OFDM means per bank. The slope and the
report sums are held once, because every header of a job carries the job's
slope and the sums of the last header cover the whole job. They are read at
the output for the job's last RE, so the sums do not travel down the pipeline.

Weight solver
-------------

ckd_wgt is a chain of four stages: the matrix build, the LDL engine, the
substitution engine and the output stage. The build and the output stage work
on one solve at a time with a step counter. The two engines run in frames
(28 cycles in the LDL engine, 32 in the substitution engine) and hold several
solves at once, each at a different point of a fixed schedule, so that one set
of multipliers serves every solve in the engine. A solve enters an engine only
at a frame boundary, and the oldest solve leaves there. A frame that ends
while the stage in front has no solve ready waits on its last step, unless its
newest solve is the job's last, so an engine never starts a frame without a
new solve while the stage in front runs a little slower than the frame. The
32-cycle frame of the substitution engine sets the rate, and one solve is
started every 32 cycles when the channel and covariance responses keep up.

Each stage hands on only the fields that the next one reads: the build passes
the normalized matrix, the LDL engine the factor (Lq, Y and b), and the
substitution engine X and β. The tag, the CFO and t ride along with each.

.. list-table::
   :header-rows: 1
   :widths: 16 14 42 28

   * - Stage
     - Solves held
     - Multipliers
     - Sequencing
   * - build
     - 1
     - per layer lane one complex 16×18 of three products, for the data
       scale and for H·Hᴴ
     - step counter
   * - LDL
     - 3
     - pivot unit (one ckd_recip, 33×17 and 48×17), one complex 32×33 for
       the column and Schur ops
     - op table ``ckd_wgt_ldl_pkg``
   * - substitutions
     - 2
     - per pair of layers one complex 40×24 and two 26×33
     - op table in ``ckd_wgt_subst``
   * - output
     - 1
     - one 34×17 and one ckd_recip, shared with the segment mean
     - step counter

Multipliers wider than 17 bits are split into limbs of equal width, each at
most 17 bits. The limb products are registered and then summed in one stage
in the two engines, and in two stages in the output stage.

**Build.** Each layer lane has one complex multiplier. On steps 0 to 3 it
scales the lane's H by the data scale g, one antenna per step, and the
rounded result replaces the raw H in the same registers. It then forms the
entries of H·Hᴴ, the diagonal on steps 4 to 7 and the rest on steps 9 to 14.
The normalization exponent t is known on step 13, when the first
off-diagonal sum is ready, so one shifter pair scales each off-diagonal sum by
2^-2t on the step after it is formed (steps 13 to 18) and only the four
diagonal sums are kept, to be scaled on steps 19 to 22.

**LDL engine.** Two pipelined units each take one op per cycle: the pivot
unit, and one complex multiplier that serves both the column ops and the Schur
updates. The pivot unit reads D_k and writes Y_k and b_k 13 cycles later. A
column op multiplies S_ik by Y_k as a complex number with a zero imaginary
part and writes Lq_ik 3 cycles after issue. A Schur op reads the entry it
changes 4 cycles after issue and writes it in the same cycle. The op table
gives, for every step of the frame, the pivot, column and Schur op and the age
in frames of the solve each works on. The solve of age a is held in slot
head − a of the solve registers (S, Lq, Y and b, with the tag, CFO and t that
pass through). The table is written by ``rtl/gen/ckd_wgt_ldl_gen.py``, which
places one solve's chain op by op as early as its operands allow on a step
that no other op of the same unit uses, and keeps the last step of the frame
free for waiting. The chain takes 83 cycles, within the three 28-cycle frames
of a solve's stay.

**Substitution engine.** The forward substitution of the newer solve and the
back substitution and bias of the older one share two lanes, each of which
serves two layers with one complex multiplier and one pair of 26×33
multipliers. An op table of 24 entries places one op per step on steps 3 to
26 of the 32-step frame. The forward and back ops of the two layers are
interleaved so that an op reads a row of Z or X five steps after the last op
that wrote it, which is when the accumulation of that op has finished. The
decoded op travels down a delay line to its rounding and accumulation stages.
Z and X are not held apart from their accumulators. A row is read through
saturation (to 26 bits for Z and 40 bits for X) when an op uses it, X goes to
the output stage the same way, and Z of the newer solve is copied through
saturation into the older solve's registers at the frame boundary. The pair
multipliers take the diagonal terms of both layers on steps 0 to 7, rows 3
down to 0, then the squares and bias terms of the first layer on steps 8 to
15 and of the second on steps 16 to 23. The whole forward and back
substitution of a solve thus takes two frames.

**Output stage.** The exponents, the rounding of the weights and their
saturation run one layer per step, on steps 0 to 3, 1 to 4 and 2 to 5. The
reciprocals of 1 − β and β and the SINR multiply use one ckd_recip and one
34×17 multiplier. For DFT-s-OFDM the segment mean of β runs after the
segment's last PRB, while the stage waits for the segment header and its
reciprocal and multiplier are idle, so ckd_wgt_mean borrows both.

**Channel buffer.** Only the forward substitution reads H, so H passes from
the build to the substitution engine through a 1R1W RAM of 64 words of 128
bits (one antenna row of four layers per word, 16 solves). The build writes
a solve's rows on its steps 6 to 9, and the forward substitution reads them
on steps 0 to 3 of its frame. No more than five solves can lie between the
two, and an assertion checks that the buffer never overruns.

**Unused lanes.** Ops of the LDL engine that touch an unused antenna are not
issued, and their results keep the zeros loaded when the solve enters, which
are the values the ops would write. The substitution engine issues no op, no
pair op and no accumulator write for an unused layer, so the multiplier
registers of a lane whose layers are both unused hold their values. An
assertion in ``ckd_wgt_ldl`` checks the first rule.

**Flush.** A flush clears the frame counters, the slot valid bits, every op
delay line and the channel buffer pointers, so a solve of the flushed job
never reaches a later one.

PT-RS phase tracking
--------------------

A CP-OFDM job with PT-RS removes the common phase error (CPE) of each data
symbol per PT-RS port. The decoder in ckd_cmd (``ckd_cmd_ptrs_rules`` and
``ckd_cmd_ptrs_symbols``) checks the PT-RS fields, runs the l_ref count of
each port over the 14 symbols, and broadcasts per port its symbol mask, its
PRB count and the layers of its stream. It also removes each stream's own
PT-RS REs from the stream's byte count.

The CPE of a symbol must be known before the first data RE of that symbol is
rotated, and a symbol of equalized data is too large to hold, so the PT-RS
REs are read from memory a second time. ckd_dma (``ckd_dma_ptrs``) fetches
the PT-RS REs of one symbol on read ID 3, one single-beat read per RE and
antenna, into a PT-RS buffer of four single-port banks, one per antenna, so a
response writes one word and the emission reads the four antennas of a
position in one cycle. The fetch of the first PT-RS symbol starts when the job
starts and overlaps estimation and the first weight solve, and each further
symbol is fetched once the previous one has been sent, while the data reads of
the symbols before it stream. ckd_dma stays busy while a fetch has reads to
issue or outstanding, so its gate stays open through the weight phase until
the first fetch is complete.

ckd_cmd places one PT-RS command for each PT-RS symbol in the gather stream,
ahead of the data gather of the first symbol that needs its CPE, and sends the
same command to ckd_dmrs. On that command ckd_dma sends the buffered PT-RS
REs to ckd_eq on the grid stream in increasing PRB and port order, followed by
a last transfer without an RE, which is also sent when the symbol has no
PT-RS RE. ckd_dmrs captures the uncovered reference of every PT-RS PRB of
every port during the first estimation pass of the first DMRS symbol
(``ckd_dmrs_ptrs``, at most 4 × 137 × 2 bits of flops) and sends the
references of the symbol in the same order. ckd_dmrs is clocked from the
first PT-RS command of a job to the last.

ckd_eq takes a PT-RS RE only together with its reference. The RE reads the
weights of its own PRB and runs through the port's layer lane as a data RE of
its symbol, while the other lanes hold their operands. At the end of the lane
its output is correlated with the conjugate reference using additions only.
At the last transfer of the symbol each measured port's sum is normalized and
passed through one shared CORDIC into a CPE table of 14 symbols × 4 ports.
``ckd_eq_cpe`` then forms, before the first RE of every data symbol, the
interpolated CPE of each layer that takes a port, with one shared multiply
and a constant fraction table, and the layer lane subtracts it in its
rotation phase. The first RE of a data symbol waits 7 cycles for this, and the
first data symbol after a PT-RS symbol waits 12 cycles more, plus 11 for each
port measured in it. Nothing of a PT-RS transfer reaches ckd_llr.

In a data symbol the grid stream carries a per-layer data mask that ckd_dma
clears for the layers of a port's stream at that port's PT-RS REs. ckd_eq and
ckd_llr pass it on, and the LLR packer of ckd_dma skips the bytes of masked
layers, so each stream's LLR array holds its own data REs only.

A job without PT-RS issues no PT-RS command, no read on ID 3 and no stall, so
its output and cycles are those of a job of a block without the feature.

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
     - tint, cov, wgt, eq, llr; tdec for DFT-s-OFDM only
   * - detection
     - dma, eq, llr; tdec for DFT-s-OFDM only; wgt, tint and cov until the last segment is solved

A gate opens before any stream into its unit can be valid and closes only when
the unit reports idle and its phase is over. ckd_cmd marks the phases from the
streams that end them: the channel transfer that carries ``last_of_est`` ends
estimation (ckd_dmrs, ckd_ls and ckd_fint close, and ckd_wgt, ckd_eq, ckd_llr
and, for DFT-s-OFDM, ckd_tdec open), and the segment header with ``last`` ends
the solves (ckd_wgt, ckd_tint and ckd_cov close). ckd_cmd offers the data
gathers only once estimation has ended, so no data reaches ckd_eq, ckd_tdec
or ckd_llr before their gates open. The first data gather follows the end of
estimation by a few cycles, because the estimation gathers have all left
ckd_dma by then. ckd_dmrs closes once its last pilot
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

A unit reports idle only while none of its flip-flops holds work of the
running job: a valid stage register, an entry of a FIFO or buffer, a folded
engine in mid-operation, an output not yet taken or a half-written RAM
transfer. Job constants, accumulators and position counters that hold still
without input are not work. The assertion ``idle_holds_no_work`` at the end of
each unit top checks the flag against these flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Not idle while
   * - ckd_dma
     - an address request waits, a burst is outstanding, a response is in
       its register, W beats or a record burst are owed, the pack stage holds
       a transfer or a partial beat, a stream buffer holds a beat, or a
       sequence command, span or lane is in progress
   * - ckd_dma_gather
     - a command stage, segment FIFO entry, span, burst, reservation, read
       beat in a lane buffer, head beat or output entry is held. During an
       abort the output entry is left out, because it stays offered until the
       flush while the abort empties the lanes.
   * - ckd_dmrs
     - a command is positioned, a PRB range is emitted, a pilot waits, a
       sequence bank is full or being filled, or a PT-RS command is served
   * - ckd_ls
     - an RE is in the pipeline or an LS or residual output waits
   * - ckd_fint
     - an LS pilot waits at the input, a column is issuing, a flush pilot is
       pending, a product, adder-tree or channel output register is full, or
       ckd_fint_slope (its folded CORDIC included), ckd_fint_ramp or
       ckd_fint_resid is busy
   * - ckd_tint
     - estimates are collected or swept, a CFO is in flight, or a response
       waits
   * - ckd_cov
     - a residual is in the pipeline, a group sum waits for its RAM write,
       the finish step runs, or a response is formed or waits
   * - ckd_wgt
     - a request or tag is in hand, a solve is in any stage, or a segment
       header waits
   * - ckd_eq
     - an RE is in the pipeline or output buffer, a bank is in use, or a
       weights PRB transfer is half written
   * - ckd_tdec
     - a transfer, sample or symbol is held, or the end of the job drains
   * - ckd_llr
     - an RE is in the pipeline or output buffer, or the report is prepared,
       computed or offered

The CORDIC and reciprocal leaves take the flush of their unit, which clears
their valid bits while their data stages keep their values. A flush therefore
ends every angle and reciprocal in flight, no result of a flushed job leaves a
leaf, and every unit is idle outside the run window.

Timing
------

At the ASAP7 slow corner the clock period is 2,777 ps. A 16×16 multiply takes
about 1.5 ns, so each pipeline stage holds at most one multiply and an add
that follows a multiply goes into the next stage. A 32-bit add takes about
1.1 ns. RAM outputs are registered before arithmetic.

ckd_llr forms the gain products without a wide multiply per bit. With
d = s0 - s1 and p = s0 + s1 of a bit, both even,
``mg * mt = 4 * (d/2) * (mg * U - 1024 * mg * p/2)``. mg · U is formed once per
dimension, and per bit only the 12 × 5 product mg · p/2 and the product by
d/2 remain. d/2 of bit j lies within ±2^(3-j) (0 to 8 for the sign bit), so
its factor is 5, 4, 3 and 2 bits wide for bits 0 to 3. The rounding at
32 - eg is a floor shift by 29 - eg of that quarter product, followed by
adding one and halving. The gain ``sinr * Kn`` is a sum of shifted terms of
sinr and 3·sinr, because every Kn is a few pairs of adjacent ones
(6554 = 3·2^11 + 3·2^7 + 3·2^3 + 2).

The report of ckd_llr forms the decibels of the two counts and the reciprocal
of the PRB count when the job's first transfer arrives. The job's last
transfer then waits at the input for two cycles per built layer (eight at
four layers), in which its sums enter
the decibel pipeline and the two halves of each CFO sum pass one multiplier,
so the sums are never copied into registers. Each field is written into the
report as it leaves its pipeline.

In three places an add is placed ahead of a multiply in the same stage.
ckd_eq forms each complex product from three real products, and the 17-bit
sums of the weight parts and of the cosine and sine are added in the multiply
stage, because a registered weight sum would need a second copy of the PRB's
weights. In ckd_llr the offset from the midpoint is subtracted ahead of the
multiply by d/2. That subtract is 19 bits wide, because the low 10 bits of
1024 · mg · p/2 are zero, and it saves a register per bit.

The ramp restore of ckd_fint (``ckd_fint_rotate``) and the position
correlation of ckd_tint also form each complex product from three real
products, with their 17-bit sums added in the multiply stage. A register of
sums would cost more flops than it saves, and the stage still closes at
2,777 ps.
