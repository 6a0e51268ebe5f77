# Chickadee-PUSCH

Chickadee-PUSCH is a 5G NR PUSCH receiver for four receive antennas and up to
four layers, written in SystemVerilog for a single 360 MHz clock in ASAP7. It
reads one job's resource-element grid from shared memory over AXI4, estimates
the channel from DMRS, solves MMSE-IRC weights per PRB, equalizes and writes
8-bit LLRs for an LDPC decoder. Firmware drives it through descriptor and
completion rings in memory and an AXI4-Lite register file.

```
  AXI4-Lite                                      AXI4, 256-bit
      |                                               |
  +---v----+  gather, descriptors, records       +----v----+
  |ckd_cmd |------------------------------------>| ckd_dma |<-------------+
  +---+----+                                     +-+-----+-+              |
      | pilot commands                    grid est |     | grid data      | LLRs
  +---v-----+ pilots +--------+                    |     |            +---+----+
  |ckd_dmrs |------->| ckd_ls |<-------------------+     |            |ckd_llr |
  +---------+        +-+----^-+                          |            +-^----^-+
              LS, resid|    | slope                      |              |    |
                     +-v----+--+                         |              | +--+------+
                     |ckd_fint |                         |              | |ckd_tdec |
                     +-+-----+-+                         |              | +--^------+
                       |     |                           |           +--+----+-+
                  +----v-+ +-v-------+                   +---------->| ckd_eq  |
                  |ckd_cov| |ckd_tint|                               +----^----+
                  +----+--+ +--+-----+                                    |
                       +---+---+                                          |
                       +---v-----+            weights                     |
                       | ckd_wgt |----------------------------------------+
                       +---------+
```

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, registers, descriptor, record, ring protocols, errors, reset |
| doc/architecture.rst | units, streams, memories, rates, gating |
| doc/numerics.rst | every datapath stage's fixed-point format |
| doc/leaf_library.rst | shared leaf modules and RAM macro mapping |
| doc/verification.rst | test plan and what has been run |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/synthesis.rst | synthesis flow, constraints and size and timing results |
| doc/known_issues.rst | open failures, unbuilt features and missed targets |
| sw/ckd_regs.h | register and memory-layout header for firmware |

## Build and test

The test command, as CI runs it from a clean clone:

```
make lint elab test
```

`lint` runs Verilator -Wall and slang on the shipped build and on each unit,
and checks that the generated constant tables are current. `elab` reads the
whole design into Yosys and fails on a latch, a combinational loop or an
undriven or multiply driven net. `test` installs the Python packages the model
imports (py3gpp, pytest) into a virtual environment under build/, runs the
model's own tests, every unit bench, the top-level testbench on the model's
cases and the directed tests, every model case again under two seeds of random
initial values, the same tests again on a coverage build checked against the
coverage targets of the whole RTL and of each unit, the use case 2 accuracy
cases at a reduced size, the SymbiYosys proofs that pass in a few minutes
(ckd_dmrs, ckd_dma, ckd_cmd, the gate lemmas of ckd_ls, ckd_fint, ckd_dmrs and
ckd_dma_gather, and the top-level gate assertions that the invariants prove),
the top-level proof harness under Verilator and every mutant. `make formal`
runs every proof, `make mutants` the mutants alone and `make accuracy` the
full accuracy sweep, as doc/verification.rst describes. `make synth` runs the
OpenROAD flow's synthesis for ASAP7 and `make pnr` its layout of ckd_dmrs and
ckd_cmd (doc/synthesis.rst). The tools are those of the rtl-flow machine
image: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
OpenROAD-flow-scripts, Verible and Python 3.11 with NumPy.

## Features

- CP-OFDM jobs of 1 to 4 layers on 1 to 4 antennas, QPSK to 256QAM, DMRS
  configuration types 1 and 2, single and double symbol, mapping types A and
  B, additional positions 0 to 3, data in DMRS symbols, any PRB range of a
  273-PRB carrier with any N_grid^start, packed grid rows.
- Bit-exact DMRS generation (c_init with the CDM-group terms, Gold sequence
  with GF(2) jump-ahead from CRB 0), timing-slope estimation and ramp removal,
  FIR across pilots with edge sets, CFO per PRB, covariance per PRB group with
  diagonal loading, MMSE-IRC weights from a block-floating-point LDL, bias
  removal, max-log LLRs and per-layer SINR, RSRP, timing and CFO reports.
- Descriptor and completion rings, a 16-entry job queue, validation with error
  codes, slot sequencing, abort, bus and fatal errors, disable with rewind.
- Per-unit clock gates that follow the job's phases, and enabled-cycle
  counters.
- Single-layer DFT-s-OFDM jobs with pi/2-BPSK to 256QAM: pilots from the
  low-PAPR sequences that firmware writes to memory (read on their own AXI ID
  into a two-bank sequence RAM) and the transform decoder (IDFT up to 3,240
  points).

doc/known_issues.rst lists what does not work yet.

## Results

| Figure | Value | Measured by |
|---|---|---|
| Use case 1 job (273 PRBs, 4 layers, 256QAM), limit 90,000 cycles | 78,959 cycles | `make tb-test`, `case_full_band_uc1` |
| Use case 3 against use case 1 enabled unit-cycles, limit 15 % | 8.1 % | `make tb-test`, `light_load` |
| Unallocated PRBs cost no cycles: one 24-PRB job at the lower edge, the middle and the upper edge of a 273-PRB carrier | 5,830, 5,827 and 5,815 cycles, unit counters within 15 cycles, no grid read outside the job's PRBs | `make tb-test`, `prb_position` |
| Use case 5, the job after an abort with bursts in flight against the same job run alone | identical LLR image and record, no write outside the LLR regions, at 5 abort points for each of 4 seeds | `make tb-test`, `abort_in_flight` |
| LLRs and records of every model case (CP-OFDM and DFT-s-OFDM) against the fixed-point model | within 1 LSB on every case | `make tb-test` |
| Every model case under two seeds of random initial values | identical records and memory images | `make tb-init` |
| Use case 2, RTL SINR report against the float model, limit 0.5 dB | 0.10 dB worst of 672 layers | `make accuracy` |
| Use case 2, RTL LLR sign agreement with the float model where its raw BER is below 1 %, limit 99.5 % | 99.91 % lowest of 237 layers, 177 of them in four-layer jobs | `make accuracy` |
| Fixed-point model SINR against the float model, limit 0.5 dB | 0.06 dB | `make model-test` |
| ckd_wgt solve initiation interval, limit 32 cycles | 32 cycles | `make unit-test` |
| Whole block before placement, budget 1.2 million cells and macros and 80,000 flip-flops | 1,549,393 cells and macros, 90,433 flip-flops | `make synth` |
| Setup and hold at 2.78 ns before placement | met, worst setup slack 808.2 ps, worst hold slack 40.3 ps | `make synth` |
| ckd_dmrs layout at 2.78 ns after clock tree synthesis | setup WNS 1,085.4 ps (WC), hold WNS 0.0 ps (BC), reset recovery 1,699.2 ps (WC) and removal 1.2 ps (BC); routing not finished (doc/known_issues.rst) | `make pnr`, ckd_dmrs |
| ckd_cmd layout at 2.78 ns | stops in clock tree synthesis on hold buffers behind the input ports (doc/known_issues.rst); 816.4 ps worst setup slack after placement | `make pnr`, ckd_cmd |

doc/verification.rst describes the tests.
