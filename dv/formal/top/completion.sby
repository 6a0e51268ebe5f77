# The record of a one-PRB, one-antenna, one-layer CP-OFDM job is written within Bound cycles
# of the doorbell. The harness has no free register writes, so the doorbell falls in step 28
# of every trace and the assertion can fail only in frame 1,129 (abc counts 29 + Bound). A BMC
# run to that depth is therefore a complete proof for every descriptor and memory timing that
# the harness allows. depth 1132 covers frame 1,129 with two frames to spare.
# A run that ends at its timeout or out of memory is undecided and fails.
# cover: the shortest job that the assumptions admit, run by hand from this directory with
# sby -f -d ../../../build/formal_top/top_completion_cover completion.sby cover
# phase: pass 2 alone on its own model (fv_phase_check.sv), whose start is bounded as well, so
# that a run to 380 + 112 steps and a few to spare decides it
[tasks]
bmc: default
reduced
pdr
cover
phase

[options]
bmc: mode bmc
bmc: depth 1132
bmc: timeout 3600
reduced: mode bmc
reduced: depth 1132
reduced: timeout 3600
pdr: mode prove
pdr: timeout 1200
cover: mode cover
cover: depth 80
phase: mode bmc
phase: depth 500
phase: timeout 1800

[engines]
bmc: abc bmc3
reduced: abc print_stats; scorr; print_stats; dc2; print_stats; bmc3
pdr: abc pdr
cover: smtbmc yices
phase: abc bmc3

[script]
~phase: read_rtlil completion_cut.il
phase: read_rtlil phase_cut.il

[files]
~phase: completion_cut.il ../../../build/formal_top/completion_cut.il
phase: phase_cut.il ../../../build/formal_top/phase_cut.il
