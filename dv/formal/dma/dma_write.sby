# prove: response accounting and the 4 KB rule, unbounded (abc pdr)
# order: the above and w ordering, bounded to the depth below
# once: llr write-once with the address invariants that make it inductive, unbounded
# (k-induction, depth 2)
[tasks]
prove
order
once
cover

[options]
prove: mode prove
order: mode bmc
order: depth 14
once: mode prove
once: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
order: smtbmc yices
once: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS ckd_pkg.sv ckd_fifo.sv ckd_ram_1r1w.sv ckd_round_robin.sv ckd_dma_write.sv fv_dma_write.sv --top fv_dma_write
order: read_slang -D SYNTHESIS -D FV_ORDER ckd_pkg.sv ckd_fifo.sv ckd_ram_1r1w.sv ckd_round_robin.sv ckd_dma_write.sv fv_dma_write.sv --top fv_dma_write
once: read_slang -D SYNTHESIS -D FV_ONCE ckd_pkg.sv ckd_fifo.sv ckd_ram_1r1w.sv ckd_round_robin.sv ckd_dma_write.sv fv_dma_write.sv --top fv_dma_write
cover: read_slang -D SYNTHESIS -D FV_ORDER -D FV_ONCE ckd_pkg.sv ckd_fifo.sv ckd_ram_1r1w.sv ckd_round_robin.sv ckd_dma_write.sv fv_dma_write.sv --top fv_dma_write
prep -top fv_dma_write
flatten
memory_map
opt -full
splitcells
opt_clean -purge

[files]
../../../rtl/ckd_pkg.sv
../../../rtl/ckd_fifo.sv
../../../rtl/ckd_ram_1r1w.sv
../../../rtl/ckd_round_robin.sv
../../../rtl/ckd_dma_write.sv
fv_dma_write.sv
