ckd_lzc.sv
ckd_ram_sp.sv
ckd_ram_1r1w.sv
ckd_fifo.sv
ckd_skid.sv
ckd_clk_gate.sv
ckd_rst_sync.sv
ckd_cmul.sv
ckd_sincos.sv
ckd_cordic.sv
ckd_recip.sv
ckd_round_robin.sv
