// invariants that tie the unit lemmas of fv_gate_lemmas.sv to the phase flags of ckd_cmd_seq
module fv_gate_est
  import ckd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // sequencer phases
  localparam logic [3:0] SeqLoad = 4'd1;
  localparam logic [3:0] SeqDecode = 4'd2;

  logic run_window;
  logic est_over;

  assign run_window = u_cmd.u_seq.run_window;
  assign est_over   = run_window && !u_cmd.u_seq.flush_window && u_cmd.u_seq.est_done_q;

  // the last estimation command, offered and taken; a job without data symbols ends with it
  logic end_offered;
  logic est_offered;
  logic estimation_issued;

  assign estimation_issued = (u_cmd.u_seq.gather_pass_q == PassData) || u_cmd.u_seq.gather_done_q;

  assign end_offered = u_cmd.u_seq.gather_valid_q &&
      (u_cmd.u_seq.gather_q.pass == PassEst2) && u_cmd.u_seq.gather_q.last_of_pass;
  assign est_offered = u_cmd.u_seq.gather_valid_q &&
      (u_cmd.u_seq.gather_q.pass inside {PassEst1, PassEst2});

  // decoder stages in flight
  logic [6:0] decode_stages;

  assign decode_stages = {
    u_cmd.u_seq.decode_valid_q,
    u_cmd.u_decode.valid_s1,
    u_cmd.u_decode.valid_s2,
    u_cmd.u_decode.valid_s3,
    u_cmd.u_decode.valid_s4,
    u_cmd.u_decode.valid_s5,
    u_cmd.u_decode.valid_s6
  };

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // the sequencer offers no estimation command after the last one
      end_command_last : assert (!end_offered || estimation_issued);
      end_taken_in_run : assert (!u_fv_gather_lemma.end_in_q || run_window);
      no_command_after_end :
      assert (!u_fv_gather_lemma.end_in_q || (estimation_issued && !est_offered));
      no_gather_after_end : assert (!u_fv_gather_lemma.late_q);
      no_grid_after_end : assert (!u_fv_ls_lemma.late_q);

      // one handshake moves the last entry from one unit to the next
      end_gather_to_ls : assert (u_fv_ls_lemma.end_in_q == u_fv_gather_lemma.end_out_q);
      end_ls_to_fint : assert (u_fv_fint_lemma.end_in_q == u_fv_ls_lemma.end_out_q);

      // est_done_q is set by the last channel estimate
      est_done_after_end : assert (!est_over || u_fv_fint_lemma.end_out_q);

      // ckd_ls and ckd_fint see the same slope handshake
      slope_seen_by_both : assert (u_fv_ls_lemma.slope_in_q == u_fv_fint_lemma.slope_out_q);

      // ckd_fint takes no pilot after the last one
      no_ls_after_end : assert (!u_fv_fint_lemma.late_q);

      // every run ends in a flush, so no position of ckd_fint is open outside one
      fint_position_in_run : assert (run_window || (u_fv_fint_lemma.next_index_q == '0));

      // the solves end after estimation
      solve_after_est : assert (!(run_window && u_cmd.u_seq.solve_done_q) || u_cmd.u_seq.est_done_q);

      // the decoder answers once per load, so the job is held from the decode to the next load
      decode_single : assert ((decode_stages & (decode_stages - 1'b1)) == '0);
      decode_start_in_load : assert (!u_cmd.u_seq.decode_valid_q || (u_cmd.u_seq.state_q == SeqLoad));
      decode_in_decode :
      assert ((decode_stages[5:0] == '0) || (u_cmd.u_seq.state_q == SeqDecode));
    end
  end

  // handshakes that the assumptions must admit; each witness fails exactly when its handshake
  // happens, so a bmc3 counterexample is the trace that a cover would give
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      grid_est_witness : assert (!(u_dma.grid_est_valid_o && u_dma.grid_est_ready_i));
      ls_witness : assert (!(u_ls.ls_valid_o && u_ls.ls_ready_i));
      pilot_witness : assert (!(u_dmrs.pilot_valid_o && u_dmrs.pilot_ready_i));
      slope_witness : assert (!(u_fint.slope_valid_o && u_fint.slope_ready_i));
      resid_witness : assert (!(u_ls.resid_valid_o && u_ls.resid_ready_i));
      resid_est_witness : assert (!(u_fint.resid_est_valid_o && u_fint.resid_est_ready_i));
      chan_witness : assert (!(u_fint.chan_valid_o && u_fint.chan_ready_i));
    end
  end

endmodule
