// unit lemmas assumed by the gate_est proof; each is the lemma that its unit proof asserts
// (dv/formal/ls, dv/formal/fint, dv/formal/dmrs_gate, dv/formal/dma_grid), and each input rule
// that a unit proof assumes is asserted here
bind ckd_top fv_ls_lemma #(
    .Assume(1'b1)
) u_fv_ls_lemma (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .flush_i        (u_ls.flush_i),
    .grid_valid_i   (grid_est_valid),
    .grid_ready_i   (grid_est_ready),
    .grid_i         (grid_est),
    .pilot_valid_i  (pilot_valid),
    .slope_valid_i  (slope_valid),
    .slope_ready_i  (slope_ready),
    .ls_valid_i     (ls_valid),
    .ls_ready_i     (ls_ready),
    .ls_i           (ls),
    .resid_valid_i  (resid_valid),
    .pipeline_busy_i((|u_ls.valid_q) || u_ls.emit_q),
    .idle_i         (unit_idle[UnitLs])
);
bind ckd_top fv_fint_lemma #(
    .Assume(1'b1)
) u_fv_fint_lemma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .flush_i          (u_fint.flush_i),
    .job_i            (job),
    .ls_valid_i       (ls_valid),
    .ls_ready_i       (ls_ready),
    .ls_i             (ls),
    .resid_valid_i    (resid_valid),
    .slope_valid_i    (slope_valid),
    .slope_ready_i    (slope_ready),
    .resid_est_valid_i(resid_est_valid),
    .chan_valid_i     (chan_valid),
    .chan_ready_i     (chan_ready),
    .chan_i           (chan),
    .idle_i           (unit_idle[UnitFint])
);
bind ckd_top fv_dmrs_lemma #(
    .Assume(1'b1)
) u_fv_dmrs_lemma (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .pilot_cmd_valid_i(pilot_cmd_valid),
    .seq_fill_valid_i (seq_fill_valid),
    .pilot_valid_i    (pilot_valid || ptrs_ref_valid),
    .idle_i           (unit_idle[UnitDmrs])
);
bind ckd_top fv_gather_lemma #(
    .Assume(1'b1)
) u_fv_gather_lemma (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .flush_i       (u_dma.u_gather.flush_i),
    .abort_i       (u_dma.u_gather.abort_i),
    .gather_valid_i(u_dma.u_gather.gather_valid_i),
    .gather_ready_i(u_dma.u_gather.gather_ready_o),
    .gather_i      (u_dma.u_gather.gather_i),
    .beat_valid_i  (u_dma.u_gather.beat_valid_i),
    .grid_valid_i  (u_dma.u_gather.grid_valid_o),
    .grid_ready_i  (u_dma.u_gather.grid_ready_i),
    .grid_i        (u_dma.u_gather.grid_o),
    .idle_i        (u_dma.u_gather.idle_o)
);
