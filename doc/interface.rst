Interface
=========

Chickadee-PUSCH is seen by the SoC through one AXI4 manager port, one AXI4-Lite
subordinate port, one interrupt, a clock and a reset. Firmware places job
descriptors in a ring in memory, the block reads the resource-element grid of
each job from memory, writes the job's LLRs to memory and appends a completion
record to a second ring. No register needs to be written between jobs.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Port
     - Dir
     - Description
   * - ``clk_i``
     - in
     - The only clock, 360 MHz in the reference flow.
   * - ``rst_ni``
     - in
     - Asynchronous active-low reset. It is also ARESETn of both AXI ports.
   * - ``axi_req_o``
     - out
     - AXI4 manager request channels (AW, W, AR and the B and R ready signals).
   * - ``axi_rsp_i``
     - in
     - AXI4 manager response channels.
   * - ``lite_req_i``
     - in
     - AXI4-Lite subordinate request channels.
   * - ``lite_rsp_o``
     - out
     - AXI4-Lite subordinate response channels.
   * - ``irq_o``
     - out
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``, registered.

The AXI channels are carried in request and response structs that are type
parameters of ``ckd_top`` (``axi_req_t``, ``axi_rsp_t``, ``lite_req_t``,
``lite_rsp_t``). ``ckd_pkg`` gives default types. An integrator may pass its own
types provided the field names match. The data width is 256 bits on AXI4 and
32 bits on AXI4-Lite. The AXI4 address and ID widths follow the types, and
``Cfg.AddrWidth`` must equal the address width of ``axi_req_t``.

.. list-table:: Configuration (``ckd_pkg::cfg_t``, parameter ``Cfg``)
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``NumAntennas``
     - 4
     - Antenna lanes built
   * - ``NumLayers``
     - 4
     - Layer lanes built
   * - ``MaxPrbs``
     - 273
     - PRBs held by the channel, covariance and weight RAMs, and the largest
       ``prb_count`` that validation accepts. ckd_tdec builds only the
       transform stages that a transform of at most ``MaxPrbs`` PRBs uses.
   * - ``AddrWidth``
     - 48
     - AXI4 address width
   * - ``IdWidth``
     - 4
     - AXI4 ID width, at least 2
   * - ``QueueDepth``
     - 16
     - Job queue entries
   * - ``MaxReads``
     - 32
     - Read bursts outstanding
   * - ``MaxWrites``
     - 16
     - Write bursts outstanding

AXI4 manager
------------

Every burst is INCR with AxSIZE 5 (32 bytes), AxLOCK, AxCACHE, AxPROT and
AxQOS zero. No burst crosses a 4 KB boundary. Reads use one ID per client, so
data of one client returns in order. At most ``MaxReads`` read bursts and
``MaxWrites`` write bursts are outstanding.

.. list-table::
   :header-rows: 1

   * - Traffic
     - ID
     - Burst
   * - Descriptor fetch
     - AR 0
     - 8 beats from a 256-byte aligned address
   * - Grid reads
     - AR 1
     - up to 16 beats, 4-byte aligned data extracted from whole beats
   * - Sequence reads (DFT-s-OFDM)
     - AR 2
     - up to 16 beats, 4-byte aligned data extracted from whole beats
   * - PT-RS reads (CP-OFDM)
     - AR 3
     - 1 beat, the 32-byte aligned beat that holds one PT-RS RE of one antenna
   * - LLR writes and completion records
     - AW 0
     - LLR bursts of up to 16 beats; a record is one 2-beat burst

A read burst is issued only when the block has room for all of its data, and a
write burst only when all of its data is buffered, so the block never holds a
channel while waiting for another unit. WSTRB is all ones except on the last
beat of an LLR stream, where it marks the bytes that belong to the job.

A response with RRESP or BRESP other than OKAY is an error response (see
`Errors`_). A response whose ID has nothing outstanding, including one that
arrives before the handshake of its own address, is accepted and dropped, and
sets ``STATUS.UNEXPECTED``. While the block has nothing outstanding its AXI4
unit may be clock gated, and RREADY and BREADY are then low. A response that
arrives then waits, and is dropped when the unit is next clocked.

Memory images
-------------

Grid
~~~~

The grid of antenna *a* holds one 32-bit word per resource element: 16-bit I
at the lower address and 16-bit Q above it, both two's complement. The RE of
OFDM symbol *l* (0 to 13 within the slot) and carrier-relative subcarrier *k*
(0 to 3,275) is at ``grid_base[a] + l * symbol_stride + 4 * k``. Grid bases
and the symbol stride need only be 4-byte aligned, so rows can be packed (a
273-PRB row is 13,104 bytes) and each antenna can start at its own offset
within a 32-byte beat. Only the REs of the job's PRB range and symbols are read.

