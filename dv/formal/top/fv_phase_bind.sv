bind ckd_top fv_phase_check u_fv_phase_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .gather_valid_i(gather_valid),
    .gather_ready_i(gather_ready),
    .gather_i      (gather),
    .chan_valid_i  (chan_valid),
    .chan_ready_i  (chan_ready),
    .chan_i        (chan)
);
