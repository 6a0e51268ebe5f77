# prove: the lemmas of fv_dmrs_lemma.sv, unbounded (abc pdr on the conjunction)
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
read_rtlil dmrs_cut.il

[files]
dmrs_cut.il ../../../build/formal_dmrs_gate/dmrs_cut.il