In a CP-OFDM job with PT-RS, the PT-RS REs of every PT-RS symbol are read once
more, before the symbol's data. Each PT-RS RE of each antenna in use is one
single-beat read on ID 3, even where two REs share a beat, and an RE that
carries the PT-RS of two ports is read once for each port. The PT-RS REs of a
symbol are read in the order in which they reach the equalizer (see `PT-RS`_),
antenna by antenna for each RE. PT-RS symbols are read in increasing order, a
symbol's reads may start while the data reads of earlier symbols are still
being issued, and they may start during the job's estimation. The order
between PT-RS reads and the other reads of the job is otherwise free.

DMRS sequences
~~~~~~~~~~~~~~

A DFT-s-OFDM job takes its pilots from memory. Firmware writes one sequence
for every DMRS symbol of the job before the job's slot is released, and keeps
it unchanged until the job's record is written. The DMRS symbols of the job
are numbered n = 0, 1, ... in increasing symbol order, counting both symbols
of a double-symbol position, and the sequence of symbol n starts at
``seq_base + n * seq_stride``.

A sequence of a job with N PRBs holds 6·N values of 32 bits, one for every
DMRS RE of the allocation. Value j belongs to allocation subcarrier
k = 2j + Δ of layer 0. Each value has 16-bit I at the lower address and 16-bit
Q above it, both two's complement in Q2.14, so a value of magnitude 1 is
written as ``round(2^14 * sqrt(2) * r)`` per component. The cover codes w_f
and w_t of the layer must already be applied, because the block applies none
to a sequence value. The numerics chapter gives the pilot format in full.

``seq_base`` and ``seq_stride`` need only be 4-byte aligned, and a sequence
may start at any word of a 32-byte beat and cross 4 KB boundaries. The block
reads whole beats, so the words before the first value and after the last
value in those beats are read and ignored. Every sequence is read twice, once
in each estimation pass.

LLRs
~~~~

