// ckd_fint alone in the gate configuration, every input free
module fv_fint
  import ckd_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   flush_i,
    input job_t   job_i,
    input logic   ls_valid_i,
    input ls_t    ls_i,
    input logic   resid_valid_i,
    input resid_t resid_i,
    input logic   slope_ready_i,
    input logic   resid_est_ready_i,
    input logic   chan_ready_i
);

  localparam cfg_t Cfg = '{
      NumAntennas: 1,
      NumLayers: 1,
      MaxPrbs: 2,
      AddrWidth: AxiAddrWidth,
      IdWidth: AxiIdWidth,
      QueueDepth: 2,
      MaxReads: 2,
      MaxWrites: 2
  };

  logic       ls_ready;
  logic       resid_ready;
  logic       slope_valid;
  slope_t     slope;
  logic       resid_est_valid;
  resid_est_t resid_est;
  logic       chan_valid;
  chan_t      chan;
  logic       idle;

  ckd_fint #(
      .Cfg(Cfg)
  ) u_fint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .job_i            (job_i),
      .ls_valid_i       (ls_valid_i),
      .ls_ready_o       (ls_ready),
      .ls_i             (ls_i),
      .resid_valid_i    (resid_valid_i),
      .resid_ready_o    (resid_ready),
      .resid_i          (resid_i),
      .slope_valid_o    (slope_valid),
      .slope_ready_i    (slope_ready_i),
      .slope_o          (slope),
      .resid_est_valid_o(resid_est_valid),
      .resid_est_ready_i(resid_est_ready_i),
      .resid_est_o      (resid_est),
      .chan_valid_o     (chan_valid),
      .chan_ready_i     (chan_ready_i),
      .chan_o           (chan),
      .idle_o           (idle)
  );

  fv_start_in_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  fv_fint_lemma u_lemma (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .job_i            (job_i),
      .ls_valid_i       (ls_valid_i),
      .ls_ready_i       (ls_ready),
      .ls_i             (ls_i),
      .resid_valid_i    (resid_valid_i),
      .slope_valid_i    (slope_valid),
      .slope_ready_i    (slope_ready_i),
      .resid_est_valid_i(resid_est_valid),
      .chan_valid_i     (chan_valid),
      .chan_ready_i     (chan_ready_i),
      .chan_i           (chan),
      .idle_i           (idle),
      .angle_only_i     (!u_fint.ls_head_valid && !u_fint.issuing_q && (u_fint.zero_left_q == '0) &&
          !u_fint.product_valid_q && (u_fint.tree_valid_q == '0) && u_fint.ramp_idle && !u_fint.chan_valid_q &&
          u_fint.resid_idle && !u_fint.u_slope.term_valid_q && !u_fint.u_slope.sum_valid_q &&
          !u_fint.u_slope.end_sum_q && !u_fint.u_slope.reading_q && !u_fint.u_slope.norm1_valid_q &&
          !u_fint.u_slope.norm2_valid_q && !u_fint.u_slope.solving_q && !u_fint.u_slope.scale_valid_q &&
          !u_fint.u_slope.slope_valid_q)
  );

  // the assumptions admit every output and a return to idle after a channel estimate
  logic output_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    output_seen_q <= rst_ni && (output_seen_q || (chan_valid && chan_ready_i));
    if (rst_ni) begin
      slope_output : cover (slope_valid && slope_ready_i);
      resid_est_output : cover (resid_est_valid && resid_est_ready_i);
      chan_output : cover (chan_valid && chan_ready_i);
      idle_after_output : cover (output_seen_q && idle && !flush_i);
    end
  end

endmodule
