module ckd_top
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type axi_req_t = ckd_pkg::axi_req_t,
    parameter type axi_rsp_t = ckd_pkg::axi_rsp_t,
    parameter type lite_req_t = ckd_pkg::lite_req_t,
    parameter type lite_rsp_t = ckd_pkg::lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,

    output logic irq_o
);

  logic rst_n;

  ckd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // clock gates, one per unit but ckd_cmd
  logic [NumUnits-1:0] clk_en;
  logic [NumUnits-1:0] unit_clk;
  logic [NumUnits-1:0] unit_idle;

  assign unit_clk[UnitCmd] = clk_i;

  // every gate is open while the block is in reset, so that each unit sees reset with a
  // running clock and leaves it from a known state
  for (genvar unit = 1; unit < NumUnits; unit++) begin : g_gate
    ckd_clk_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (clk_en[unit] || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (unit_clk[unit])
    );
  end

  // job broadcast
  job_t job;
  logic flush;
  logic dma_abort;
  dma_status_t dma_status;

  // cmd and dma
  gather_cmd_t gather;
  logic gather_valid;
  logic gather_ready;

  gather_cmd_t pilot_cmd;
  logic pilot_cmd_valid;
  logic pilot_cmd_ready;

  desc_req_t desc_req;
  logic desc_req_valid;
  logic desc_req_ready;

  desc_beat_t desc_beat;
  logic desc_beat_valid;
  logic desc_beat_ready;

  record_req_t record;
  logic record_valid;
  logic record_ready;

  // front end
  grid_t grid_est;
  logic grid_est_valid;
  logic grid_est_ready;

  grid_t grid_data;
  logic grid_data_valid;
  logic grid_data_ready;

  seq_fill_t seq_fill;
  logic seq_fill_valid;
  logic seq_fill_ready;
  ptrs_ref_t ptrs_ref;
  logic ptrs_ref_valid;
  logic ptrs_ref_ready;

  pilot_t pilot;
  logic pilot_valid;
  logic pilot_ready;

  ls_t ls;
  logic ls_valid;
  logic ls_ready;

  slope_t slope;
  logic slope_valid;
  logic slope_ready;

  resid_t resid;
  logic resid_valid;
  logic resid_ready;

  // estimation and weights
  resid_est_t resid_est;
  logic resid_est_valid;
  logic resid_est_ready;

  chan_t chan;
  logic chan_valid;
  logic chan_ready;

  cov_req_t cov_req;
  logic cov_req_valid;
  logic cov_req_ready;

  cov_rsp_t cov_rsp;
  logic cov_rsp_valid;
  logic cov_rsp_ready;

  chan_req_t chan_req;
  logic chan_req_valid;
  logic chan_req_ready;

  chan_rsp_t chan_rsp;
  logic chan_rsp_valid;
  logic chan_rsp_ready;

  weights_t weights;
  logic weights_valid;
  logic weights_ready;
  logic [1:0] bank_busy;

  // detection
  eq_t eq_llr;
  logic eq_llr_valid;
  logic eq_llr_ready;

  eq_t eq_tdec;
  logic eq_tdec_valid;
  logic eq_tdec_ready;

  eq_t tdec_llr;
  logic tdec_llr_valid;
  logic tdec_llr_ready;

  llr_t llr;
  logic llr_valid;
  logic llr_ready;

  report_t report;
  logic report_valid;
  logic report_ready;

  // phase ends seen by the gate control
  logic est_done;
  logic solve_done;

  assign est_done   = chan_valid && chan_ready && chan.last_of_est;
  assign solve_done = weights_valid && weights_ready && weights.header && weights.last;

  ckd_cmd #(
      .Cfg(Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .lite_req_i       (lite_req_i),
      .lite_rsp_o       (lite_rsp_o),
      .irq_o            (irq_o),
      .job_o            (job),
      .flush_o          (flush),
      .dma_abort_o      (dma_abort),
      .dma_status_i     (dma_status),
      .gather_valid_o   (gather_valid),
      .gather_ready_i   (gather_ready),
      .gather_o         (gather),
      .pilot_cmd_valid_o(pilot_cmd_valid),
      .pilot_cmd_ready_i(pilot_cmd_ready),
      .pilot_cmd_o      (pilot_cmd),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_ready_o(desc_beat_ready),
      .desc_beat_i      (desc_beat),
      .record_valid_o   (record_valid),
      .record_ready_i   (record_ready),
      .record_o         (record),
      .report_valid_i   (report_valid),
      .report_ready_o   (report_ready),
      .report_i         (report),
      .est_done_i       (est_done),
      .solve_done_i     (solve_done),
      .unit_idle_i      (unit_idle),
      .clk_en_o         (clk_en)
  );

  assign unit_idle[UnitCmd] = 1'b0;

  // the response readies follow the gate, so a response is never taken by a stopped clock
  axi_req_t dma_axi_req;

  always_comb begin
    axi_req_o = dma_axi_req;
    axi_req_o.r_ready = dma_axi_req.r_ready && clk_en[UnitDma];
    axi_req_o.b_ready = dma_axi_req.b_ready && clk_en[UnitDma];
  end

  ckd_dma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i            (unit_clk[UnitDma]),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .abort_i          (dma_abort),
      .job_i            (job),
      .axi_req_o        (dma_axi_req),
      .axi_rsp_i        (axi_rsp_i),
      .status_o         (dma_status),
      .desc_req_valid_i (desc_req_valid),
      .desc_req_ready_o (desc_req_ready),
      .desc_req_i       (desc_req),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready),
      .desc_beat_o      (desc_beat),
      .record_valid_i   (record_valid),
      .record_ready_o   (record_ready),
      .record_i         (record),
      .gather_valid_i   (gather_valid),
      .gather_ready_o   (gather_ready),
      .gather_i         (gather),
      .grid_est_valid_o (grid_est_valid),
      .grid_est_ready_i (grid_est_ready),
      .grid_est_o       (grid_est),
      .grid_data_valid_o(grid_data_valid),
      .grid_data_ready_i(grid_data_ready),
      .grid_data_o      (grid_data),
      .seq_fill_valid_o (seq_fill_valid),
      .seq_fill_ready_i (seq_fill_ready),
      .seq_fill_o       (seq_fill),
      .llr_valid_i      (llr_valid),
      .llr_ready_o      (llr_ready),
      .llr_i            (llr),
      .idle_o           (unit_idle[UnitDma])
  );

  ckd_dmrs #(
      .Cfg(Cfg)
  ) u_dmrs (
      .clk_i            (unit_clk[UnitDmrs]),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .job_i            (job),
      .pilot_cmd_valid_i(pilot_cmd_valid),
      .pilot_cmd_ready_o(pilot_cmd_ready),
      .pilot_cmd_i      (pilot_cmd),
      .seq_fill_valid_i (seq_fill_valid),
      .seq_fill_ready_o (seq_fill_ready),
      .seq_fill_i       (seq_fill),
      .pilot_valid_o    (pilot_valid),
      .pilot_ready_i    (pilot_ready),
      .pilot_o          (pilot),
      .ptrs_ref_valid_o (ptrs_ref_valid),
      .ptrs_ref_ready_i (ptrs_ref_ready),
      .ptrs_ref_o       (ptrs_ref),
      .idle_o           (unit_idle[UnitDmrs])
  );

  ckd_ls #(
      .Cfg(Cfg)
  ) u_ls (
      .clk_i        (unit_clk[UnitLs]),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .job_i        (job),
      .grid_valid_i (grid_est_valid),
      .grid_ready_o (grid_est_ready),
      .grid_i       (grid_est),
      .pilot_valid_i(pilot_valid),
      .pilot_ready_o(pilot_ready),
      .pilot_i      (pilot),
      .slope_valid_i(slope_valid),
      .slope_ready_o(slope_ready),
      .slope_i      (slope),
      .ls_valid_o   (ls_valid),
      .ls_ready_i   (ls_ready),
      .ls_o         (ls),
      .resid_valid_o(resid_valid),
      .resid_ready_i(resid_ready),
      .resid_o      (resid),
      .idle_o       (unit_idle[UnitLs])
  );

  ckd_fint #(
      .Cfg(Cfg)
  ) u_fint (
      .clk_i            (unit_clk[UnitFint]),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .job_i            (job),
      .ls_valid_i       (ls_valid),
      .ls_ready_o       (ls_ready),
      .ls_i             (ls),
      .resid_valid_i    (resid_valid),
      .resid_ready_o    (resid_ready),
      .resid_i          (resid),
      .slope_valid_o    (slope_valid),
      .slope_ready_i    (slope_ready),
      .slope_o          (slope),
      .resid_est_valid_o(resid_est_valid),
      .resid_est_ready_i(resid_est_ready),
      .resid_est_o      (resid_est),
      .chan_valid_o     (chan_valid),
      .chan_ready_i     (chan_ready),
      .chan_o           (chan),
      .idle_o           (unit_idle[UnitFint])
  );

  ckd_tint #(
      .Cfg(Cfg)
  ) u_tint (
      .clk_i           (unit_clk[UnitTint]),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .chan_valid_i    (chan_valid),
      .chan_ready_o    (chan_ready),
      .chan_i          (chan),
      .chan_req_valid_i(chan_req_valid),
      .chan_req_ready_o(chan_req_ready),
      .chan_req_i      (chan_req),
      .chan_rsp_valid_o(chan_rsp_valid),
      .chan_rsp_ready_i(chan_rsp_ready),
      .chan_rsp_o      (chan_rsp),
      .idle_o          (unit_idle[UnitTint])
  );

  ckd_cov #(
      .Cfg(Cfg)
  ) u_cov (
      .clk_i            (unit_clk[UnitCov]),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .job_i            (job),
      .resid_est_valid_i(resid_est_valid),
      .resid_est_ready_o(resid_est_ready),
      .resid_est_i      (resid_est),
      .cov_req_valid_i  (cov_req_valid),
      .cov_req_ready_o  (cov_req_ready),
      .cov_req_i        (cov_req),
      .cov_rsp_valid_o  (cov_rsp_valid),
      .cov_rsp_ready_i  (cov_rsp_ready),
      .cov_rsp_o        (cov_rsp),
      .idle_o           (unit_idle[UnitCov])
  );

  ckd_wgt #(
      .Cfg(Cfg)
  ) u_wgt (
      .clk_i           (unit_clk[UnitWgt]),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .job_i           (job),
      .chan_req_valid_o(chan_req_valid),
      .chan_req_ready_i(chan_req_ready),
      .chan_req_o      (chan_req),
      .chan_rsp_valid_i(chan_rsp_valid),
      .chan_rsp_ready_o(chan_rsp_ready),
      .chan_rsp_i      (chan_rsp),
      .cov_req_valid_o (cov_req_valid),
      .cov_req_ready_i (cov_req_ready),
      .cov_req_o       (cov_req),
      .cov_rsp_valid_i (cov_rsp_valid),
      .cov_rsp_ready_o (cov_rsp_ready),
      .cov_rsp_i       (cov_rsp),
      .weights_valid_o (weights_valid),
      .weights_ready_i (weights_ready),
      .weights_o       (weights),
      .bank_busy_i     (bank_busy),
      .idle_o          (unit_idle[UnitWgt])
  );

  ckd_eq #(
      .Cfg(Cfg)
  ) u_eq (
      .clk_i          (unit_clk[UnitEq]),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .job_i          (job),
      .grid_valid_i   (grid_data_valid),
      .grid_ready_o   (grid_data_ready),
      .grid_i         (grid_data),
      .weights_valid_i(weights_valid),
      .weights_ready_o(weights_ready),
      .weights_i      (weights),
      .bank_busy_o    (bank_busy),
      .ptrs_ref_valid_i(ptrs_ref_valid),
      .ptrs_ref_ready_o(ptrs_ref_ready),
      .ptrs_ref_i      (ptrs_ref),
      .llr_valid_o    (eq_llr_valid),
      .llr_ready_i    (eq_llr_ready),
      .llr_o          (eq_llr),
      .tdec_valid_o   (eq_tdec_valid),
      .tdec_ready_i   (eq_tdec_ready),
      .tdec_o         (eq_tdec),
      .idle_o         (unit_idle[UnitEq])
  );

  ckd_tdec #(
      .Cfg(Cfg)
  ) u_tdec (
      .clk_i      (unit_clk[UnitTdec]),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .job_i      (job),
      .eq_valid_i (eq_tdec_valid),
      .eq_ready_o (eq_tdec_ready),
      .eq_i       (eq_tdec),
      .out_valid_o(tdec_llr_valid),
      .out_ready_i(tdec_llr_ready),
      .out_o      (tdec_llr),
      .idle_o     (unit_idle[UnitTdec])
  );

  ckd_llr #(
      .Cfg(Cfg)
  ) u_llr (
      .clk_i         (unit_clk[UnitLlr]),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .job_i         (job),
      .eq_valid_i    (eq_llr_valid),
      .eq_ready_o    (eq_llr_ready),
      .eq_i          (eq_llr),
      .tdec_valid_i  (tdec_llr_valid),
      .tdec_ready_o  (tdec_llr_ready),
      .tdec_i        (tdec_llr),
      .llr_valid_o   (llr_valid),
      .llr_ready_i   (llr_ready),
      .llr_o         (llr),
      .report_valid_o(report_valid),
      .report_ready_i(report_ready),
      .report_o      (report),
      .idle_o        (unit_idle[UnitLlr])
  );

