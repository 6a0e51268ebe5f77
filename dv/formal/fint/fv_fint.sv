// ckd_fint alone in the gate configuration, every input free
module fv_fint
  import ckd_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   flush_i,
    input job_t   job_i,
    input logic   ls_valid_i,
    input ls_t    ls_i,
    input logic   resid_valid_i,
    input resid_t resid_i,
    input logic   slope_ready_i,
    input logic   resid_est_ready_i,
    input logic   chan_ready_i
);

  localparam cfg_t Cfg = '{
      NumAntennas: 1,
      NumLayers: 1,
      MaxPrbs: 2,
      AddrWidth: AxiAddrWidth,
      IdWidth: AxiIdWidth,
      QueueDepth: 2,
      MaxReads: 2,
      MaxWrites: 2
  };

  logic       ls_ready;
  logic       resid_ready;
  logic       slope_valid;
  slope_t     slope;
  logic       resid_est_valid;
  resid_est_t resid_est;
  logic       chan_valid;
  chan_t      chan;
  logic       idle;

  ckd_fint #(
      .Cfg(Cfg)
  ) u_fint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .job_i            (job_i),
      .ls_valid_i       (ls_valid_i),
      .ls_ready_o       (ls_ready),
      .ls_i             (ls_i),
      .resid_valid_i    (resid_valid_i),
      .resid_ready_o    (resid_ready),
      .resid_i          (resid_i),
      .slope_valid_o    (slope_valid),
      .slope_ready_i    (slope_ready_i),
      .slope_o          (slope),
      .resid_est_valid_o(resid_est_valid),
      .resid_est_ready_i(resid_est_ready_i),
      .resid_est_o      (resid_est),
      .chan_valid_o     (chan_valid),
      .chan_ready_i     (chan_ready_i),
      .chan_o           (chan),
      .idle_o           (idle)
  );

  fv_start_in_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  fv_fint_lemma u_lemma (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .job_i            (job_i),
      .ls_valid_i       (ls_valid_i),
      .ls_ready_i       (ls_ready),
      .ls_i             (ls_i),
      .resid_valid_i    (resid_valid_i),
      .slope_valid_i    (slope_valid),
      .slope_ready_i    (slope_ready_i),
      .resid_est_valid_i(resid_est_valid),
      .chan_valid_i     (chan_valid),
      .chan_ready_i     (chan_ready_i),
      .chan_i           (chan),
      .idle_i           (idle)
  );

  // Invariants that make fint_slope_once and fint_est_ends inductive. The slope and ends tasks
  // prove them with their lemma, and the prove task leaves them out.

  // the end of pass 1 as one token, from the LS head to the slope handshake
  logic [6:0] slope_token;

  assign slope_token = {
    u_fint.ls_head_valid && (u_fint.ls_head.pass != PassEst2) && u_fint.ls_head.last_of_pass,
    u_fint.issuing_q && !u_fint.info_q.pass2 && u_fint.info_q.end_of_pass1,
    u_fint.u_slope.end_term_q,
    u_fint.u_slope.end_sum_q,
    u_fint.u_slope.solving_q,
    u_fint.u_slope.slope_valid_q,
    u_lemma.slope_out_q
  };

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      slope_token_single : assert ((slope_token & (slope_token - 1'b1)) == '0);
      slope_token_after_end : assert ((slope_token == '0) || u_lemma.pass1_end_q);
      slope_scale_in_solve : assert (!u_fint.u_slope.scale_valid_q || u_fint.u_slope.solving_q);
    end
  end

  // position counters
  // The waiting pilot is the next one to push and the zero pushes follow the last one. Once
  // pass 2 has opened a column, the PRB and third counters follow the push index, with one
  // channel column in three for type 1 and in two for type 2.
  localparam int unsigned CountWidth = PilotIndexWidth + 2;

  logic run_q = 1'b0;
  logic [PilotIndexWidth-1:0] prbs;
  logic [CountWidth-1:0] column;
  logic [CountWidth-1:0] next_prb_twice;
  logic [CountWidth-1:0] next_prb_thrice;
  logic live;
  logic column_index;
  logic column_region;

  always_ff @(posedge clk_i) run_q <= rst_ni;

  assign prbs = PilotIndexWidth'(prb_t'(u_fint.last_prb_q + 1'b1));
  assign column = CountWidth'(u_fint.push_index_q) - CountWidth'(4);
  // shifts and adds, because the cut frees every multiplier
  assign next_prb_twice = CountWidth'(u_fint.next_prb_q) << 1;
  assign next_prb_thrice = next_prb_twice + CountWidth'(u_fint.next_prb_q);
  assign column_index = u_fint.push_index_q >= PilotIndexWidth'(4);
  // from the second pilot of a position to its last zero push, which the job rule covers
  assign live = (u_fint.zero_left_q != '0) ||
      (u_fint.ls_head_valid ? !u_fint.ls_head.first : (u_lemma.next_index_q != '0));
  assign column_region = u_fint.info_q.pass2 && column_index && live;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ends_pilot_count :
      assert (!run_q || (u_fint.pilots_q == ((prbs << 1) + (u_fint.type2_q ? '0 : prbs))));
      ends_job_copied :
      assert (!run_q ||
          ((u_fint.type2_q == u_lemma.job_past_q.dmrs_type2) &&
          (u_fint.last_prb_q == u_lemma.job_past_q.prb_count - 1'b1)));
      ends_live_used : assert (!live || u_lemma.job_used_q);
      ends_head_flags :
      assert (!u_fint.ls_head_valid ||
          ((u_fint.ls_head.first == (u_fint.ls_head.index == '0)) &&
          (u_fint.ls_head.last == (u_fint.ls_head.index + 1'b1 == u_fint.pilots_q)) &&
          (!u_fint.ls_head.last_of_pass || u_fint.ls_head.last) &&
          ((u_fint.ls_head.pass == PassEst1) || (u_fint.ls_head.pass == PassEst2))));
      ends_head_index :
      assert (!u_fint.ls_head_valid ||
          ((u_fint.ls_head.first || (u_fint.ls_head.index == u_fint.push_index_q)) &&
          (u_lemma.next_index_q == (u_fint.ls_head.last ? '0 : u_fint.ls_head.index + 1'b1))));
      ends_open_index :
      assert (u_fint.ls_head_valid || (u_lemma.next_index_q == '0) ||
          (u_fint.push_index_q == u_lemma.next_index_q));
      ends_zero_index :
      assert ((u_fint.zero_left_q == '0) ||
          ((u_fint.push_index_q == u_fint.pilots_q + 2'd3 - u_fint.zero_left_q) &&
          (u_fint.ls_head_valid ? u_fint.ls_head.first : (u_lemma.next_index_q == '0))));
      ends_head_pass :
      assert (!u_fint.ls_head_valid || (u_lemma.position_pass_q == u_fint.ls_head.pass));
      ends_zero_pass : assert ((u_fint.zero_left_q == '0) || !column_index || u_fint.info_q.pass2);
      ends_column_pass :
      assert (!column_index ||
          (u_fint.ls_head_valid ? (u_fint.ls_head.first ||
          (u_fint.info_q.pass2 == (u_fint.ls_head.pass == PassEst2))) :
          ((u_fint.zero_left_q != '0) || (u_lemma.next_index_q == '0) ||
          (u_fint.info_q.pass2 == (u_lemma.position_pass_q == PassEst2)))));
      ends_third_range : assert (u_fint.third_q != 2'd3);
      ends_type1_columns :
      assert (!column_region || u_fint.type2_q ||
          (column + ((u_fint.third_q != '0) ? CountWidth'(3) : '0) ==
          next_prb_thrice + CountWidth'(u_fint.third_q)));
      ends_type2_columns :
      assert (!column_region || !u_fint.type2_q ||
          (column + CountWidth'(column[0]) == next_prb_twice));
    end
  end

  // end of the estimation
  // The last pilot of pass 2 waits in the LS head, its zero pushes follow, and the column
  // marked last_of_est moves down the filter pipeline to the channel handshake. Until a later
  // pilot is taken, no channel column is younger than it and the pushes left open none.
  logic head_end;
  logic zero_end;
  logic end_open;
  logic pushes_quiet;
  // issue, product, first and second tree stage
  logic [3:0] chan_stage;
  // the same and the output register
  logic [4:0] end_stage;

  assign head_end = u_fint.ls_head_valid && (u_fint.ls_head.pass == PassEst2) &&
      u_fint.ls_head.last_of_pass;
  assign zero_end = (u_fint.zero_left_q != '0) && u_fint.zero_last_of_pass_q;
  assign end_open = u_lemma.end_in_q && !u_lemma.late_q;

  assign chan_stage = {
    u_fint.tree_valid_q[1] && u_fint.tree_info_q[1].chan,
    u_fint.tree_valid_q[0] && u_fint.tree_info_q[0].chan,
    u_fint.product_valid_q && u_fint.product_info_q.chan,
    u_fint.issuing_q && u_fint.info_q.pass2 && u_fint.info_q.chan
  };
  assign end_stage = {
    u_fint.chan_valid_q && u_fint.chan_last_of_est_q,
    u_fint.tree_valid_q[1] && u_fint.tree_info_q[1].last_of_est,
    u_fint.tree_valid_q[0] && u_fint.tree_info_q[0].last_of_est,
    u_fint.product_valid_q && u_fint.product_info_q.last_of_est,
    u_fint.issuing_q && u_fint.info_q.pass2 && u_fint.info_q.last_of_est
  };

  // the zero pushes left open no channel column
  assign pushes_quiet = !u_fint.ls_head_valid && ((u_fint.zero_left_q == '0) ||
      (!u_fint.type2_q && (u_fint.third_q == 2'd1) && ((u_fint.zero_left_q == 2'd1) ||
      ((u_fint.zero_left_q == 2'd2) && (u_fint.push_index_q != PilotIndexWidth'(3))))) ||
      (!u_fint.type2_q && (u_fint.third_q == 2'd2) && (u_fint.zero_left_q == 2'd1)));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ends_token_after_end :
      assert (!(head_end || zero_end || (end_stage != '0)) || u_lemma.end_in_q);
      ends_head_alone : assert (!end_open || !u_fint.ls_head_valid || head_end);
      ends_head_before_zero : assert (!(end_open && head_end && zero_end));
      // one antenna in this configuration, so every column is issued in one cycle
      ends_one_antenna :
      assert ((u_fint.antenna_q == '0) && (u_fint.first_antenna_q == '0) &&
          (u_fint.last_antenna_q == '0));
      ends_zero_of_end :
      assert (!(end_open && !head_end && (u_fint.zero_left_q != '0)) || u_fint.zero_last_of_pass_q);
      ends_stage_single : assert (!end_open || ((end_stage & (end_stage - 1'b1)) == '0));
      ends_issue_last : assert (!(end_open && end_stage[0]) || pushes_quiet);
      ends_product_last :
      assert (!(end_open && end_stage[1]) || (pushes_quiet && (chan_stage[0] == 1'b0)));
      ends_tree_first_last :
      assert (!(end_open && end_stage[2]) || (pushes_quiet && (chan_stage[1:0] == '0)));
      ends_tree_second_last :
      assert (!(end_open && end_stage[3]) || (pushes_quiet && (chan_stage[2:0] == '0)));
      ends_output_last :
      assert (!(end_open && end_stage[4]) || (pushes_quiet && (chan_stage == '0)));
      ends_after_output :
      assert (!(end_open && u_lemma.end_out_q) ||
          (pushes_quiet && (chan_stage == '0) && (end_stage == '0)));
    end
  end

  // the assumptions admit every output and a return to idle after a channel estimate
  logic output_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    output_seen_q <= rst_ni && (output_seen_q || (chan_valid && chan_ready_i));
    if (rst_ni) begin
      slope_output : cover (slope_valid && slope_ready_i);
      resid_est_output : cover (resid_est_valid && resid_est_ready_i);
      chan_output : cover (chan_valid && chan_ready_i);
      idle_after_output : cover (output_seen_q && idle && !flush_i);
    end
  end

endmodule
