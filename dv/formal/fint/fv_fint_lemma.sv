// the ckd_fint lemmas, asserted by dv/formal/fint and assumed by the top-level gate proof; the
// input rules on the job and the pilot order go the other way
module fv_fint_lemma
  import ckd_pkg::*;
#(
    parameter bit Assume = 1'b0
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  flush_i,
    input job_t  job_i,
    input logic  ls_valid_i,
    input logic  ls_ready_i,
    input ls_t   ls_i,
    input logic  resid_valid_i,
    input logic  slope_valid_i,
    input logic  slope_ready_i,
    input logic  resid_est_valid_i,
    input logic  chan_valid_i,
    input logic  chan_ready_i,
    input chan_t chan_i,
    input logic  idle_i
);

  // idle in the last cycle, with neither input offered
  logic quiet_q = 1'b0;

  always_ff @(posedge clk_i) quiet_q <= rst_ni && idle_i && !ls_valid_i && !resid_valid_i;

  // the last pilot of the second estimation pass in and the last channel estimate out, pilots
  // taken after the last one, the last pilot of the first pass and the slope
  logic taken;
  logic end_in_q = 1'b0;
  logic late_q = 1'b0;
  logic end_out_q = 1'b0;
  logic pass1_end_q = 1'b0;
  logic slope_out_q = 1'b0;

  assign taken = ls_valid_i && ls_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      end_in_q    <= 1'b0;
      late_q      <= 1'b0;
      end_out_q   <= 1'b0;
      pass1_end_q <= 1'b0;
      slope_out_q <= 1'b0;
    end else begin
      if (taken && (ls_i.pass == PassEst2) && ls_i.last_of_pass) begin
        end_in_q <= 1'b1;
      end
      if (taken && end_in_q) begin
        late_q <= 1'b1;
      end
      if (chan_valid_i && chan_ready_i && chan_i.last_of_est) begin
        end_out_q <= 1'b1;
      end
      if (taken && (ls_i.pass == PassEst1) && ls_i.last_of_pass) begin
        pass1_end_q <= 1'b1;
      end
      if (slope_valid_i && slope_ready_i) begin
        slope_out_q <= 1'b1;
      end
    end
  end

  // index of the next pilot of the open position, zero between positions
  logic [PilotIndexWidth-1:0] next_index_q = '0;

  // job fields that the unit copies, held from a cycle in which it is busy, is offered an input
  // or has a position open to the next; the filter coefficients are left out, because the bank
  // is copied while the job runs and steers no control
  typedef struct packed {
    prb_t prb_start;
    prb_t prb_count;
    logic dmrs_type2;
    logic double_symbol;
    logic [MaxLayers-1:0] layer_enable;
    logic [MaxAntennas-1:0] antenna_enable;
    logic [MaxLayers-1:0][2:0] delta;
  } fint_job_t;

  fint_job_t job;
  fint_job_t job_past_q;
  logic job_used_q = 1'b0;

  always_comb begin
    job.prb_start = job_i.prb_start;
    job.prb_count = job_i.prb_count;
    job.dmrs_type2 = job_i.dmrs_type2;
    job.double_symbol = job_i.double_symbol;
    job.layer_enable = job_i.layer_enable;
    job.antenna_enable = job_i.antenna_enable;
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      job.delta[l] = job_i.layer[l].delta;
    end
  end

  always_ff @(posedge clk_i) begin
    job_past_q <= job;
    job_used_q <= rst_ni && (!idle_i || ls_valid_i || resid_valid_i || (next_index_q != '0));
  end

  fv_claim #(
      .Assume(!Assume)
  ) fint_job_held (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!job_used_q || (job == job_past_q))
  );

  // pilots of an estimation pass, in index order and of one pass per position, the position
  // ending at its last pilot, and no pilot of the first pass after its last one
  pass_e position_pass_q;
  logic [PilotIndexWidth-1:0] pilots;

  assign pilots = (PilotIndexWidth'(job_i.prb_count) << 1)
      + (job_i.dmrs_type2 ? '0 : PilotIndexWidth'(job_i.prb_count));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      next_index_q <= '0;
    end else if (taken) begin
      next_index_q <= ls_i.last ? '0 : next_index_q + 1'b1;
    end
    if (taken && (next_index_q == '0)) begin
      position_pass_q <= ls_i.pass;
    end
  end

  fv_claim #(
      .Assume(!Assume)
  ) fint_pilots_in_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!taken || (((ls_i.pass == PassEst1) || (ls_i.pass == PassEst2)) &&
          (ls_i.index == next_index_q) && (ls_i.first == (next_index_q == '0)) &&
          (ls_i.last == (next_index_q + 1'b1 == pilots)) && (!ls_i.last_of_pass || ls_i.last) &&
          ((next_index_q == '0) || (ls_i.pass == position_pass_q)) &&
          !(pass1_end_q && (ls_i.pass == PassEst1))))
  );

  fv_claim #(
      .Assume(Assume)
  ) fint_quiet_when_idle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!idle_i || (!slope_valid_i && !resid_est_valid_i && !chan_valid_i))
  );

  fv_claim #(
      .Assume(Assume)
  ) fint_stays_idle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!quiet_q || idle_i)
  );

  fv_claim #(
      .Assume(Assume)
  ) fint_end_follows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!end_out_q || end_in_q)
  );

  fv_claim #(
      .Assume(Assume)
  ) fint_est_ends (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!(end_out_q && !late_q) || !chan_valid_i)
  );

  fv_claim #(
      .Assume(Assume)
  ) fint_slope_once (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .holds_i(!slope_out_q || !slope_valid_i)
  );

endmodule
