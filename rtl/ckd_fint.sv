// not built: this unit accepts every input and produces nothing, so a job that
// needs it never completes
module ckd_fint
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic ls_valid_i,
    output logic ls_ready_o,
    input ls_t ls_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    input resid_t resid_i,
    output logic slope_valid_o,
    input logic slope_ready_i,
    output slope_t slope_o,
    output logic resid_est_valid_o,
    input logic resid_est_ready_i,
    output resid_est_t resid_est_o,
    output logic chan_valid_o,
    input logic chan_ready_i,
    output chan_t chan_o,
    output logic idle_o
);

  assign ls_ready_o = 1'b1;
  assign resid_ready_o = 1'b1;
  assign slope_valid_o = 1'b0;
  assign slope_o = '0;
  assign resid_est_valid_o = 1'b0;
  assign resid_est_o = '0;
  assign chan_valid_o = 1'b0;
  assign chan_o = '0;
  assign idle_o = 1'b1;

endmodule
