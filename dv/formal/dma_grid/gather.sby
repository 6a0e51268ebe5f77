# prove: the lemmas of fv_gather_lemma.sv with the helper invariants of fv_gather.sv,
# unbounded (k-induction, smtbmc with yices)
# cover: outputs and a return to idle under the same assumptions
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
prove: timeout 600
cover: mode cover
cover: depth 40
cover: timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_rtlil gather_cut.il

[files]
gather_cut.il ../../../build/formal_dma_grid/gather_cut.il
