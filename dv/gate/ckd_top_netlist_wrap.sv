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

  ckd_top_netlist u_netlist (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axi_req_o (axi_req_o),
      .axi_rsp_i (axi_rsp_i),
      .lite_req_i(lite_req_i),
      .lite_rsp_o(lite_rsp_o),
      .irq_o     (irq_o)
  );

  // stream nets of the joined netlist that the testbench watches
  pilot_t pilot;
  logic pilot_valid;
  logic pilot_ready;
  logic [NumUnits-1:0] clk_en;

  assign pilot = u_netlist.pilot;
  assign pilot_valid = u_netlist.pilot_valid;
  assign pilot_ready = u_netlist.pilot_ready;
  assign clk_en = u_netlist.clk_en;

endmodule
