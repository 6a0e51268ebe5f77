# prove: response accounting per id, unbounded (abc pdr)
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS ckd_pkg.sv ckd_fifo.sv ckd_dma_read.sv fv_dma_read.sv --top fv_dma_read
prep -top fv_dma_read
flatten
memory_map
opt -full
splitcells
opt_clean -purge

[files]
../../../rtl/ckd_pkg.sv
../../../rtl/ckd_fifo.sv
../../../rtl/ckd_dma_read.sv
fv_dma_read.sv