Each layer belongs to one of up to four streams (a UE's codeword). Stream *s*
is written as one contiguous byte array from ``llr_base[s]``, which is 32-byte
aligned. The array is ordered by RE, then layer, then bit. REs are taken in
increasing symbol order and, within a symbol, in increasing subcarrier order,
skipping REs that carry DMRS or belong to a CDM group without data, and
skipping the PT-RS REs of every PT-RS port of the stream (see `PT-RS`_). A
PT-RS RE of another stream's port is data for this stream. In a DFT-s-OFDM job
the REs of a data symbol are the IDFT output samples, in increasing n as the
numerics chapter numbers them. The layers of a stream are taken in increasing
layer index. Each LLR is a signed byte whose format is given in the numerics
chapter. The number of bytes of stream *s* is the number of data REs times the
stream's layer count times its modulation order Qm, and is reported in the
record. The data REs of a stream are counted for that stream alone, so two
streams of one job can differ in their count when PT-RS is present. Every byte
of the array is written exactly once per job and no other byte is written.

Descriptor ring
~~~~~~~~~~~~~~~

The descriptor ring holds ``2^DRING_LOG2`` descriptors of 256 bytes from
``DRING_BASE``, which is 256-byte aligned. Firmware writes descriptors at
``DRING_PROD`` and then advances ``DRING_PROD``. The block fetches at
``DRING_CONS``. The ring is empty when the two are equal, so firmware keeps at
most ``2^DRING_LOG2 - 1`` descriptors in it. A slot belongs to the block until
the record of its descriptor is written. Firmware rewrites a slot, and counts
the ring's room, only from the oldest descriptor without a record. Index
arithmetic is modulo ``2^DRING_LOG2``.

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds ``2^CRING_LOG2`` records of 64 bytes from
``CRING_BASE``, which is 64-byte aligned. The block writes a record at
``CRING_PROD`` and advances ``CRING_PROD`` when the record's write response has
returned. Firmware reads records up to ``CRING_PROD`` and advances
``CRING_CONS``. The ring has room when ``(CRING_PROD + 1) mod 2^CRING_LOG2``
differs from ``CRING_CONS``. Records appear in descriptor ring order, one for
every descriptor fetched, except for descriptors discarded by a disable or a
fatal error.

Descriptor
----------

A descriptor is 64 little-endian 32-bit words. Reserved bits are ignored by
the block and should be written as zero. ``ckd_pkg::desc_t`` maps the whole
descriptor with word 0 in bits 31:0.

.. list-table::
   :header-rows: 1
   :widths: 10 10 22 58

   * - Offset
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - ``tag``
     - Firmware tag, copied into the record
   * - 0x04
     - 15:0
     - ``slot_seq``
     - Slot sequence number, compared with ``SLOT_READY``
   * -
     - 20:16
     - ``slot_number``
     - n_s, slot number in the frame, 0 to 19
   * -
     - 24
     - ``end_of_slot``
     - Last job of the slot; its record raises ``SLOT_DONE``
   * -
     - 25
     - ``irq``
     - Its record raises ``JOB_DONE``
   * - 0x08
     - 11:0
     - ``carrier_start``
     - N_grid^start, the carrier's first CRB, 0 to 2,199
   * -
     - 24:16
     - ``prb_start``
     - First PRB of the job, carrier-relative
   * - 0x0C
     - 8:0
     - ``prb_count``
     - PRB count, 1 to 273, with ``prb_start + prb_count`` at most 273
   * -
     - 19:16
     - ``symbol_start``
     - First symbol of the allocation, S
   * -
     - 27:24
     - ``symbol_count``
     - Allocation length in symbols, L
   * -
     - 28
     - ``mapping_type_b``
     - PUSCH mapping type B when set, type A otherwise
   * - 0x10
     - 0
     - ``dmrs_type2``
     - DMRS configuration type 2 when set, type 1 otherwise
   * -
     - 1
     - ``double_symbol``
     - Double-symbol DMRS
   * -
     - 3:2
     - ``additional_positions``
     - dmrs-AdditionalPosition, 0 to 3
   * -
     - 4
     - ``typea_pos3``
     - Type A first DMRS symbol l0 = 3 when set, 2 otherwise
   * -
     - 6:5
     - ``cdm_no_data``
     - CDM groups without data, 1 to 2 (type 1) or 1 to 3 (type 2)
   * -
     - 7
     - ``cdm_scramble_en``
     - Use the lambda-bar terms of c_init
   * -
     - 31:16
     - ``dmrs_scale``
     - Data-to-DMRS amplitude ratio, unsigned Q1.15
   * - 0x14
     - 2:0
     - ``num_layers``
     - Layers, 1 to 4
   * -
     - 6:4
     - ``num_antennas``
     - Antennas, 1 to 4; antennas 0 to n-1 are used
   * -
     - 8
     - ``dfts``
     - DFT-s-OFDM (transform precoding) when set
   * -
     - 11:9
     - ``cov_group_log2``
     - Covariance PRB group of 2^n PRBs, n = 0 to 4
   * -
     - 13
     - ``fir_bank``
     - FIR coefficient bank
   * - 0x18
     - 31:0
     - ``diag_load``
     - Diagonal loading, format in the numerics chapter
   * - 0x20 + 8i
     - 1:0
     - ``layer[i].stream``
     - LLR stream of layer i
   * -
     - 7:4
     - ``layer[i].qm``
     - Modulation order Qm: 1 (pi/2-BPSK), 2, 4, 6 or 8
   * -
     - 9:8
     - ``layer[i].cdm_group``
     - CDM group lambda
   * -
     - 12:10
     - ``layer[i].delta``
     - Frequency offset Delta
   * -
     - 16
     - ``layer[i].wf_neg``
     - w_f(1) = -1 when set
   * -
     - 17
     - ``layer[i].wt_neg``
     - w_t(1) = -1 when set
   * -
     - 18
     - ``layer[i].nscid``
     - n_SCID
   * - 0x24 + 8i
     - 15:0
     - ``layer[i].nid0``
     - N_ID^0
   * -
     - 31:16
     - ``layer[i].nid1``
     - N_ID^1
   * - 0x40 + 8a
     - 63:0
     - ``grid_base[a]``
     - Grid base of antenna a, 4-byte aligned
   * - 0x60
     - 31:0
     - ``symbol_stride``
     - Bytes from one symbol to the next, 4-byte aligned
   * - 0x64
     - 31:0
     - ``seq_stride``
     - Bytes between the sequences of two DMRS symbols (DFT-s-OFDM)
   * - 0x68
     - 63:0
     - ``seq_base``
     - DMRS sequence image (DFT-s-OFDM), 4-byte aligned
   * - 0x70 + 8s
     - 63:0
     - ``llr_base[s]``
     - LLR base of stream s, 32-byte aligned
   * - 0x90 + 4p
     - 0
     - ``ptrs_port[p].enable``
     - CP-OFDM PT-RS port p is present
   * -
     - 2:1
     - ``ptrs_port[p].layer``
     - Layer that carries the port
   * -
     - 6:4
     - ``ptrs_port[p].freq_density``
     - Frequency density K: 2 or 4
   * -
     - 10:8
     - ``ptrs_port[p].time_density``
     - Time density L: 1, 2 or 4
   * -
     - 15:12
     - ``ptrs_port[p].re_offset``
     - Subcarrier k_ref^RE within the PRB, 0 to 11
   * -
     - 18:16
     - ``ptrs_port[p].rb_offset``
     - PRB offset k_ref^RB, counted from the allocation's first PRB
   * - 0xA0
     - 4i
     - ``ptrs_take[i].take``
     - Layer i removes the CPE of a PT-RS port
   * -
     - 4i+2:4i+1
     - ``ptrs_take[i].port``
     - The port whose CPE layer i removes
   * - 0xA4
     - 0
     - ``ptrs_dfts.enable``
     - DFT-s-OFDM PT-RS is present
   * -
     - 7:4
     - ``ptrs_dfts.groups``
     - Number of PT-RS groups N_group: 2, 4 or 8
   * -
     - 11:8
     - ``ptrs_dfts.samples``
     - Samples per group N_samp: 2 or 4
   * -
     - 14:12
     - ``ptrs_dfts.time_density``
     - Time density L: 1 or 2
   * -
     - 17:16
     - ``ptrs_dfts.cover_index``
     - Row of the orthogonal cover table of TS 38.211 section 6.4.1.2.1.2
   * - 0xA8
     - 15:0
     - ``ptrs_nid``
     - PT-RS scrambling identity of a DFT-s-OFDM job
   * - 0xAC
     -
     -
     - Reserved to 0xFF

Layers are numbered from 0, and layers ``num_layers`` to 3 are ignored. The
pilot of layer i follows TS 38.211 section 6.4.1.1 with the layer's own CDM
group, Delta, w_f, w_t, N_ID and n_SCID, so firmware maps antenna ports to
these fields and the block holds no port tables.

Completion record
-----------------

A record is 16 little-endian 32-bit words (``ckd_pkg::record_t``).

.. list-table::
   :header-rows: 1
   :widths: 10 10 20 60

   * - Offset
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - ``tag``
     - The descriptor's tag
   * - 0x04
     - 3:0
     - ``status``
     - 0 OK, 1 INVALID, 2 ABORTED, 3 BUS_ERROR
   * -
     - 15:8
     - ``error``
     - Validation code when INVALID, else 0
   * -
     - 31:16
     - ``ring_index``
     - Descriptor ring index of the job
   * - 0x08
     - 15:0
     - ``slot_seq``
     - The descriptor's slot sequence number
   * -
     - 16
     - ``end_of_slot``
     - The descriptor's end-of-slot flag
   * - 0x0C
     - 31:0
     - ``job_cycles``
     - Cycles from the cycle in which ``DRING_CONS`` moves past the job's index
       to the record write request, saturating
   * - 0x10 + 4s
     - 31:0
     - ``llr_bytes[s]``
     - LLR bytes of stream s (0 for an unused stream or a job that is not OK)
   * - 0x20 + 8i
     - 15:0
     - ``sinr[i]``
     - Post-equalization SINR of layer i, dB, signed Q8.8
   * -
     - 31:16
     - ``rsrp[i]``
     - RSRP of layer i, dB relative to full scale, signed Q8.8
   * - 0x24 + 8i
     - 15:0
     - ``timing[i]``
     - Timing offset of layer i, signed, unit in the numerics chapter
   * -
     - 31:16
     - ``cfo[i]``
     - Frequency offset of layer i, Hz, signed

The report fields of unused layers, and every report field of a job that is
not OK, are zero.

Registers
---------

Registers are 32 bits wide in a 4 KB window. Only full-word accesses are
supported, and address bits 1:0 are ignored. A write whose WSTRB is not all ones, or a write to an unmapped or
read-only offset, returns SLVERR and changes nothing, except that writes to
read-only fields of a writable register are ignored with OKAY. A read of an
unmapped offset returns zero with SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x434B4410
     - Bits 31:8 read 0x434B44 ("CKD"), bits 7:4 the major and bits 3:0
       the minor version (0x10 is version 1.0)
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``
   * - 0x008
     - ``STATUS``
     - RO/W1C
     - 0x1
     - See below
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes, see below
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enable per cause, same bits as ``IRQ_STATUS``
   * - 0x014
     - ``ABORT``
     - WO
     - n/a
     - Bits 15:0, descriptor ring index to abort; reads return 0
   * - 0x018
     - ``SLOT_READY``
     - RW
     - 0
     - Bits 15:0, newest slot sequence number that may run
   * - 0x020
     - ``DRING_BASE_LO``
     - RW
     - 0
     - Descriptor ring base bits 31:8; bits 7:0 read as 0
   * - 0x024
     - ``DRING_BASE_HI``
     - RW
     - 0
     - Descriptor ring base bits 63:32
   * - 0x028
     - ``DRING_LOG2``
     - RW
     - 0
     - Bits 3:0, ring of 2^n descriptors
   * - 0x02C
     - ``DRING_PROD``
     - RW
     - 0
     - Bits 15:0, written by firmware
   * - 0x030
     - ``DRING_CONS``
     - RO
     - 0
     - Bits 15:0, next descriptor to fetch
   * - 0x040
     - ``CRING_BASE_LO``
     - RW
     - 0
     - Completion ring base bits 31:6; bits 5:0 read as 0
   * - 0x044
     - ``CRING_BASE_HI``
     - RW
     - 0
     - Completion ring base bits 63:32
   * - 0x048
     - ``CRING_LOG2``
     - RW
     - 0
     - Bits 3:0, ring of 2^n records
   * - 0x04C
     - ``CRING_PROD``
     - RO
     - 0
     - Bits 15:0, next record to write
   * - 0x050
     - ``CRING_CONS``
     - RW
     - 0
     - Bits 15:0, written by firmware
   * - 0x080
     - ``COUNTER_CTRL``
     - WO
     - n/a
     - Writing 1 to bit 0 clears every counter; reads return 0
   * - 0x0C0 + 4u
     - ``COUNTER[u]``
     - RO
     - 0
     - Enabled cycles of unit u, saturating
   * - 0x400
     - ``COEF``
     - RW
     - 0
     - FIR coefficient banks, see below

Index registers hold ``LOG2`` significant bits; higher bits written are ignored
and read as zero.

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ``IDLE``
     - RO
     - No job running, queue empty, no AXI4 transaction outstanding, no record pending
   * - 1
     - ``FATAL``
     - W1C
     - A descriptor fetch or record write got an error response
   * - 2
     - ``ABORT_MISS``
     - W1C
     - An abort named no queued or running job
   * - 3
     - ``ABORT_LATE``
     - W1C
     - An abort reached the running job at or after its commit
   * - 4
     - ``UNEXPECTED``
     - W1C
     - An AXI4 response with nothing outstanding was dropped
   * - 5
     - ``COEF_BUSY``
     - W1C
     - A coefficient write to the bank of the running job was refused
   * - 12:8
     - ``QUEUE``
     - RO
     - Jobs in the queue, including the running one and fetches in flight

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``JOB_DONE``
     - the record of a job with the ``irq`` flag is written
   * - 1
     - ``SLOT_DONE``
     - the record of a job with the ``end_of_slot`` flag is written
   * - 2
     - ``JOB_ERROR``
     - a record with a status other than OK is written
   * - 3
     - ``FATAL``
     - ``STATUS.FATAL`` is set

Counters are indexed by unit: 0 ckd_cmd, 1 ckd_dma, 2 ckd_dmrs, 3 ckd_ls,
4 ckd_fint, 5 ckd_tint, 6 ckd_cov, 7 ckd_wgt, 8 ckd_eq, 9 ckd_tdec,
10 ckd_llr. Each counts the cycles in which the unit's clock is enabled. The
ckd_cmd counter counts every cycle, so it serves as a time base.

The coefficient banks hold the FIR used across pilots. Coefficient *t* (0 to 6)
of set *c* (0 to 15) in bank *b* (0 or 1) is at ``0x400 + 0x200 b + 0x20 c +
4 t``, a signed Q1.15 value in bits 15:0. Bits 31:16 read as zero and ignore
writes. Word 7 of each set reads as zero, and a write to it is ignored with
OKAY. The set for a pilot is chosen by how many pilots lie to its left and to
its right inside the allocation, as given in the numerics chapter. A job uses
the contents of its bank at the time it runs.

Operation
---------

Enabling and fetching
~~~~~~~~~~~~~~~~~~~~~

After reset the block is disabled and idle. Firmware writes the ring bases and
sizes, sets ``IRQ_ENABLE``, sets ``CTRL.ENABLE`` and then submits descriptors
by writing ``DRING_PROD``. While ``ENABLE`` is set and ``FATAL`` is clear, the
block fetches the descriptor at ``DRING_CONS`` whenever the ring is not empty
and the 16-entry queue has room, and advances ``DRING_CONS``. Descriptors are
fetched ahead of the running job. A fetch that a disable or a fatal error
drops while it is in flight keeps its queue entry until its last beat has
returned.

Ring base and size registers can be written only while ``ENABLE`` is clear and
``IDLE`` is set; otherwise the write returns SLVERR and has no effect. Writing
any of ``DRING_BASE_LO``, ``DRING_BASE_HI`` or ``DRING_LOG2`` sets
``DRING_PROD`` and ``DRING_CONS`` to zero, and likewise for the completion
ring.

Jobs
~~~~

Jobs run one at a time in ring order. The job at the head of the queue starts
when no job is running, its slot sequence number is not ahead of
``SLOT_READY``, and the completion ring has room for its record. A slot
sequence number *n* is ahead of ``SLOT_READY`` when ``(n - SLOT_READY) mod
2^16`` lies between 1 and 32,767. A job that fails validation completes as
INVALID when it reaches the head, without reading the grid, under the same
conditions, and so does a queued job marked by an abort: both wait for
``SLOT_READY`` and for ring room like any other job.

A job reads each DMRS position twice for estimation, then computes weights,
then reads its data symbols in increasing order and writes its LLR streams.
The job commits in the cycle in which the last write response of its LLR
streams is counted. Its record is written only after every write response of
the job, and the interrupt causes are raised when the record's own write
response returns, together with the advance of ``CRING_PROD``. Firmware that
sees a record can therefore read that job's LLRs.

A light job completes within 740 cycles. A light job has one PRB, one antenna,
one layer and a valid CP-OFDM descriptor with QPSK, a mapping type B
allocation of two symbols and one single-symbol type 1 DMRS position without
additional positions. The count runs from the write response of the
``DRING_PROD`` write that submits the job to an enabled block with nothing
queued, with room in the completion ring and a slot sequence number that is
not ahead of ``SLOT_READY``, and ends with the write response of the job's
record. The limit holds
in the configuration with one antenna, ``MaxPrbs`` 1, a two-entry queue,
``MaxReads`` 2 and ``MaxWrites`` 2, for a memory that serves one read burst
and one write burst at a time with OKAY responses. That memory holds back
each address, read beat and write beat for at most 2 cycles, and it returns
the write response in the cycle after the last write beat. The limit includes
the clear of the coefficient RAM after reset, because the job may be submitted
as soon as the registers are written.

The job's DMRS symbols follow TS 38.211 section 6.4.1.1.3 for PUSCH without
intra-slot frequency hopping. For mapping type A, l0 is 2 or 3 and the
duration used in the table runs from symbol 0 to the end of the allocation.
For mapping type B the positions are relative to the first symbol of the
allocation and the duration is the allocation length. Each data symbol uses
the DMRS position nearest to it in time. A position's time is the midpoint of
its symbols, so a double-symbol position at symbols l and l+1 lies at l + 0.5.
A tie goes to the earlier position. DMRS symbols carry data on the REs of the
CDM groups numbered ``cdm_no_data`` and above.

Validation
~~~~~~~~~~

A descriptor that breaks one of the rules below completes with status INVALID
and the code of the rule. When several rules are broken, the lowest code is
reported. Rules on layers apply to layers 0 to ``num_layers - 1``, and rules on
antennas and streams to those in use.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Rule broken
   * - 1
     - ``SLOT_NUMBER``
     - ``slot_number`` is at most 19
   * - 2
     - ``CARRIER_START``
     - ``carrier_start`` is at most 2,199
   * - 3
     - ``PRB_RANGE``
     - ``prb_count`` is 1 to ``Cfg.MaxPrbs``, and ``prb_start + prb_count`` is at most 273
   * - 4
     - ``SYMBOLS``
     - ``symbol_count`` is at least 1 and ``symbol_start + symbol_count`` is at most 14
   * - 5
     - ``DMRS_CONFIG``
     - The DMRS table has an entry for the mapping type, duration and additional positions, and every DMRS symbol lies inside the allocation; type A with l0 = 3 has at most 2 additional positions; a double symbol has at most 1; the allocation keeps at least one data RE
   * - 6
     - ``LAYERS_ANTENNAS``
     - ``num_layers`` is 1 to ``Cfg.NumLayers``, ``num_antennas`` is 1 to ``Cfg.NumAntennas``, and layers do not exceed antennas
   * - 7
     - ``MODULATION``
     - Every layer's Qm is 1, 2, 4, 6 or 8
   * - 8
     - ``STREAM_MODULATION``
     - The layers of one stream have one Qm
   * - 9
     - ``CDM_GROUP``
     - ``cdm_no_data`` is 1 to 2 for type 1 and 1 to 3 for type 2, every layer's CDM group is below ``cdm_no_data``, and its Delta is the group (type 1) or twice the group (type 2)
   * - 10
     - ``BPSK_CP_OFDM``
     - Qm 1 is used only with DFT-s-OFDM
   * - 11
     - ``DFTS_LAYERS``
     - A DFT-s-OFDM job has one layer
   * - 12
     - ``DFTS_DATA_IN_DMRS``
     - A DFT-s-OFDM job uses type 1 with ``cdm_no_data`` 2, so its DMRS symbols carry no data
   * - 13
     - ``DFTS_PRB_COUNT``
     - A DFT-s-OFDM job's PRB count is of the form 2^a 3^b 5^c
   * - 14
     - ``COV_GROUP``
     - ``cov_group_log2`` is at most 4
   * - 15
     - ``GRID_ALIGN``
     - Grid bases, the symbol stride and, for DFT-s-OFDM, the sequence base and stride are 4-byte aligned
   * - 16
     - ``LLR_ALIGN``
     - LLR bases are 32-byte aligned
   * - 17
     - ``PTRS_WAVEFORM``
     - A DFT-s-OFDM job enables none of the four CP-OFDM PT-RS ports and sets ``ptrs_take`` on none of its layers, and a CP-OFDM job leaves ``ptrs_dfts.enable`` clear
   * - 18
     - ``PTRS_PORT_LAYER``
     - Every enabled port's layer is below ``num_layers``
   * - 19
     - ``PTRS_PORT_SHARED``
     - No two enabled ports name one layer
   * - 20
     - ``PTRS_FREQ_DENSITY``
     - Every enabled port's K is 2 or 4
   * - 21
     - ``PTRS_TIME_DENSITY``
     - Every enabled port's L is 1, 2 or 4, and a DFT-s-OFDM job with ``ptrs_dfts.enable`` set has L 1 or 2
   * - 22
     - ``PTRS_RB_OFFSET``
     - Every enabled port's k_ref^RB is below N_RB mod K where that is not zero, and below K where it is (N_RB is ``prb_count``)
   * - 23
     - ``PTRS_RE_OFFSET``
     - Every enabled port's k_ref^RE is at most 11 and is a DMRS subcarrier of its layer: with Delta of the layer, k_ref^RE - Delta is even and not negative for type 1, and is 0, 1, 6 or 7 for type 2
   * - 24
     - ``PTRS_RE_SHARED``
     - No two enabled ports of one stream have one k_ref^RE
   * - 25
     - ``PTRS_TAKE``
     - A layer with ``ptrs_take`` set names an enabled port whose layer is in its own stream
   * - 26
     - ``PTRS_PATTERN``
     - A DFT-s-OFDM job with PT-RS has (N_group, N_samp) of (2, 2), (2, 4), (4, 2), (4, 4) or (8, 4)
   * - 27
     - ``PTRS_ALLOCATION``
     - A DFT-s-OFDM job with PT-RS has at least the PRBs of its pattern: 1 for N_group 2 and for (4, 2), 2 for (4, 4) and 4 for (8, 4)

PT-RS
~~~~~

A CP-OFDM job may carry up to four PT-RS ports. Firmware computes K, L,
k_ref^RE and k_ref^RB of each port from TS 38.211 section 6.4.1.2.2.1 and
n_RNTI and writes them to the descriptor, and it names for each layer the port
whose common phase error (CPE) the layer removes. A job with no enabled port
and no ``ptrs_take`` bit runs exactly as without PT-RS.

The PT-RS symbols of a port follow the l_ref procedure of TS 38.211 section
6.4.1.2.2.1, counted from the first symbol of the allocation. A symbol is a
PT-RS symbol of the port when it is not a DMRS symbol and its distance from
the latest DMRS symbol before it is a multiple of L. Before the first DMRS
symbol the distance counts from the first symbol of the allocation, and for a
double-symbol position the second symbol is the one counted from. In a PT-RS
symbol, port p occupies subcarrier k_ref^RE of the allocation PRBs
i·K + k_ref^RB for i = 0, 1, ... below ``prb_count``. These REs carry no data
for any layer of the stream of the port's layer, and they stay data REs for
the layers of other streams. The LLR arrays and ``llr_bytes`` count data REs
only.

The transmitted PT-RS value of port p is r(2m + k') of the DMRS sequence of the
port's layer in the job's first DMRS symbol at the same subcarrier, without
the cover codes w_f and w_t, as TS 38.211 section 6.4.1.2.1.1 gives it. The
block equalizes each PT-RS RE as a data RE of its symbol, correlates the
port's layer output with the conjugate reference, and takes the angle of the
sum as the symbol's CPE for the port. A zero sum gives a CPE of 0.

The CPE removed from a data symbol of layer i is that of the port named by
``ptrs_take[i]``, and none when the bit is clear. The reference points of a
segment are its DMRS symbols, with a CPE of 0, and the port's PT-RS symbols in
the segment, with their measured CPE. A data symbol takes the CPE linearly
interpolated in symbol index between the nearest reference points on either
side of it, the shorter way round the circle, and beyond the outermost
reference point on one side it takes the CPE of the nearest one. The numerics
chapter gives the formats and the rounding.

The PT-RS REs of a symbol reach the equalizer, and the PT-RS reads of
`Grid`_ are issued, in increasing allocation PRB and, within a PRB, in
increasing port number. The PT-RS REs of a symbol are measured before the data
of the first symbol that needs that CPE: the symbol itself, or an earlier
symbol of the same segment that interpolates towards it.

Slot sequencing
~~~~~~~~~~~~~~~

Firmware advances ``SLOT_READY`` when the FFT has written a slot's grid. A job
whose slot sequence number is ahead waits at the head of the queue, and jobs
behind it wait too. The record of a job with ``end_of_slot`` set raises
``SLOT_DONE``.

Abort
~~~~~

A write to ``ABORT`` names a descriptor ring index. A queued job with that
index completes as ABORTED when it reaches the head, without reading the grid.
A job is queued from the cycle in which ``DRING_CONS`` moves past its index,
which is when its descriptor fetch is issued, so an abort can name a job whose
descriptor is still being fetched. That fetch completes, and the descriptor
joins the queue marked as aborted.
The running job with that index, if it has not committed, stops: no further
grid reads are issued, write bursts already issued are completed from the
block's buffers, read data is discarded until every outstanding transaction has
its response, every unit clears its job state, and the job completes as
ABORTED. LLR bytes of an aborted job may have been written, all inside its own
LLR regions. An abort that arrives at or after the commit cycle has no effect
and sets ``STATUS.ABORT_LATE``. An abort naming an index that is neither queued
nor running has no effect and sets ``STATUS.ABORT_MISS``.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error response on
     - Outcome
   * - Grid or sequence read
     - The job ends as an abort does, with status BUS_ERROR
   * - LLR write
     - The job finishes and completes with status BUS_ERROR
   * - Descriptor fetch
     - Fatal, see below
   * - Record write
     - Fatal, see below

A fatal error sets ``STATUS.FATAL`` and ``IRQ_STATUS.FATAL``. No new
descriptor fetch is issued from the cycle of the error response on. A fetch
issued before it is still read, possibly with its AR 0 request after the error
response, and its beats are dropped. The running job is drained as for an
abort and writes no record, queued descriptors are discarded without records,
and no further record is written.
``DRING_CONS`` is set back to the ring index of the oldest descriptor that has
no record, so firmware knows which jobs to resubmit. ``IDLE`` is set when every
outstanding transaction has its response. While ``FATAL`` is set, writes of 1
to ``ENABLE`` are ignored. Firmware waits for ``IDLE``, reinitialises the rings,
clears ``FATAL`` and enables the block again.

Disable
~~~~~~~

Clearing ``ENABLE`` stops the issue of fetches. A fetch issued before the clear
is still read, possibly with its AR 0 request after the clear, and its beats
are dropped. The running job finishes and writes its record. Queued jobs that
have not started are discarded without records, and ``DRING_CONS`` is set back
to the ring index of the oldest of them, so that setting ``ENABLE`` again
fetches them again. ``IDLE`` is set when no job runs, the queue is empty and
every outstanding transaction has its response. To drop the discarded jobs,
firmware rewrites the ring registers while the block is idle.

Reset
~~~~~

``rst_ni`` is asserted asynchronously and released through a synchronizer.
There is one clock domain and one reset, and ``rst_ni`` is ARESETn of both AXI
ports, so the interconnect ports facing the block are reset with it and no
response arrives afterwards for a request issued before the reset. While the
internal reset is asserted, the AXI4-Lite AWREADY, WREADY and ARREADY outputs
and every AXI4 VALID output are low, and no transfer is accepted. Every
register returns to its reset value and the queue is emptied. RAM contents are
not reset, and no RAM word is read in a job before the job has written it. An
AXI4-Lite access that starts in the first cycle after the internal reset ends
is served normally.

Clock gating and power
~~~~~~~~~~~~~~~~~~~~~~

ckd_cmd is never gated. Every other unit has its own clock gate, opened only
while the running job needs the unit and closed when the unit is idle. With the
queue empty, every gate is closed within 64 cycles of the last write response.
The counters measure the enabled cycles of each unit.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``DRING_PROD`` written while a descriptor fetch is in flight
     - The fetch completes; later fetches use the new value. The order is free.
   * - ``SLOT_READY`` written while the head job waits for it
     - The job starts on a later cycle if it is no longer ahead.
   * - Completion ring full when the head job could start
     - The job waits. A job that already runs never waits for ring room.
   * - Abort in the commit cycle of the running job
     - No effect, ``ABORT_LATE`` set, the job completes normally.
   * - Abort and grid read error response in the same cycle
     - Status BUS_ERROR.
   * - Abort of a queued job
     - ABORTED record when it reaches the head, no grid read.
   * - Abort naming the same index twice
     - The second write finds the job already marked or gone; it sets ``ABORT_MISS`` if the job is no longer queued or running.
   * - Abort of an index that ``DRING_CONS`` has not yet moved past
     - The job is not queued yet, so ``ABORT_MISS`` is set and the job runs.
   * - Abort naming a job whose own descriptor fetch is in flight
     - The job is queued, so no status bit is set. The fetch completes, and
       the job completes as ABORTED when it reaches the head, without reading
       the grid, even if its descriptor is invalid.
   * - Abort naming an invalid job while its record is written
     - No effect, ``ABORT_LATE`` set.
   * - Abort naming the running job while it already drains
     - No effect; the job completes with the status of its first cause.
   * - Abort naming another job while a descriptor fetch is in flight
     - The fetch completes and its descriptor joins the queue unmarked.
   * - Coefficient write to the bank of the running job
     - SLVERR, no effect, ``COEF_BUSY`` set.
   * - Coefficient write to the other bank, or with no job running
     - Takes effect at once.
   * - ``ENABLE`` cleared while a job runs
     - The job finishes with its record; queued jobs are discarded and ``DRING_CONS`` rewinds.
   * - Descriptor fetch or record write error
     - Fatal; running job drained without record; queue discarded; ``DRING_CONS`` rewinds.
   * - AXI4 response with nothing outstanding
     - Dropped, ``UNEXPECTED`` set.
   * - AXI4-Lite read and write in the same cycle
     - Both are served. The read goes first and returns the old value, and the write takes effect two cycles later at the earliest, once the read's data is registered.
   * - W1C write of a status bit in the cycle the block sets it
     - The bit stays set.
   * - PT-RS ports of two streams on one RE
     - The RE is no data RE of either stream, and each port measures its own CPE from it.
   * - Abort while PT-RS reads are outstanding, or while PT-RS REs are being equalized
     - The PT-RS reads are drained like grid reads, and the job completes as ABORTED. The next job runs as if alone.
