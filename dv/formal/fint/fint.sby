# prove: the lemmas of fv_fint_lemma.sv but fint_est_ends, unbounded (abc pdr on the conjunction),
#   with every input free
# ends: fint_est_ends, unbounded (abc pdr), with the lemmas of prove and the input rules on the
#   job and the pilot order assumed
# cover: outputs and a return to idle under the same assumptions
[tasks]
prove
ends
cover

[options]
prove: mode prove
prove: timeout 600
ends: mode prove
ends: timeout 1800
cover: mode cover
cover: depth 40
cover: timeout 900

[engines]
prove: abc orpos; pdr
ends: abc pdr
cover: smtbmc yices

[script]
read_rtlil fint_cut.il
select -set ends n:*u_lemma.fint_est_ends.*
select -set rules n:*u_lemma.fint_job_held.* n:*u_lemma.fint_pilots_in_order.*
prove: chformal -remove @ends @rules
ends: chformal -assert2assume t:$check r:FLAVOR=assert %i @ends %d
opt_clean

[files]
fint_cut.il ../../../build/formal_fint/fint_cut.il
