// ckd_ls alone in the gate configuration, every input free
module fv_ls
  import ckd_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   flush_i,
    input job_t   job_i,
    input logic   grid_valid_i,
    input grid_t  grid_i,
    input logic   pilot_valid_i,
    input pilot_t pilot_i,
    input logic   slope_valid_i,
    input slope_t slope_i,
    input logic   ls_ready_i,
    input logic   resid_ready_i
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

  logic   grid_ready;
  logic   pilot_ready;
  logic   slope_ready;
  logic   ls_valid;
  ls_t    ls;
  logic   resid_valid;
  resid_t resid;
  logic   idle;

  ckd_ls #(
      .Cfg(Cfg)
  ) u_ls (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .job_i        (job_i),
      .grid_valid_i (grid_valid_i),
      .grid_ready_o (grid_ready),
      .grid_i       (grid_i),
      .pilot_valid_i(pilot_valid_i),
      .pilot_ready_o(pilot_ready),
      .pilot_i      (pilot_i),
      .slope_valid_i(slope_valid_i),
      .slope_ready_o(slope_ready),
      .slope_i      (slope_i),
      .ls_valid_o   (ls_valid),
      .ls_ready_i   (ls_ready_i),
      .ls_o         (ls),
      .resid_valid_o(resid_valid),
      .resid_ready_i(resid_ready_i),
      .resid_o      (resid),
      .idle_o       (idle)
  );

  fv_start_in_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  fv_ls_lemma u_lemma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .grid_valid_i   (grid_valid_i),
      .grid_ready_i   (grid_ready),
      .grid_i         (grid_i),
      .pilot_valid_i  (pilot_valid_i),
      .slope_valid_i  (slope_valid_i),
      .slope_ready_i  (slope_ready),
      .ls_valid_i     (ls_valid),
      .ls_ready_i     (ls_ready_i),
      .ls_i           (ls),
      .resid_valid_i  (resid_valid),
      .pipeline_busy_i((|u_ls.valid_q) || u_ls.emit_q),
      .idle_i         (idle)
  );

  // the assumptions admit both outputs and a return to idle after them
  logic output_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    output_seen_q <= rst_ni && (output_seen_q || (ls_valid && ls_ready_i));
    if (rst_ni) begin
      ls_output : cover (ls_valid && ls_ready_i);
      resid_output : cover (resid_valid && resid_ready_i);
      idle_after_output : cover (output_seen_q && idle && !flush_i);
    end
  end

endmodule