`ifndef SYNTHESIS
  // a stream may be valid only while its consumer is clocked
  `define CKD_ASSERT_CLOCKED(valid, unit) \
    assert property (@(posedge clk_i) disable iff (!rst_n) (valid) |-> clk_en[unit]) \
    else $error("%m: %s valid while %s is gated", `"valid`", `"unit`");

  `CKD_ASSERT_CLOCKED(gather_valid, UnitDma)
  `CKD_ASSERT_CLOCKED(desc_req_valid, UnitDma)
  `CKD_ASSERT_CLOCKED(record_valid, UnitDma)
  `CKD_ASSERT_CLOCKED(pilot_cmd_valid, UnitDmrs)
  `CKD_ASSERT_CLOCKED(seq_fill_valid, UnitDmrs)
  `CKD_ASSERT_CLOCKED(grid_est_valid, UnitLs)
  `CKD_ASSERT_CLOCKED(pilot_valid, UnitLs)
  `CKD_ASSERT_CLOCKED(slope_valid, UnitLs)
  `CKD_ASSERT_CLOCKED(ls_valid, UnitFint)
  `CKD_ASSERT_CLOCKED(resid_valid, UnitFint)
  `CKD_ASSERT_CLOCKED(resid_est_valid, UnitCov)
  `CKD_ASSERT_CLOCKED(chan_valid, UnitTint)
  `CKD_ASSERT_CLOCKED(chan_req_valid, UnitTint)
  `CKD_ASSERT_CLOCKED(chan_rsp_valid, UnitWgt)
  `CKD_ASSERT_CLOCKED(cov_req_valid, UnitCov)
  `CKD_ASSERT_CLOCKED(cov_rsp_valid, UnitWgt)
  `CKD_ASSERT_CLOCKED(weights_valid, UnitEq)
  `CKD_ASSERT_CLOCKED(grid_data_valid, UnitEq)
  `CKD_ASSERT_CLOCKED(ptrs_ref_valid, UnitEq)
  `CKD_ASSERT_CLOCKED(eq_llr_valid, UnitLlr)
  `CKD_ASSERT_CLOCKED(eq_tdec_valid, UnitTdec)
  `CKD_ASSERT_CLOCKED(tdec_llr_valid, UnitLlr)
  `CKD_ASSERT_CLOCKED(llr_valid, UnitDma)

  `undef CKD_ASSERT_CLOCKED
`endif

endmodule
