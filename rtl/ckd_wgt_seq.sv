module ckd_wgt_seq
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter type chan_req_t = ckd_pkg::chan_req_t,
    parameter type cov_req_t = ckd_pkg::cov_req_t,
    parameter int unsigned Credits = 4
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    // only the fields of this stage are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t      job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      chan_req_valid_o,
    input  logic      chan_req_ready_i,
    output chan_req_t chan_req_o,
    output logic      cov_req_valid_o,
    input  logic      cov_req_ready_i,
    output cov_req_t  cov_req_o,
    output logic      tag_valid_o,
    output tag_t      tag_o,
    input  logic      release_i,
    output logic      idle_o
);

  typedef enum logic [1:0] {
    SeqWait,
    SeqRun,
    SeqDone
  } seq_state_e;

  seq_state_e state_q;
  logic [MaxPositions-1:0] segment_mask;
  logic [MaxPositions-1:0] remaining_q;
  position_t position_q;
  prb_t prb_q;
  logic bank_q;
  logic chan_pending_q;
  logic cov_pending_q;
  logic issue;
  logic [$clog2(Credits+1)-1:0] credits_q;
  logic last_prb;
  logic last_segment;
  logic [MaxPositions-1:0] remaining_next;
  position_t position_next;
  tag_t tag;

  // positions that are the segment of a data symbol
  always_comb begin
    segment_mask = '0;
    for (int unsigned l = 0; l < SymbolsPerSlot; l++) begin
      if (job_i.symbol_map[l].data) begin
        segment_mask[job_i.symbol_map[l].position] = 1'b1;
      end
    end
  end

  // lowest remaining position
  function automatic position_t lowest(logic [MaxPositions-1:0] mask);
    for (int unsigned p = 0; p < MaxPositions; p++) begin
      if (mask[p]) begin
        return position_t'(p);
      end
    end
    return '0;
  endfunction

  assign last_prb = (prb_q == job_i.prb_count - 1'b1);
  assign remaining_next = remaining_q & ~(MaxPositions'(1) << position_q);
  assign last_segment = (remaining_next == '0);
  assign position_next = lowest(remaining_next);

  // one request pair per solve, with its tag queued for the matrix build
  assign issue = (state_q == SeqRun) && !chan_pending_q && !cov_pending_q && (credits_q != '0);

  // solves requested and not yet taken by the matrix build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= ($clog2(Credits + 1))'(Credits);
    end else if (flush_i) begin
      credits_q <= ($clog2(Credits + 1))'(Credits);
    end else if (issue && !release_i) begin
      credits_q <= credits_q - 1'b1;
    end else if (release_i && !issue) begin
      credits_q <= credits_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqWait;
      remaining_q <= '0;
      position_q <= '0;
      prb_q <= '0;
      bank_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= SeqWait;
      remaining_q <= '0;
      position_q <= '0;
      prb_q <= '0;
      bank_q <= 1'b0;
    end else if (state_q == SeqWait) begin
      // The first clocked edge after a flush starts the run. ckd_cmd opens the gate only in
      // the weight window of a job and asserts that the unit stays idle before it.
      state_q <= (segment_mask == '0) ? SeqDone : SeqRun;
      remaining_q <= segment_mask;
      position_q <= lowest(segment_mask);
      prb_q <= '0;
      bank_q <= 1'b0;
    end else if (issue) begin
      if (!last_prb) begin
        prb_q <= prb_q + 1'b1;
      end else begin
        prb_q <= '0;
        remaining_q <= remaining_next;
        position_q <= position_next;
        bank_q <= !bank_q;
        if (last_segment) begin
          state_q <= SeqDone;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_pending_q <= 1'b0;
      cov_pending_q  <= 1'b0;
    end else if (flush_i) begin
      chan_pending_q <= 1'b0;
      cov_pending_q  <= 1'b0;
    end else if (issue) begin
      chan_pending_q <= 1'b1;
      cov_pending_q  <= 1'b1;
    end else begin
      if (chan_req_ready_i) begin
        chan_pending_q <= 1'b0;
      end
      if (cov_req_ready_i) begin
        cov_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      chan_req_o.segment <= position_q;
      chan_req_o.prb <= prb_q;
      chan_req_o.first <= (prb_q == '0);
      cov_req_o.group <= prb_q >> job_i.cov_group_log2;
    end
  end

  assign chan_req_valid_o = chan_pending_q;
  assign cov_req_valid_o = cov_pending_q;

  assign tag.bank = bank_q;
  assign tag.prb = prb_q;
  assign tag.position = position_q;
  assign tag.first = (prb_q == '0);
  assign tag.last_prb = last_prb;
  assign tag.last_segment = last_segment;
  assign tag_o = tag;
  assign tag_valid_o = issue;

  assign idle_o = (state_q != SeqRun) && !chan_pending_q && !cov_pending_q;

`ifndef SYNTHESIS
  chan_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    chan_req_valid_o && !chan_req_ready_i |=> chan_req_valid_o && $stable(
      chan_req_o
  ))
  else $error("ckd_wgt_seq: channel request changed before it was taken");

  cov_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    cov_req_valid_o && !cov_req_ready_i |=> cov_req_valid_o && $stable(
      cov_req_o
  ))
  else $error("ckd_wgt_seq: covariance request changed before it was taken");

  credits_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    release_i |-> credits_q < ($clog2(
      Credits + 1
  ))'(Credits) || issue)
  else $error("ckd_wgt_seq: release without an outstanding solve");

  prb_in_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    issue |-> prb_q < job_i.prb_count)
  else $error("ckd_wgt_seq: request past the allocation");
`endif

endmodule
