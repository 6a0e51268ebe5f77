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
model's own tests, every unit bench, and the top-level testbench on the model's
cases and the directed tests. `make formal` runs the SymbiYosys proofs and is
not yet part of CI. The tools are those of the rtl-flow machine image:
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible and
Python 3.11 with NumPy.

## Features

See doc/known_issues.rst for what does not work yet.

## Results

Measured results are listed in doc/verification.rst with the make target that
measured each one.
