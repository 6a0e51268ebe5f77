# prove: the lemmas of fv_fint_lemma.sv, unbounded (abc pdr on the conjunction)
# cover: outputs and a return to idle under the same assumptions
[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 600
cover: mode cover
cover: depth 40
cover: timeout 900

[engines]
prove: abc orpos; pdr
cover: smtbmc yices

[script]
read_rtlil fint_cut.il

[files]
fint_cut.il ../../../build/formal_fint/fint_cut.il
