# the estimation streams, with the unit lemmas of fv_gate_lemmas.sv and everything that
# gate_inv proves assumed
# est_chain: grid_est and ls with the invariants of fv_gate_est.sv and the job rule of ckd_fint,
#   unbounded by k-induction
# est_order: chan and slope as well, with fint_est_ends and fint_slope_once assumed, whose unit
#   proofs rest on the pilot order rule of ckd_fint that no proof discharges yet
# cover_<stream>: the assumptions of est_chain (of est_order for slope and chan) admit a
#   handshake on the stream (bmc3 on its witness, which fails exactly at the handshake)
# est_lemmas: the seven with the lemmas only, unbounded by abc pdr
[tasks]
est_chain
est_order
cover_grid_est cover
cover_ls cover
cover_slope cover
cover_chan cover
est_lemmas

[options]
est_chain: mode prove
est_chain: depth 6
est_chain: timeout 1200
est_order: mode prove
est_order: depth 6
est_order: timeout 1200
cover: mode bmc
cover_grid_est: depth 130
cover_ls: depth 130
cover_grid_est: timeout 3000
cover_ls: timeout 3000
cover_slope: timeout 1200
cover_chan: timeout 1800
cover_slope: depth 400
cover_chan: depth 400
est_lemmas: mode prove
est_lemmas: timeout 1200

[engines]
est_chain: smtbmc yices
est_order: smtbmc yices
cover: abc bmc3
est_lemmas: abc pdr

[script]
read_rtlil gate_est_cut.il
select -set chain n:*u_fv_gate_check.grid_est_clocked n:*u_fv_gate_check.ls_clocked
select -set order n:*u_fv_gate_check.chan_clocked n:*u_fv_gate_check.slope_clocked
select -set rest n:*u_fv_gate_check.pilot_clocked n:*u_fv_gate_check.resid_clocked n:*u_fv_gate_check.resid_est_clocked
select -set witness n:*u_fv_gate_est.*_witness
select -set est n:*u_fv_gate_est.* @witness %d
select -set rules n:*u_fv_fint_lemma.fint_job_held.*
select -set open_rule n:*u_fv_fint_lemma.fint_pilots_in_order.*
select -set open_lemma n:*u_fv_fint_lemma.fint_est_ends.* n:*u_fv_fint_lemma.fint_slope_once.*
select -set unproven n:*u_fv_gate_inv.sequence_idle_outside
select -set proven t:$check r:FLAVOR=assert %i @chain @order @rest @est @witness @rules @open_rule @unproven %u %u %u %u %u %u %u %d
chformal -remove @unproven @open_rule
est_chain: chformal -remove @order @rest @witness @open_lemma
est_order: chformal -remove @rest @witness
cover: chformal -remove @chain @order @rest @est @rules
cover_grid_est: chformal -remove @open_lemma
cover_ls: chformal -remove @open_lemma
cover_grid_est: chformal -remove @witness n:*u_fv_gate_est.grid_est_witness %d
cover_ls: chformal -remove @witness n:*u_fv_gate_est.ls_witness %d
cover_slope: chformal -remove @witness n:*u_fv_gate_est.slope_witness %d
cover_chan: chformal -remove @witness n:*u_fv_gate_est.chan_witness %d
est_lemmas: chformal -remove @est @witness @rules @open_lemma
chformal -assert2assume @proven
opt_clean

[files]
gate_est_cut.il ../../../build/formal_top/gate_est_cut.il
