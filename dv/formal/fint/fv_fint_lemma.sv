// the ckd_fint lemmas, asserted by dv/formal/fint and assumed by the top-level gate proof
module fv_fint_lemma
  import ckd_pkg::*;
#(
    parameter bit Assume = 1'b0
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  flush_i,
    input logic  ls_valid_i,
    input logic  ls_ready_i,
    input ls_t   ls_i,
    input logic  resid_valid_i,
    input logic  slope_valid_i,
    input logic  resid_est_valid_i,
    input logic  chan_valid_i,
    input logic  chan_ready_i,
    input chan_t chan_i,
    input logic  idle_i
);

  // idle in the last cycle, with neither input offered
  logic quiet_q = 1'b0;

  always_ff @(posedge clk_i) quiet_q <= rst_ni && idle_i && !ls_valid_i && !resid_valid_i;

  // the last pilot of the second estimation pass in and the last channel estimate out
  logic taken;
  logic end_in_q = 1'b0;
  logic end_out_q = 1'b0;

  assign taken = ls_valid_i && ls_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      end_in_q  <= 1'b0;
      end_out_q <= 1'b0;
    end else begin
      if (taken && (ls_i.pass == PassEst2) && ls_i.last_of_pass) begin
        end_in_q <= 1'b1;
      end
      if (chan_valid_i && chan_ready_i && chan_i.last_of_est) begin
        end_out_q <= 1'b1;
      end
    end
  end

  if (Assume) begin : g_assume
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        fint_quiet_when_idle :
        assume (!idle_i || (!slope_valid_i && !resid_est_valid_i && !chan_valid_i));
        fint_stays_idle : assume (!quiet_q || idle_i);
        fint_end_follows : assume (!end_out_q || end_in_q);
      end
    end
  end else begin : g_assert
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        fint_quiet_when_idle :
        assert (!idle_i || (!slope_valid_i && !resid_est_valid_i && !chan_valid_i));
        fint_stays_idle : assert (!quiet_q || idle_i);
        fint_end_follows : assert (!end_out_q || end_in_q);
      end
    end
  end

endmodule
