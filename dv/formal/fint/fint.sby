# prove: the lemmas of fv_fint_lemma.sv but fint_est_ends and fint_slope_once, unbounded (abc pdr
#   on the conjunction), with every input free
# ends: fint_est_ends, unbounded (abc pdr), with the lemmas of prove and the input rules on the
#   job and the pilot order assumed
# slope: fint_slope_once, likewise
# ends_bmc, slope_bmc: the same two, bounded to depth 40 (smtbmc with yices)
# cover: outputs and a return to idle under the same assumptions
[tasks]
prove
ends
slope
ends_bmc
slope_bmc
cover

[options]
prove: mode prove
prove: timeout 600
ends: mode prove
ends: timeout 1800
slope: mode prove
slope: timeout 1800
ends_bmc: mode bmc
ends_bmc: depth 40
ends_bmc: timeout 1800
slope_bmc: mode bmc
slope_bmc: depth 40
slope_bmc: timeout 1800
cover: mode cover
cover: depth 40
cover: timeout 900

[engines]
prove: abc orpos; pdr
ends: abc pdr
slope: abc pdr
ends_bmc: smtbmc yices
slope_bmc: smtbmc yices
cover: smtbmc yices

[script]
read_rtlil fint_cut.il
select -set ends n:*u_lemma.fint_est_ends.*
select -set slope n:*u_lemma.fint_slope_once.*
select -set rules n:*u_lemma.fint_job_held.* n:*u_lemma.fint_pilots_in_order.*
prove: chformal -remove @ends @slope @rules
ends: chformal -remove @slope
ends: chformal -assert2assume t:$check r:FLAVOR=assert %i @ends %d
slope: chformal -remove @ends
slope: chformal -assert2assume t:$check r:FLAVOR=assert %i @slope %d
ends_bmc: chformal -remove @slope
ends_bmc: chformal -assert2assume t:$check r:FLAVOR=assert %i @ends %d
slope_bmc: chformal -remove @ends
slope_bmc: chformal -assert2assume t:$check r:FLAVOR=assert %i @slope %d
opt_clean

[files]
fint_cut.il ../../../build/formal_fint/fint_cut.il
