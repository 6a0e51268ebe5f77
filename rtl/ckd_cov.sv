// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_cov
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic resid_est_valid_i,
    output logic resid_est_ready_o,
    input resid_est_t resid_est_i,
    input logic cov_req_valid_i,
    output logic cov_req_ready_o,
    input cov_req_t cov_req_i,
    output logic cov_rsp_valid_o,
    input logic cov_rsp_ready_i,
    output cov_rsp_t cov_rsp_o,
    output logic idle_o
);

  assign resid_est_ready_o = 1'b1;
  assign cov_req_ready_o = 1'b1;
  assign cov_rsp_valid_o = 1'b0;
  assign cov_rsp_o = '0;
  assign idle_o = 1'b1;

endmodule
