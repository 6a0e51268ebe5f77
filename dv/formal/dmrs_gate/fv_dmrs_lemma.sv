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

  if (Assume) begin : g_assume
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        dmrs_quiet_when_idle : assume (!idle_i || !pilot_valid_i);
        dmrs_stays_idle : assume (!quiet_q || idle_i);
      end
    end
  end else begin : g_assert
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        dmrs_quiet_when_idle : assert (!idle_i || !pilot_valid_i);
        dmrs_stays_idle : assert (!quiet_q || idle_i);
      end
    end
  end

endmodule
