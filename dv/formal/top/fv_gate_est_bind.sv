bind ckd_top fv_gate_est u_fv_gate_est (
    .clk_i (clk_i),
    .rst_ni(rst_n)
);
