// the ckd_dmrs lemma, asserted by dv/formal/dmrs_gate and assumed by the top-level gate proof
module fv_dmrs_lemma #(
    parameter bit Assume = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pilot_cmd_valid_i,
    input logic seq_fill_valid_i,
    input logic pilot_valid_i,
    input logic idle_i
);

  // idle in the last cycle, with neither command nor sequence fill offered
  logic quiet_q = 1'b0;

  always_ff @(posedge clk_i) quiet_q <= rst_ni && idle_i && !pilot_cmd_valid_i && !seq_fill_valid_i;

  fv_claim #(
      .Assume(Assume)
  ) dmrs_quiet_when_idle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!idle_i || !pilot_valid_i)
  );

  fv_claim #(
      .Assume(Assume)
  ) dmrs_stays_idle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!quiet_q || idle_i)
  );

endmodule
