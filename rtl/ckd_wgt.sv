// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_wgt
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic chan_rsp_valid_i,
    output logic chan_rsp_ready_o,
    input chan_rsp_t chan_rsp_i,
    input logic cov_rsp_valid_i,
    output logic cov_rsp_ready_o,
    input cov_rsp_t cov_rsp_i,
    output logic chan_req_valid_o,
    input logic chan_req_ready_i,
    output chan_req_t chan_req_o,
    output logic cov_req_valid_o,
    input logic cov_req_ready_i,
    output cov_req_t cov_req_o,
    output logic weights_valid_o,
    input logic weights_ready_i,
    output weights_t weights_o,
    input logic [1:0] bank_busy_i,
    output logic idle_o
);

  assign chan_rsp_ready_o = 1'b1;
  assign cov_rsp_ready_o = 1'b1;
  assign chan_req_valid_o = 1'b0;
  assign chan_req_o = '0;
  assign cov_req_valid_o = 1'b0;
  assign cov_req_o = '0;
  assign weights_valid_o = 1'b0;
  assign weights_o = '0;
  assign idle_o = 1'b1;

endmodule
