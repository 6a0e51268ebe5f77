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

  // Nets of the netlist that the testbench watches. The glue run splits
  // vectors into one escaped net per bit, and these widths are those of
  // pilot_t and NumUnits in the default configuration.
  pilot_t pilot;
  logic pilot_valid;
  logic pilot_ready;
  logic [NumUnits-1:0] clk_en;

  assign pilot = {
      u_netlist.\pilot[61] , u_netlist.\pilot[60] , u_netlist.\pilot[59] , u_netlist.\pilot[58] ,
      u_netlist.\pilot[57] , u_netlist.\pilot[56] , u_netlist.\pilot[55] , u_netlist.\pilot[54] ,
      u_netlist.\pilot[53] , u_netlist.\pilot[52] , u_netlist.\pilot[51] , u_netlist.\pilot[50] ,
      u_netlist.\pilot[49] , u_netlist.\pilot[48] , u_netlist.\pilot[47] , u_netlist.\pilot[46] ,
      u_netlist.\pilot[45] , u_netlist.\pilot[44] , u_netlist.\pilot[43] , u_netlist.\pilot[42] ,
      u_netlist.\pilot[41] , u_netlist.\pilot[40] , u_netlist.\pilot[39] , u_netlist.\pilot[38] ,
      u_netlist.\pilot[37] , u_netlist.\pilot[36] , u_netlist.\pilot[35] , u_netlist.\pilot[34] ,
      u_netlist.\pilot[33] , u_netlist.\pilot[32] , u_netlist.\pilot[31] , u_netlist.\pilot[30] ,
      u_netlist.\pilot[29] , u_netlist.\pilot[28] , u_netlist.\pilot[27] , u_netlist.\pilot[26] ,
      u_netlist.\pilot[25] , u_netlist.\pilot[24] , u_netlist.\pilot[23] , u_netlist.\pilot[22] ,
      u_netlist.\pilot[21] , u_netlist.\pilot[20] , u_netlist.\pilot[19] , u_netlist.\pilot[18] ,
      u_netlist.\pilot[17] , u_netlist.\pilot[16] , u_netlist.\pilot[15] , u_netlist.\pilot[14] ,
      u_netlist.\pilot[13] , u_netlist.\pilot[12] , u_netlist.\pilot[11] , u_netlist.\pilot[10] ,
      u_netlist.\pilot[9] , u_netlist.\pilot[8] , u_netlist.\pilot[7] , u_netlist.\pilot[6] ,
      u_netlist.\pilot[5] , u_netlist.\pilot[4] , u_netlist.\pilot[3] , u_netlist.\pilot[2] ,
      u_netlist.\pilot[1] , u_netlist.\pilot[0]
  };
  assign pilot_valid = u_netlist.pilot_valid;
  assign pilot_ready = u_netlist.pilot_ready;
  assign clk_en = {
      u_netlist.\clk_en[10] , u_netlist.\clk_en[9] , u_netlist.\clk_en[8] , u_netlist.\clk_en[7] ,
      u_netlist.\clk_en[6] , u_netlist.\clk_en[5] , u_netlist.\clk_en[4] , u_netlist.\clk_en[3] ,
      u_netlist.\clk_en[2] , u_netlist.\clk_en[1] , u_netlist.\clk_en[0]
  };

  // the ckd_dma nets of the held-beat tests, which the netlist does not keep
  if (1) begin : u_dma
    ckd_gate_dma_gather u_gather ();
  end

endmodule
