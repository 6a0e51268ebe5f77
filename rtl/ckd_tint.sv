// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_tint
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic chan_valid_i,
    output logic chan_ready_o,
    input chan_t chan_i,
    input logic chan_req_valid_i,
    output logic chan_req_ready_o,
    input chan_req_t chan_req_i,
    output logic chan_rsp_valid_o,
    input logic chan_rsp_ready_i,
    output chan_rsp_t chan_rsp_o,
    output logic idle_o
);

  assign chan_ready_o = 1'b1;
  assign chan_req_ready_o = 1'b1;
  assign chan_rsp_valid_o = 1'b0;
  assign chan_rsp_o = '0;
  assign idle_o = 1'b1;

endmodule
