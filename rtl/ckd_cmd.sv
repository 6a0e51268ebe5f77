module ckd_cmd
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type lite_req_t = ckd_pkg::lite_req_t,
    parameter type lite_rsp_t = ckd_pkg::lite_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output logic      irq_o,

    output job_t        job_o,
    output logic        flush_o,
    output logic        dma_abort_o,
    input  dma_status_t dma_status_i,

    output logic        gather_valid_o,
    input  logic        gather_ready_i,
    output gather_cmd_t gather_o,

    output logic        pilot_cmd_valid_o,
    input  logic        pilot_cmd_ready_i,
    output gather_cmd_t pilot_cmd_o,

    output logic      desc_req_valid_o,
    input  logic      desc_req_ready_i,
    output desc_req_t desc_req_o,

    input  logic       desc_beat_valid_i,
    output logic       desc_beat_ready_o,
    input  desc_beat_t desc_beat_i,

    output logic        record_valid_o,
    input  logic        record_ready_i,
    output record_req_t record_o,

    input  logic    report_valid_i,
    output logic    report_ready_o,
    input  report_t report_i,

    input  logic                est_done_i,
    input  logic                solve_done_i,
    input  logic [NumUnits-1:0] unit_idle_i,
    output logic [NumUnits-1:0] clk_en_o
);

  localparam int unsigned TimeWidth = 48;

  // registers to ring and sequencer
  logic enable;
  logic fatal;
  logic [15:0] slot_ready;
  logic abort_valid;
  ring_index_t abort_index;
  addr_t dring_base;
  ring_index_t dring_mask;
  ring_index_t dring_prod;
  logic dring_reset;
  ring_index_t dring_cons;
  addr_t cring_base;
  ring_index_t cring_mask;
  ring_index_t cring_cons;
  logic cring_reset;
  ring_index_t cring_prod;
  coef_bank_t coef;
  logic coef_ready;
  logic coef_lock;
  logic coef_lock_bank;

  // status events
  logic desc_error;
  logic record_error;
  logic fatal_set;
  logic fatal_now;
  logic abort_run;
  logic abort_miss;
  logic abort_late;
  logic job_done_set;
  logic slot_done_set;
  logic job_error_set;

  // ring and sequencer
  logic discard;
  logic [TimeWidth-1:0] time_now;
  logic cring_room;
  addr_t record_addr;
  logic head_valid;
  ring_index_t head_index;
  logic head_abort;
  logic [TimeWidth-1:0] head_issue_time;
  logic head_blocked;
  logic head_read;
  logic [2:0] head_beat;
  logic [BeatBits-1:0] head_data;
  logic job_active;
  logic job_abortable;
  logic job_late;
  logic pop;
  logic [StatusQueueWidth-1:0] queue_count;
  logic fetch_busy;
  logic ring_idle;
  logic seq_idle;
  logic idle;

  // decode
  logic decode_in_valid;
  desc_t decode_desc;
  ring_index_t decode_index;
  logic decode_out_valid;
  job_t decode_job;
  error_e decode_error;

  // a status pulse of ckd_dma stays high if its gate closes right after the pulse was set,
  // so a pulse counts only in the cycle after a clocked edge of ckd_dma.
  logic dma_clocked_q;
  // ckd_cmd_seq reads the pulses unmasked. ckd_dma raises job_done, read_error and write_error
  // only for the bursts and LLRs of a running job and the record pulses only in SeqRecordWait,
  // and its gate is open in the cycle after each of them, so a closed gate holds all five low
  // (pulses_clocked below).
  // every pulse is used in ckd_cmd_seq or ckd_cmd_regs
  /* verilator lint_off UNUSEDSIGNAL */
  dma_status_t dma_status;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_clocked_q <= 1'b0;
    end else begin
      dma_clocked_q <= clk_en_o[UnitDma];
    end
  end

  always_comb begin
    dma_status = dma_status_i;
    if (!dma_clocked_q) begin
      dma_status.job_done = 1'b0;
      dma_status.write_error = 1'b0;
      dma_status.read_error = 1'b0;
      dma_status.unexpected_response = 1'b0;
      dma_status.record_done = 1'b0;
      dma_status.record_error = 1'b0;
    end
  end

  // The ring and the sequencer take the error response itself as well, so that no fetch is
  // issued in the cycle of the error and no record is raised before STATUS.FATAL is set.
  assign fatal_set = desc_error || record_error;
  assign fatal_now = fatal || fatal_set;
  assign idle = ring_idle && seq_idle && dma_status.idle;

  ckd_cmd_regs #(
      .Cfg(Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lite_req_i      (lite_req_i),
      .lite_rsp_o      (lite_rsp_o),
      .irq_o           (irq_o),
      .enable_o        (enable),
      .fatal_o         (fatal),
      .slot_ready_o    (slot_ready),
      .abort_valid_o   (abort_valid),
      .abort_index_o   (abort_index),
      .dring_base_o    (dring_base),
      .dring_mask_o    (dring_mask),
      .dring_prod_o    (dring_prod),
      .dring_reset_o   (dring_reset),
      .dring_cons_i    (dring_cons),
      .cring_base_o    (cring_base),
      .cring_mask_o    (cring_mask),
      .cring_cons_o    (cring_cons),
      .cring_reset_o   (cring_reset),
      .cring_prod_i    (cring_prod),
      .idle_i          (idle),
      .queue_count_i   (queue_count),
      .fatal_set_i     (fatal_set),
      .abort_miss_set_i(abort_miss),
      .abort_late_set_i(abort_late),
      .unexpected_set_i(dma_status.unexpected_response),
      .job_done_set_i  (job_done_set),
      .slot_done_set_i (slot_done_set),
      .job_error_set_i (job_error_set),
      .coef_lock_i     (coef_lock),
      .coef_lock_bank_i(coef_lock_bank),
      .coef_o          (coef),
      .coef_ready_o    (coef_ready),
      .clk_en_i        (clk_en_o)
  );

  ckd_cmd_ring #(
      .Cfg(Cfg),
      .TimeWidth(TimeWidth)
  ) u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable),
      .fatal_i          (fatal_now),
      .discard_o        (discard),
      .time_o           (time_now),
      .dring_base_i     (dring_base),
      .dring_mask_i     (dring_mask),
      .dring_prod_i     (dring_prod),
      .dring_reset_i    (dring_reset),
      .dring_cons_o     (dring_cons),
      .cring_base_i     (cring_base),
      .cring_mask_i     (cring_mask),
      .cring_cons_i     (cring_cons),
      .cring_reset_i    (cring_reset),
      .cring_prod_o     (cring_prod),
      .cring_room_o     (cring_room),
      .record_addr_o    (record_addr),
      .abort_valid_i    (abort_valid),
      .abort_index_i    (abort_index),
      .abort_run_o      (abort_run),
      .abort_miss_o     (abort_miss),
      .abort_late_o     (abort_late),
      .desc_req_valid_o (desc_req_valid_o),
      .desc_req_ready_i (desc_req_ready_i),
      .desc_req_o       (desc_req_o),
      .desc_beat_valid_i(desc_beat_valid_i),
      .desc_beat_ready_o(desc_beat_ready_o),
      .desc_beat_i      (desc_beat_i),
      .desc_error_o     (desc_error),
      .head_valid_o     (head_valid),
      .head_index_o     (head_index),
      .head_abort_o     (head_abort),
      .head_issue_time_o(head_issue_time),
      .head_blocked_o   (head_blocked),
      .head_read_i      (head_read),
      .head_beat_i      (head_beat),
      .head_data_o      (head_data),
      .job_active_i     (job_active),
      .job_abortable_i  (job_abortable),
      .job_late_i       (job_late),
      .pop_i            (pop),
      .record_error_i   (record_error),
      .queue_count_o    (queue_count),
      .fetch_busy_o     (fetch_busy),
      .idle_o           (ring_idle)
  );

  ckd_cmd_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (decode_in_valid),
      .desc_i      (decode_desc),
      .ring_index_i(decode_index),
      .valid_o     (decode_out_valid),
      .job_o       (decode_job),
      .error_o     (decode_error)
  );

  ckd_cmd_seq #(
      .TimeWidth(TimeWidth)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .discard_i        (discard),
      .fatal_i          (fatal_now),
      .slot_ready_i     (slot_ready),
      .cring_room_i     (cring_room),
      .record_addr_i    (record_addr),
      .time_i           (time_now),
      .fetch_busy_i     (fetch_busy),
      .head_valid_i     (head_valid),
      .head_index_i     (head_index),
      .head_abort_i     (head_abort),
      .head_issue_time_i(head_issue_time),
      .head_blocked_i   (head_blocked),
      .head_read_o      (head_read),
      .head_beat_o      (head_beat),
      .head_data_i      (head_data),
      .job_active_o     (job_active),
      .job_abortable_o  (job_abortable),
      .job_late_o       (job_late),
      .pop_o            (pop),
      .record_error_o   (record_error),
      .abort_run_i      (abort_run),
      .decode_valid_o   (decode_in_valid),
      .decode_desc_o    (decode_desc),
      .decode_index_o   (decode_index),
      .decode_valid_i   (decode_out_valid),
      .decode_job_i     (decode_job),
      .decode_error_i   (decode_error),
      .coef_i           (coef),
      .coef_ready_i     (coef_ready),
      .coef_lock_o      (coef_lock),
      .coef_lock_bank_o (coef_lock_bank),
      .job_done_set_o   (job_done_set),
      .slot_done_set_o  (slot_done_set),
      .job_error_set_o  (job_error_set),
      .idle_o           (seq_idle),
      .job_o            (job_o),
      .flush_o          (flush_o),
      .dma_abort_o      (dma_abort_o),
      .dma_status_i     (dma_status_i),
      .gather_valid_o   (gather_valid_o),
      .gather_ready_i   (gather_ready_i),
      .gather_o         (gather_o),
      .pilot_cmd_valid_o(pilot_cmd_valid_o),
      .pilot_cmd_ready_i(pilot_cmd_ready_i),
      .pilot_cmd_o      (pilot_cmd_o),
      .record_valid_o   (record_valid_o),
      .record_ready_i   (record_ready_i),
      .record_o         (record_o),
      .report_valid_i   (report_valid_i),
      .report_ready_o   (report_ready_o),
      .report_i         (report_i),
      .est_done_i       (est_done_i),
      .solve_done_i     (solve_done_i),
      .unit_idle_i      (unit_idle_i),
      .clk_en_o         (clk_en_o)
  );

