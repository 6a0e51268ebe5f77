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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .job_i             (job_i),
      .ls_valid_i        (ls_valid_i),
      .ls_ready_i        (ls_ready),
      .ls_i              (ls_i),
      .resid_valid_i     (resid_valid_i),
      .slope_valid_i     (slope_valid),
      .slope_ready_i     (slope_ready_i),
      .resid_est_valid_i (resid_est_valid),
      .chan_valid_i      (chan_valid),
      .chan_ready_i      (chan_ready_i),
      .chan_i            (chan),
      .idle_i            (idle),
      .slope_angle_only_i(u_fint.slope_angle_only)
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
