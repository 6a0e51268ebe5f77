# jump: jump-ahead against serial stepping for any x2 state and any start
# offset below 64 steps (stages 0 to 5), bounded model check to depth 84, which
# covers reset, start, the 15 jump stages and 64 serial steps, so every start
# in the range is compared
# table: every stage matrix of both tables is the one-step transition to the
# power 2^k, checked on the 31 unit vectors, so stages 6 to 14 are covered too
[tasks]
jump
table

[options]
mode bmc
jump: depth 84
table: depth 1

[engines]
abc bmc3

[script]
jump: read_slang -D SYNTHESIS ckd_dmrs_jump_pkg.sv ckd_dmrs_jump.sv ckd_dmrs_jump_formal.sv --top ckd_dmrs_jump_formal -G OffsetRange=64 -G CheckTable=0
table: read_slang -D SYNTHESIS ckd_dmrs_jump_pkg.sv ckd_dmrs_jump.sv ckd_dmrs_jump_formal.sv --top ckd_dmrs_jump_formal -G OffsetRange=1 -G CheckTable=1
prep -top ckd_dmrs_jump_formal

[files]
../../../rtl/ckd_dmrs_jump_pkg.sv
../../../rtl/ckd_dmrs_jump.sv
ckd_dmrs_jump_formal.sv
