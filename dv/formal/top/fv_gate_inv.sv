// invariants that make the gate assertions inductive, read through hierarchical references
module fv_gate_inv
  import ckd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumUnits-1:0] unit_idle_i
);

  // sequencer phases
  localparam logic [3:0] SeqLoad = 4'd1;

  logic run_window;
  logic est_done;
  logic solve_done;

  assign run_window = u_cmd.u_seq.run_window;
  assign est_done   = u_cmd.u_seq.est_done_q;
  assign solve_done = u_cmd.u_seq.solve_done_q;

  // entries held in the ring of the segment fifo
  localparam int unsigned SegmentEntries = 15;

  logic [SegmentEntries-1:0] segment_data_stored;
  logic [SegmentEntries-1:0] segment_ptrs_stored;

  for (genvar entry = 0; entry < SegmentEntries; entry++) begin : g_segment
    logic [4:0] offset;

    assign offset = (entry >= u_dma.u_gather.u_segments.g_flop.read_pointer_q) ?
        5'(entry - u_dma.u_gather.u_segments.g_flop.read_pointer_q) :
        5'(entry + SegmentEntries - u_dma.u_gather.u_segments.g_flop.read_pointer_q);
    assign segment_data_stored[entry] = (offset < u_dma.u_gather.u_segments.g_flop.stored_q) &&
        (u_dma.u_gather.u_segments.g_flop.storage_q[entry].info.pass == PassData);
    assign segment_ptrs_stored[entry] = (offset < u_dma.u_gather.u_segments.g_flop.stored_q) &&
        (u_dma.u_gather.u_segments.g_flop.storage_q[entry].info.pass == PassPtrs);
  end

  // gather pipeline of ckd_dma
  logic gather_empty;
  logic gather_data_held;

  assign gather_empty = !u_dma.u_gather.a_valid_q && !u_dma.u_gather.b_valid_q &&
      !u_dma.u_gather.c_valid_q && !u_dma.u_gather.d_valid_q && !u_dma.u_gather.e_valid_q &&
      (u_dma.u_gather.segment_count == '0) && !u_dma.u_gather.out_valid_q;

  assign gather_data_held =
      (u_dma.u_gather.a_valid_q && (u_dma.u_gather.a_cmd_q.pass == PassData)) ||
      (u_dma.u_gather.b_valid_q && (u_dma.u_gather.b_cmd_q.pass == PassData)) ||
      (u_dma.u_gather.c_valid_q && (u_dma.u_gather.c_cmd_q.pass == PassData)) ||
      (u_dma.u_gather.d_valid_q && (u_dma.u_gather.d_info_q.pass == PassData)) ||
      (u_dma.u_gather.e_valid_q && (u_dma.u_gather.e_info_q.pass == PassData)) ||
      (u_dma.u_gather.segment_valid && (u_dma.u_gather.segment_out.info.pass == PassData)) ||
      (segment_data_stored != '0) ||
      (u_dma.u_gather.out_valid_q && (u_dma.u_gather.out_q.pass == PassData));

  // ckd_dma_gather never takes a PassPtrs command, so no stage holds one
  logic gather_ptrs_held;

  assign gather_ptrs_held =
      (u_dma.u_gather.a_valid_q && (u_dma.u_gather.a_cmd_q.pass == PassPtrs)) ||
      (u_dma.u_gather.b_valid_q && (u_dma.u_gather.b_cmd_q.pass == PassPtrs)) ||
      (u_dma.u_gather.c_valid_q && (u_dma.u_gather.c_cmd_q.pass == PassPtrs)) ||
      (u_dma.u_gather.d_valid_q && (u_dma.u_gather.d_info_q.pass == PassPtrs)) ||
      (u_dma.u_gather.e_valid_q && (u_dma.u_gather.e_info_q.pass == PassPtrs)) ||
      (u_dma.u_gather.segment_valid && (u_dma.u_gather.segment_out.info.pass == PassPtrs)) ||
      (segment_ptrs_stored != '0) ||
      (u_dma.u_gather.out_valid_q && (u_dma.u_gather.out_q.pass == PassPtrs));

  // pt-rs commands of ckd_cmd_seq and the units that serve them
  logic gather_ptrs_offered;
  logic pilot_ptrs_offered;
  logic dmrs_ptrs_busy;
  logic detect_window;

  assign gather_ptrs_offered = u_cmd.u_seq.gather_valid_q &&
      (u_cmd.u_seq.gather_q.pass == PassPtrs);
  assign pilot_ptrs_offered = u_cmd.u_seq.pilot_valid_q && (u_cmd.u_seq.pilot_q.pass == PassPtrs);
  assign dmrs_ptrs_busy = u_dmrs.u_ptrs.send_busy_q || u_dmrs.u_ptrs.u_skid.out_valid_q;
  assign detect_window = u_cmd.u_seq.detect_window;

  // sequence commands and spans of ckd_dma
  logic sequence_held;

  assign sequence_held = u_dma.u_seq.a_valid_q || u_dma.u_seq.b_valid_q ||
      (u_dma.u_seq.cmd_count != '0) || (u_dma.u_seq.info_count != '0);

  // every request of ckd_wgt queues its tag until both responses are taken
  logic [1:0] chan_owed;
  logic [1:0] cov_owed;

  assign chan_owed = 2'(u_tint.rsp_valid_q) + 2'(u_wgt.u_seq.chan_pending_q);
  assign cov_owed = 2'(u_cov.u_norm.busy_q || u_cov.u_norm.rsp_valid_q) +
      2'(u_wgt.u_seq.cov_pending_q);

  // a covariance read in ckd_cov_norm keeps busy_q until its last beat
  localparam int unsigned NormStages = 5;

  logic norm_reading;

  always_comb begin
    norm_reading = u_cov.u_norm.word_load_q || u_cov.u_norm.beat_active_q;
    for (int unsigned stage = 0; stage < NormStages; stage++) begin
      norm_reading = norm_reading || u_cov.u_norm.tag_q[stage].valid;
    end
  end

  // the beats of one read leave the norm pipeline in order and without gaps
  localparam int unsigned NormBeats = 8;

  logic norm_beats_ordered;

  always_comb begin
    norm_beats_ordered = 1'b1;
    if (u_cov.u_norm.word_load_q && (u_cov.u_norm.beat_active_q || u_cov.u_norm.tag_q[0].valid))
    begin
      norm_beats_ordered = 1'b0;
    end
    if (u_cov.u_norm.beat_active_q) begin
      if (u_cov.u_norm.tag_q[0].valid ?
          ((u_cov.u_norm.beat_q != u_cov.u_norm.tag_q[0].beat + 1'b1) ||
           (u_cov.u_norm.tag_q[0].beat == 3'(NormBeats - 1))) :
          (u_cov.u_norm.beat_q != '0)) begin
        norm_beats_ordered = 1'b0;
      end
    end else if (u_cov.u_norm.tag_q[0].valid && (u_cov.u_norm.tag_q[0].beat != 3'(NormBeats - 1)))
    begin
      norm_beats_ordered = 1'b0;
    end
    for (int unsigned stage = 1; stage < NormStages; stage++) begin
      if (u_cov.u_norm.tag_q[stage-1].valid && (u_cov.u_norm.tag_q[stage].valid ?
          ((u_cov.u_norm.tag_q[stage-1].beat != u_cov.u_norm.tag_q[stage].beat + 1'b1) ||
           (u_cov.u_norm.tag_q[stage].beat == 3'(NormBeats - 1))) :
          (u_cov.u_norm.tag_q[stage-1].beat != '0))) begin
        norm_beats_ordered = 1'b0;
      end
      if (u_cov.u_norm.tag_q[stage].valid && !u_cov.u_norm.tag_q[stage-1].valid &&
          (u_cov.u_norm.tag_q[stage].beat != 3'(NormBeats - 1))) begin
        norm_beats_ordered = 1'b0;
      end
    end
  end

  // the solve of the last prb of the last segment leaves ckd_wgt_seq done, with both of its
  // requests taken
  localparam logic [1:0] WgtSeqDone = 2'd2;
  localparam int unsigned TagEntries = 3;
  localparam int unsigned LdlSlots = 3;

  logic wgt_issued_all;
  logic wgt_requests_done;
  logic [TagEntries-1:0] tag_last_stored;
  logic [TagEntries-1:0] tag_last_misplaced;
  logic [LdlSlots-1:0] ldl_last;

  assign wgt_issued_all = u_wgt.u_seq.state_q == WgtSeqDone;
  assign wgt_requests_done = wgt_issued_all && !u_wgt.u_seq.chan_pending_q &&
      !u_wgt.u_seq.cov_pending_q;

  for (genvar entry = 0; entry < TagEntries; entry++) begin : g_tag
    logic [2:0] offset;
    logic occupied;

    assign offset = (entry >= u_wgt.u_tags.g_flop.read_pointer_q) ?
        3'(entry - u_wgt.u_tags.g_flop.read_pointer_q) :
        3'(entry + TagEntries - u_wgt.u_tags.g_flop.read_pointer_q);
    assign occupied = offset < 3'(u_wgt.u_tags.g_flop.stored_q);
    assign tag_last_stored[entry] = occupied &&
        u_wgt.u_tags.g_flop.storage_q[entry].last_prb &&
        u_wgt.u_tags.g_flop.storage_q[entry].last_segment;
    assign tag_last_misplaced[entry] = tag_last_stored[entry] &&
        (offset + 3'd1 != 3'(u_wgt.u_tags.g_flop.stored_q));
  end

  for (genvar slot = 0; slot < LdlSlots; slot++) begin : g_ldl
    assign ldl_last[slot] = u_wgt.u_ldl.full_q[slot] &&
        u_wgt.u_ldl.pass_q[slot].tag.last_prb && u_wgt.u_ldl.pass_q[slot].tag.last_segment;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // commands only while a job runs
      gather_in_run : assert (!u_cmd.u_seq.gather_valid_q || run_window);
      pilot_in_run : assert (!u_cmd.u_seq.pilot_valid_q || run_window);

      // every unit is empty outside the run window
      dmrs_idle_outside : assert (run_window || unit_idle_i[UnitDmrs]);
      ls_idle_outside : assert (run_window || unit_idle_i[UnitLs]);
      fint_idle_outside : assert (run_window || unit_idle_i[UnitFint]);
      tint_idle_outside : assert (run_window || unit_idle_i[UnitTint]);
      cov_idle_outside : assert (run_window || unit_idle_i[UnitCov]);
      wgt_idle_outside : assert (run_window || unit_idle_i[UnitWgt]);
      eq_idle_outside : assert (run_window || unit_idle_i[UnitEq]);
      tdec_idle_outside : assert (run_window || unit_idle_i[UnitTdec]);
      llr_idle_outside : assert (run_window || unit_idle_i[UnitLlr]);
      gather_idle_outside : assert (run_window || gather_empty);
      sequence_idle_outside : assert (run_window || u_dma.u_seq.idle_o);

      // detection runs only after the end of estimation
      eq_after_est : assert (((u_eq.valid_q == '0) && !u_eq.skid_valid) || est_done);
      eq_empty_outside : assert (run_window || ((u_eq.valid_q == '0) && !u_eq.skid_valid));
      tdec_after_est : assert (unit_idle_i[UnitTdec] || est_done);
      llr_after_est : assert (unit_idle_i[UnitLlr] || est_done);

      // solves run between the end of estimation and their last header
      wgt_after_est : assert (unit_idle_i[UnitWgt] || est_done);
      chan_response_awaited : assert (chan_owed <= u_wgt.tag_count);
      cov_response_awaited : assert (cov_owed <= u_wgt.tag_count);
      norm_beats_in_order : assert (norm_beats_ordered);
      norm_read_busy :
      assert ((norm_reading == u_cov.u_norm.busy_q) &&
          !(u_cov.u_norm.busy_q && u_cov.u_norm.rsp_valid_q));

      // sequence reads of ckd_dma only for a DFT-s-OFDM job in its run window
      descriptor_loaded : assert (!u_cmd.u_seq.capture_q || (u_cmd.u_seq.state_q == SeqLoad));
      sequence_mode_copied :
      assert (!u_cmd.u_seq.gather_valid_q || (u_dma.u_seq.dfts_q == u_cmd.u_seq.job_view.dfts));
      sequence_for_dfts : assert (!sequence_held || (run_window && u_cmd.u_seq.job_view.dfts));

      // the last solve follows the last request
      wgt_sequence_state : assert (u_wgt.u_seq.state_q <= WgtSeqDone);
      tag_last_newest : assert (tag_last_misplaced == '0);
      tag_last_issued : assert ((tag_last_stored == '0) || wgt_issued_all);
      tag_head_last_alone :
      assert (!(u_wgt.tag_valid && u_wgt.tag.last_prb &&
          u_wgt.tag.last_segment) || (wgt_issued_all && (u_wgt.tag_count == 3'd1)));
      build_last_requested :
      assert (!(u_wgt.u_build.u_ctrl.full_q &&
          u_wgt.u_build.ctx_q.pass.tag.last_prb && u_wgt.u_build.ctx_q.pass.tag.last_segment) ||
          wgt_requests_done);
      ldl_last_requested : assert ((ldl_last == '0) || wgt_requests_done);
      forward_last_requested :
      assert (!(u_wgt.u_subst.forward_full_q &&
          u_wgt.u_subst.forward_q.pass.tag.last_prb &&
          u_wgt.u_subst.forward_q.pass.tag.last_segment) || wgt_requests_done);
      back_last_requested :
      assert (!(u_wgt.u_subst.back_full_q &&
          u_wgt.u_subst.back_pass_q.tag.last_prb && u_wgt.u_subst.back_pass_q.tag.last_segment) ||
          wgt_requests_done);
      out_last_requested :
      assert (!(u_wgt.u_out.u_ctrl.full_q &&
          u_wgt.u_out.pass_q.tag.last_prb && u_wgt.u_out.pass_q.tag.last_segment) ||
          wgt_requests_done);
      header_after_last_prb :
      assert (!u_wgt.u_out.header_q ||
          (u_wgt.u_out.u_ctrl.full_q && u_wgt.u_out.u_ctrl.done_q && u_wgt.u_out.pass_q.tag.last_prb));
      solves_done_requested : assert (!(solve_done && run_window) || wgt_requests_done);

      // data gathers follow the end of estimation
      data_after_est : assert (!gather_data_held || est_done);
      data_command_after_est :
      assert (!(u_cmd.u_seq.gather_valid_q && (u_cmd.u_seq.gather_q.pass == PassData)) || est_done);

      // pt-rs runs in detection only
      gather_pass_kept : assert (u_cmd.u_seq.gather_pass_q != PassPtrs);
      pilot_pass_kept : assert (u_cmd.u_seq.pilot_pass_q inside {PassEst1, PassEst2});
      gather_no_ptrs : assert (!gather_ptrs_held);
      ptrs_command_after_est : assert (!gather_ptrs_offered || est_done);
      ptrs_issued_after_est :
      assert ((u_cmd.u_seq.ptrs_issued_q == '0) || (run_window && est_done));
      ptrs_pilots_follow :
      assert ((u_cmd.u_seq.pilot_ptrs_issued_q & ~u_cmd.u_seq.ptrs_issued_q) == '0);
      ptrs_pilot_after_est : assert (!pilot_ptrs_offered || est_done);
      dma_ptrs_command_after_est : assert (!u_dma.u_ptrs.cmd_valid_q || (run_window && est_done));
      dma_ptrs_output_pass :
      assert (!u_dma.u_ptrs.out_valid_q || (u_dma.u_ptrs.out_q.pass == PassPtrs));
      dmrs_ptrs_in_detect : assert (!dmrs_ptrs_busy || detect_window);
    end
  end

endmodule
