# gate assertions with the invariants of fv_gate_inv.sv, fv_fifo_inv.sv and fv_skid_inv.sv
# gate_inv: the assertions that the invariants make inductive, unbounded by k-induction
# gate_rest: the remaining assertions, unbounded by abc pdr, with what gate_inv proves assumed
[tasks]
gate_inv
gate_rest

[options]
mode prove
gate_inv: depth 6
gate_inv: timeout 1200
gate_rest: timeout 1800

[engines]
gate_inv: smtbmc yices
gate_rest: abc pdr

[script]
read_rtlil gate_inv_cut.il
select -set open n:*u_fv_gate_check.grid_est_clocked n:*u_fv_gate_check.pilot_clocked n:*u_fv_gate_check.slope_clocked n:*u_fv_gate_check.ls_clocked n:*u_fv_gate_check.resid_clocked n:*u_fv_gate_check.resid_est_clocked n:*u_fv_gate_check.chan_clocked
select -set unproven n:*u_fv_gate_inv.sequence_idle_outside
gate_inv: chformal -remove @open @unproven
gate_rest: select -set proven t:$check r:FLAVOR=assert %i @open @unproven %u %d
gate_rest: chformal -assert2assume @proven
opt_clean

[files]
gate_inv_cut.il ../../../build/formal_top/gate_inv_cut.il
