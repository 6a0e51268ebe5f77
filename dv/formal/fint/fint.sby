# prove: the lemmas of fv_fint_lemma.sv but fint_est_ends and fint_slope_once, unbounded (abc pdr
#   on the conjunction), with every input free
# ends: fint_est_ends with the ends invariants of fv_fint.sv, unbounded (k-induction), with the
#   lemmas of prove and the input rules on the job and the pilot order assumed
# slope: fint_slope_once with the slope invariants, likewise
# cover: outputs and a return to idle under the same assumptions
[tasks]
prove
ends
slope
cover

[options]
prove: mode prove
prove: timeout 600
ends: mode prove
ends: depth 6
ends: timeout 1800
slope: mode prove
slope: depth 6
slope: timeout 1800
cover: mode cover
cover: depth 40
cover: timeout 900

[engines]
prove: abc orpos; pdr
ends: smtbmc yices
slope: smtbmc yices
cover: smtbmc yices

[script]
read_rtlil fint_cut.il
select -set ends n:*u_lemma.fint_est_ends.* n:*ends_*
select -set slope n:*u_lemma.fint_slope_once.* n:*slope_token_* n:*slope_scale_in_solve
select -set rules n:*u_lemma.fint_job_held.* n:*u_lemma.fint_pilots_in_order.*
prove: chformal -remove @ends @slope @rules
ends: chformal -remove @slope
ends: chformal -assert2assume t:$check r:FLAVOR=assert %i @ends %d
slope: chformal -remove @ends
slope: chformal -assert2assume t:$check r:FLAVOR=assert %i @slope %d
opt_clean

[files]
fint_cut.il ../../../build/formal_fint/fint_cut.il
