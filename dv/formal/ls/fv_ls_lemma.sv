// the ckd_ls lemmas, asserted by dv/formal/ls and assumed by the top-level gate proof
module fv_ls_lemma
  import ckd_pkg::*;
#(
    parameter bit Assume = 1'b0
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  flush_i,
    input logic  grid_valid_i,
    input logic  grid_ready_i,
    input grid_t grid_i,
    input logic  pilot_valid_i,
    input logic  slope_valid_i,
    input logic  slope_ready_i,
    input logic  ls_valid_i,
    input logic  ls_ready_i,
    input ls_t   ls_i,
    input logic  resid_valid_i,
    input logic  pipeline_busy_i,
    input logic  idle_i
);

  // idle in the last cycle, with no grid and pilot pair offered
  logic quiet_q = 1'b0;

  always_ff @(posedge clk_i) quiet_q <= rst_ni && idle_i && !(grid_valid_i && pilot_valid_i);

  // the last entry of the second estimation pass in and out, entries after it, and the slope
  logic taken;
  logic end_in_q = 1'b0;
  logic late_q = 1'b0;
  logic end_out_q = 1'b0;
  logic slope_in_q = 1'b0;

  assign taken = grid_valid_i && grid_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      end_in_q   <= 1'b0;
      late_q     <= 1'b0;
      end_out_q  <= 1'b0;
      slope_in_q <= 1'b0;
    end else begin
      if (taken && (grid_i.pass == PassEst2) && grid_i.last_of_pass) begin
        end_in_q <= 1'b1;
      end
      if (taken && end_in_q) begin
        late_q <= 1'b1;
      end
      if (ls_valid_i && ls_ready_i && (ls_i.pass == PassEst2) && ls_i.last_of_pass) begin
        end_out_q <= 1'b1;
      end
      if (slope_valid_i && slope_ready_i) begin
        slope_in_q <= 1'b1;
      end
    end
  end

  fv_claim #(
      .Assume(Assume)
  ) ls_quiet_when_idle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!idle_i || (!ls_valid_i && !resid_valid_i))
  );

  fv_claim #(
      .Assume(Assume)
  ) ls_stays_idle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!quiet_q || idle_i)
  );

  fv_claim #(
      .Assume(Assume)
  ) ls_end_follows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!end_out_q || end_in_q)
  );

  fv_claim #(
      .Assume(Assume)
  ) ls_est_ends (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!(end_out_q && !late_q) || (!ls_valid_i && !pipeline_busy_i))
  );

  fv_claim #(
      .Assume(Assume)
  ) ls_slope_before_end (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!end_in_q || slope_in_q)
  );

endmodule
