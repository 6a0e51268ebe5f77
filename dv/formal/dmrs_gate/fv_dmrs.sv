// ckd_dmrs alone in the gate configuration, every input free
module fv_dmrs
  import ckd_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush_i,
    input job_t        job_i,
    input logic        pilot_cmd_valid_i,
    input gather_cmd_t pilot_cmd_i,
    input logic        seq_fill_valid_i,
    input seq_fill_t   seq_fill_i,
    input logic        pilot_ready_i,
    input logic        ptrs_ref_ready_i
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

  logic pilot_cmd_ready;
  logic seq_fill_ready;
  logic pilot_valid;
  pilot_t pilot;
  logic ptrs_ref_valid;
  ptrs_ref_t ptrs_ref;
  logic idle;

  ckd_dmrs #(
      .Cfg(Cfg)
  ) u_dmrs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .job_i            (job_i),
      .pilot_cmd_valid_i(pilot_cmd_valid_i),
      .pilot_cmd_ready_o(pilot_cmd_ready),
      .pilot_cmd_i      (pilot_cmd_i),
      .seq_fill_valid_i (seq_fill_valid_i),
      .seq_fill_ready_o (seq_fill_ready),
      .seq_fill_i       (seq_fill_i),
      .pilot_valid_o    (pilot_valid),
      .pilot_ready_i    (pilot_ready_i),
      .pilot_o          (pilot),
      .ptrs_ref_valid_o (ptrs_ref_valid),
      .ptrs_ref_ready_i (ptrs_ref_ready_i),
      .ptrs_ref_o       (ptrs_ref),
      .idle_o           (idle)
  );

  fv_start_in_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // both output streams are held to the one quiet-when-idle lemma
  fv_dmrs_lemma u_lemma (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pilot_cmd_valid_i(pilot_cmd_valid_i),
      .seq_fill_valid_i (seq_fill_valid_i),
      .pilot_valid_i    (pilot_valid || ptrs_ref_valid),
      .idle_i           (idle)
  );

  // the assumptions admit a pilot, a PT-RS reference and a return to idle after each
  logic output_seen_q = 1'b0;
  logic ref_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    output_seen_q <= rst_ni && (output_seen_q || (pilot_valid && pilot_ready_i));
    ref_seen_q <= rst_ni && (ref_seen_q || (ptrs_ref_valid && ptrs_ref_ready_i && ptrs_ref.last));
    if (rst_ni) begin
      pilot_output : cover (pilot_valid && pilot_ready_i);
      idle_after_output : cover (output_seen_q && idle && !flush_i);
      ptrs_ref_output : cover (ptrs_ref_valid && ptrs_ref_ready_i && !ptrs_ref.last);
      idle_after_ptrs_ref : cover (ref_seen_q && idle && !flush_i);
    end
  end

endmodule