`ifndef SYNTHESIS
  fatal_stops_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fatal_now && (!desc_req_valid_o || desc_req_ready_i) |=> !desc_req_valid_o)
  else $error("ckd_cmd: descriptor fetch issued from the cycle of a fatal error on");

  // only the ring index of the record is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  record_t record_view;
  /* verilator lint_on UNUSEDSIGNAL */
  assign record_view = record_o.data;

  record_of_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_o |-> (record_view.ring_index == head_index))
  else $error("ckd_cmd: record of a job other than the head");

  record_at_producer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid_o |-> (record_o.addr == cring_base + (addr_t'(cring_prod) << $clog2(
      RecordBytes
  ))))
  else $error("ckd_cmd: record not placed at CRING_PROD");

  no_record_after_fatal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(record_valid_o) |-> !fatal)
  else $error("ckd_cmd: record raised after a fatal error");

  no_command_for_aborted_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gather_valid_o || pilot_cmd_valid_o) && !abort_valid |-> !head_abort)
  else $error("ckd_cmd: command for a job aborted in the queue");

  pulses_clocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dma_clocked_q |-> !(dma_status_i.job_done || dma_status_i.read_error ||
                         dma_status_i.write_error || dma_status_i.record_done ||
                         dma_status_i.record_error))
  else $error("ckd_cmd: status pulse of ckd_dma held by its closed gate");

  cmd_never_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clk_en_o[UnitCmd])
  else $error("ckd_cmd: ckd_cmd clock enable low");
`endif

endmodule
