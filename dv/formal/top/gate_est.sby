# the estimation streams, with the unit lemmas of fv_gate_lemmas.sv and everything that
# gate_inv proves assumed
# est_chain: grid_est and ls with the invariants of fv_gate_est.sv and the job rule of ckd_fint,
#   unbounded by k-induction
# est_chan: chan as well, with fint_est_ends assumed, whose unit proof rests on the pilot order
#   rule that no proof discharges yet
# cover_<stream>: the assumptions of est_chain admit a handshake on the stream (bmc3 on its
#   witness, which fails exactly at the handshake)
# est_lemmas: the seven with the lemmas only, unbounded by abc pdr
[tasks]
est_chain
est_chan
cover_grid_est cover
cover_ls cover
est_lemmas

[options]
est_chain: mode prove
est_chain: depth 6
est_chain: timeout 1200
est_chan: mode prove
est_chan: depth 6
est_chan: timeout 1200
cover: mode bmc
cover: depth 130
cover: timeout 3000
est_lemmas: mode prove
est_lemmas: timeout 1200

[engines]
est_chain: smtbmc yices
est_chan: smtbmc yices
cover: abc bmc3
est_lemmas: abc pdr

[script]
read_rtlil gate_est_cut.il
select -set chain n:*u_fv_gate_check.grid_est_clocked n:*u_fv_gate_check.ls_clocked
select -set chan n:*u_fv_gate_check.chan_clocked
select -set rest n:*u_fv_gate_check.pilot_clocked n:*u_fv_gate_check.slope_clocked n:*u_fv_gate_check.resid_clocked n:*u_fv_gate_check.resid_est_clocked
select -set witness n:*u_fv_gate_est.*_witness
select -set est n:*u_fv_gate_est.* @witness %d
select -set rules n:*u_fv_fint_lemma.fint_job_held.*
select -set open_rule n:*u_fv_fint_lemma.fint_pilots_in_order.*
select -set open_lemma n:*u_fv_fint_lemma.fint_est_ends.*
select -set unproven n:*u_fv_gate_inv.sequence_idle_outside
select -set proven t:$check r:FLAVOR=assert %i @chain @chan @rest @est @witness @rules @open_rule @unproven %u %u %u %u %u %u %u %d
chformal -remove @unproven @open_rule
est_chain: chformal -remove @chan @rest @witness @open_lemma
est_chan: chformal -remove @rest @witness
cover: chformal -remove @chain @chan @rest @est @rules @open_lemma
cover_grid_est: chformal -remove @witness n:*u_fv_gate_est.grid_est_witness %d
cover_ls: chformal -remove @witness n:*u_fv_gate_est.ls_witness %d
est_lemmas: chformal -remove @est @witness @rules @open_lemma
chformal -assert2assume @proven
opt_clean

[files]
gate_est_cut.il ../../../build/formal_top/gate_est_cut.il
