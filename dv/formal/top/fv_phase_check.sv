// pass 2 of a one-PRB job ends within Bound cycles of its first gather
module fv_phase_check
  import ckd_pkg::*;
#(
    parameter int unsigned Bound = 112,
    parameter int unsigned StartBy = 380
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        gather_valid_i,
    input logic        gather_ready_i,
    input gather_cmd_t gather_i,
    input logic        chan_valid_i,
    input logic        chan_ready_i,
    input chan_t       chan_i
);
  localparam int unsigned CountWidth = $clog2(Bound + 1);
  localparam int unsigned AgeWidth = $clog2(StartBy + 1);

  logic pass1_gather;
  logic pass2_start;
  logic est_done;
  assign pass1_gather = gather_valid_i && gather_ready_i && (gather_i.pass == PassEst1);
  assign pass2_start = gather_valid_i && gather_ready_i && (gather_i.pass == PassEst2);
  assign est_done = chan_valid_i && chan_ready_i && chan_i.last_of_est;

  // cycles since reset, held at StartBy
  logic [AgeWidth-1:0] age_q;
  logic pass1_seen_q;
  logic started_q;
  logic done_q;
  logic [CountWidth-1:0] count_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q        <= '0;
      pass1_seen_q <= 1'b0;
      started_q    <= 1'b0;
      done_q       <= 1'b0;
      count_q      <= '0;
    end else begin
      if (age_q != AgeWidth'(StartBy)) begin
        age_q <= age_q + 1'b1;
      end
      if (pass1_gather) begin
        pass1_seen_q <= 1'b1;
      end
      if (pass2_start && !started_q) begin
        started_q <= 1'b1;
        count_q   <= CountWidth'(1);
      end else if (started_q && count_q != CountWidth'(Bound)) begin
        count_q <= count_q + 1'b1;
      end
      if (started_q && est_done) begin
        done_q <= 1'b1;
      end
    end
  end

  // The start is bounded too, so that a run to StartBy + Bound covers every trace. A job that
  // fails validation runs no gather at all, so only a job that has started pass 1 must start
  // pass 2.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      pass2_started :
      assert (started_q || pass2_start || !pass1_seen_q || age_q != AgeWidth'(StartBy));
      pass2_in_bound : assert (!started_q || count_q != CountWidth'(Bound) || done_q || est_done);
    end
  end
endmodule
