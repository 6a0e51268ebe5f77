# prove: ring order, ownership, abort, fatal error and completion ring of ckd_cmd, unbounded,
# on the conjunction of the assertions
# cover: the assumptions reach each case of interest, to depth 60
# A run that ends at the timeout is undecided and fails.
[tasks]
prove
cover

[options]
prove: timeout 1200
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc orpos; pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS ckd_pkg.sv ckd_ram_sp.sv fakeram7_256x32.v ckd_cmd_positions.sv ckd_cmd_ptrs_rules.sv ckd_cmd_ptrs_symbols.sv ckd_cmd_decode.sv ckd_cmd_regs.sv ckd_cmd_ring.sv ckd_cmd_seq.sv ckd_cmd.sv fv_cmd.sv --top fv_cmd
prep -top fv_cmd
flatten
script cut.ys

[files]
../../../rtl/ckd_pkg.sv
../../../rtl/ckd_ram_sp.sv
../../macros/fakeram7_256x32.v
../../../rtl/ckd_cmd_positions.sv
../../../rtl/ckd_cmd_ptrs_rules.sv
../../../rtl/ckd_cmd_ptrs_symbols.sv
../../../rtl/ckd_cmd_decode.sv
../../../rtl/ckd_cmd_regs.sv
../../../rtl/ckd_cmd_ring.sv
../../../rtl/ckd_cmd_seq.sv
../../../rtl/ckd_cmd.sv
fv_cmd.sv
cut.ys
