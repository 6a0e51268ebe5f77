# the seven estimation streams, with the unit lemmas of fv_gate_lemmas.sv and everything that
# gate_inv proves assumed
# est_chain: grid_est and ls with the invariants of fv_gate_est.sv, unbounded by k-induction
# est_cover: the assumptions of est_chain admit a handshake on grid_est and on ls
# est_lemmas: all seven, unbounded by abc pdr
[tasks]
est_chain
est_cover
est_lemmas

[options]
est_chain: mode prove
est_chain: depth 6
est_chain: timeout 1200
est_cover: mode cover
est_cover: depth 100
est_cover: timeout 1500
est_lemmas: mode prove
est_lemmas: timeout 1200

[engines]
est_chain: smtbmc yices
est_cover: smtbmc yices
est_lemmas: abc pdr

[script]
read_rtlil gate_est_cut.il
select -set chain n:*u_fv_gate_check.grid_est_clocked n:*u_fv_gate_check.ls_clocked
select -set rest n:*u_fv_gate_check.pilot_clocked n:*u_fv_gate_check.slope_clocked n:*u_fv_gate_check.resid_clocked n:*u_fv_gate_check.resid_est_clocked n:*u_fv_gate_check.chan_clocked
select -set est n:*u_fv_gate_est.*
select -set unproven n:*u_fv_gate_inv.sequence_idle_outside
select -set proven t:$check r:FLAVOR=assert %i @chain @rest @est @unproven %u %u %u %d
chformal -remove @unproven
est_chain: chformal -remove @rest
est_cover: chformal -remove @rest
est_lemmas: chformal -remove @est
chformal -assert2assume @proven
opt_clean

[files]
gate_est_cut.il ../../../build/formal_top/gate_est_cut.il
