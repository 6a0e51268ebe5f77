module ckd_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latch;

  // latch open while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latch;
`endif

`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk_i) !$isunknown({en_i, test_en_i}))
  else $error("ckd_clk_gate: enable is unknown");
`endif

endmodule
