module ckd_dma
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type axi_req_t = ckd_pkg::axi_req_t,
    parameter type axi_rsp_t = ckd_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    input job_t job_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output dma_status_t status_o,

    input  logic      desc_req_valid_i,
    output logic      desc_req_ready_o,
    input  desc_req_t desc_req_i,

    output logic       desc_beat_valid_o,
    input  logic       desc_beat_ready_i,
    output desc_beat_t desc_beat_o,

    input  logic        record_valid_i,
    output logic        record_ready_o,
    input  record_req_t record_i,

    input  logic        gather_valid_i,
    output logic        gather_ready_o,
    input  gather_cmd_t gather_i,

    output logic  grid_est_valid_o,
    input  logic  grid_est_ready_i,
    output grid_t grid_est_o,

    output logic  grid_data_valid_o,
    input  logic  grid_data_ready_i,
    output grid_t grid_data_o,

    output logic      seq_fill_valid_o,
    input  logic      seq_fill_ready_i,
    output seq_fill_t seq_fill_o,

    input  logic llr_valid_i,
    output logic llr_ready_o,
    input  llr_t llr_i,

    output logic idle_o
);

  localparam int unsigned AddrWidth = Cfg.AddrWidth;
  localparam int unsigned IdWidth = Cfg.IdWidth;
  localparam int unsigned AntennaWidth = $clog2(MaxAntennas);
  localparam int unsigned LenWidth = 8;
  localparam int unsigned ByteCountWidth = $clog2(BeatBytes + 1);
  localparam int unsigned ReadCountWidth = $clog2(Cfg.MaxReads + 1);
  localparam int unsigned WriteCountWidth = $clog2(Cfg.MaxWrites + 1);
  localparam int unsigned PtrsTagWidth = 6;
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;

  // port types must match the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t request_shape;
  /* verilator lint_on UNUSEDSIGNAL */
  assign request_shape = '0;

  localparam int unsigned TypeArAddrWidth = $bits(request_shape.ar.addr);
  localparam int unsigned TypeAwAddrWidth = $bits(request_shape.aw.addr);
  localparam int unsigned TypeArIdWidth = $bits(request_shape.ar.id);
  localparam int unsigned TypeAwIdWidth = $bits(request_shape.aw.id);
  localparam int unsigned TypeDataWidth = $bits(request_shape.w.data);

  if (TypeArAddrWidth != AddrWidth || TypeAwAddrWidth != AddrWidth) begin : g_addr_width_check
    $error("ckd_dma: Cfg.AddrWidth %0d differs from the address width of axi_req_t", AddrWidth);
  end

  if (TypeArIdWidth != IdWidth || TypeAwIdWidth != IdWidth || IdWidth < 2) begin : g_id_width_check
    $error("ckd_dma: Cfg.IdWidth %0d differs from the id width of axi_req_t", IdWidth);
  end

  if (TypeDataWidth != BeatBits) begin : g_data_width_check
    $error("ckd_dma: axi_req_t data must be %0d bits", BeatBits);
  end

  // read channel
  logic ar_valid;
  logic [IdWidth-1:0] ar_id;
  logic [AddrWidth-1:0] ar_addr;
  logic [LenWidth-1:0] ar_len;
  logic r_ready;
  logic burst_valid;
  logic burst_ready;
  logic [AntennaWidth-1:0] burst_antenna;
  logic [AddrWidth-1:0] burst_addr;
  logic [LenWidth-1:0] burst_len;
  logic beat_valid;
  logic [AntennaWidth-1:0] beat_antenna;
  logic [BeatBits-1:0] beat_data;
  logic read_error;
  logic read_unexpected;
  logic [ReadCountWidth-1:0] reads_outstanding;
  logic read_idle;
  logic seq_burst_valid;
  logic seq_burst_ready;
  logic [AddrWidth-1:0] seq_burst_addr;
  logic [LenWidth-1:0] seq_burst_len;
  logic seq_beat_valid;
  logic ptrs_req_valid;
  logic ptrs_req_ready;
  logic [AddrWidth-1:0] ptrs_req_addr;
  logic [PtrsTagWidth-1:0] ptrs_req_tag;
  logic ptrs_beat_valid;
  logic [PtrsTagWidth-1:0] ptrs_beat_tag;

  ckd_dma_read #(
      .Cfg(Cfg)
  ) u_read (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .desc_req_valid_i (desc_req_valid_i),
      .desc_req_ready_o (desc_req_ready_o),
      .desc_req_i       (desc_req_i),
      .desc_beat_valid_o(desc_beat_valid_o),
      .desc_beat_ready_i(desc_beat_ready_i),
      .desc_beat_o      (desc_beat_o),
      .burst_valid_i    (burst_valid),
      .burst_ready_o    (burst_ready),
      .burst_antenna_i  (burst_antenna),
      .burst_addr_i     (burst_addr),
      .burst_len_i      (burst_len),
      .beat_valid_o     (beat_valid),
      .beat_antenna_o   (beat_antenna),
      .beat_data_o      (beat_data),
      .seq_burst_valid_i(seq_burst_valid),
      .seq_burst_ready_o(seq_burst_ready),
      .seq_burst_addr_i (seq_burst_addr),
      .seq_burst_len_i  (seq_burst_len),
      .seq_beat_valid_o (seq_beat_valid),
      .ptrs_req_valid_i (ptrs_req_valid),
      .ptrs_req_ready_o (ptrs_req_ready),
      .ptrs_req_addr_i  (ptrs_req_addr),
      .ptrs_req_tag_i   (ptrs_req_tag),
      .ptrs_beat_valid_o(ptrs_beat_valid),
      .ptrs_beat_tag_o  (ptrs_beat_tag),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (axi_rsp_i.ar_ready),
      .ar_id_o          (ar_id),
      .ar_addr_o        (ar_addr),
      .ar_len_o         (ar_len),
      .r_ready_o        (r_ready),
      .r_valid_i        (axi_rsp_i.r_valid),
      .r_id_i           (axi_rsp_i.r.id),
      .r_data_i         (axi_rsp_i.r.data),
      .r_resp_i         (axi_rsp_i.r.resp),
      .r_last_i         (axi_rsp_i.r.last),
      .read_error_o     (read_error),
      .unexpected_o     (read_unexpected),
      .outstanding_o    (reads_outstanding),
      .idle_o           (read_idle)
  );

  // PT-RS commands go to the PT-RS client, every other gather command to the grid gather and
  // the sequence reader together
  logic ptrs_cmd;
  logic grid_cmd_ready;
  logic seq_cmd_ready;
  logic ptrs_cmd_ready;
  logic cmd_take;

  assign ptrs_cmd = (gather_i.pass == PassPtrs);
  assign gather_ready_o = ptrs_cmd ? ptrs_cmd_ready : (grid_cmd_ready && seq_cmd_ready);
  assign cmd_take = gather_valid_i && gather_ready_o && !abort_i;

  // grid gather
  logic  gather_grid_valid;
  logic  gather_grid_ready;
  grid_t gather_grid;
  logic  grid_gather_idle;
  logic  gather_idle;

  ckd_dma_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .abort_i        (abort_i),
      .job_i          (job_i),
      .gather_valid_i (gather_valid_i && !ptrs_cmd && seq_cmd_ready),
      .gather_ready_o (grid_cmd_ready),
      .gather_i       (gather_i),
      .burst_valid_o  (burst_valid),
      .burst_ready_i  (burst_ready),
      .burst_antenna_o(burst_antenna),
      .burst_addr_o   (burst_addr),
      .burst_len_o    (burst_len),
      .beat_valid_i   (beat_valid),
      .beat_antenna_i (beat_antenna),
      .beat_data_i    (beat_data),
      .grid_valid_o   (gather_grid_valid),
      .grid_ready_i   (gather_grid_ready),
      .grid_o         (gather_grid),
      .idle_o         (grid_gather_idle)
  );

  // pt-rs fetch and emission
  logic  ptrs_turn;
  logic  ptrs_grid_valid;
  logic  ptrs_grid_ready;
  grid_t ptrs_grid;
  logic  ptrs_idle;
  logic  gather_done;

  assign gather_done = gather_grid_valid && gather_grid_ready && gather_grid.last;

  ckd_dma_ptrs #(
      .Cfg(Cfg)
  ) u_ptrs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .abort_i     (abort_i),
      .job_i       (job_i),
      .start_i     (cmd_take),
      .data_cmd_i  (cmd_take && !ptrs_cmd),
      .data_done_i (gather_done),
      .cmd_valid_i (gather_valid_i && ptrs_cmd),
      .cmd_ready_o (ptrs_cmd_ready),
      .cmd_i       (gather_i),
      .req_valid_o (ptrs_req_valid),
      .req_ready_i (ptrs_req_ready),
      .req_addr_o  (ptrs_req_addr),
      .req_tag_o   (ptrs_req_tag),
      .beat_valid_i(ptrs_beat_valid),
      .beat_tag_i  (ptrs_beat_tag),
      .beat_data_i (beat_data),
      .turn_o      (ptrs_turn),
      .grid_valid_o(ptrs_grid_valid),
      .grid_ready_i(ptrs_grid_ready),
      .grid_o      (ptrs_grid),
      .idle_o      (ptrs_idle)
  );

  assign gather_idle = grid_gather_idle && ptrs_idle;

  // a PT-RS symbol takes the output in its place among the gathers
  logic  grid_valid;
  logic  grid_ready;
  grid_t grid;
  logic  grid_to_data;

  assign grid_valid = ptrs_turn ? ptrs_grid_valid : gather_grid_valid;
  assign grid = ptrs_turn ? ptrs_grid : gather_grid;
  assign gather_grid_ready = grid_ready && !ptrs_turn;
  assign ptrs_grid_ready = grid_ready && ptrs_turn;

  // estimation passes go to ckd_ls, detection and PT-RS to ckd_eq
  assign grid_to_data = (grid.pass == PassData) || (grid.pass == PassPtrs);
  assign grid_est_valid_o = grid_valid && !grid_to_data;
  assign grid_data_valid_o = grid_valid && grid_to_data;
  assign grid_ready = grid_to_data ? grid_data_ready_i : grid_est_ready_i;
  assign grid_est_o = grid;
  assign grid_data_o = grid;

  // sequence reads for DFT-s-OFDM pilots
  logic seq_idle;

  ckd_dma_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .abort_i      (abort_i),
      .job_i        (job_i),
      .cmd_valid_i  (gather_valid_i && !ptrs_cmd && grid_cmd_ready),
      .cmd_ready_o  (seq_cmd_ready),
      .cmd_i        (gather_i),
      .burst_valid_o(seq_burst_valid),
      .burst_ready_i(seq_burst_ready),
      .burst_addr_o (seq_burst_addr),
      .burst_len_o  (seq_burst_len),
      .beat_valid_i (seq_beat_valid),
      .beat_data_i  (beat_data),
      .fill_valid_o (seq_fill_valid_o),
      .fill_ready_i (seq_fill_ready_i),
      .fill_o       (seq_fill_o),
      .idle_o       (seq_idle)
  );

  // llr packing and writes
  logic [MaxStreams-1:0] pack_valid;
  logic [MaxStreams-1:0][BeatBits-1:0] pack_data;
  logic [MaxStreams-1:0][ByteCountWidth-1:0] pack_bytes;
  logic [MaxStreams-1:0] pack_room;
  logic pack_done;
  logic pack_idle;

  ckd_dma_pack #(
      .Cfg(Cfg)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .abort_i     (abort_i),
      .job_i       (job_i),
      .llr_valid_i (llr_valid_i),
      .llr_ready_o (llr_ready_o),
      .llr_i       (llr_i),
      .room_i      (pack_room),
      .beat_valid_o(pack_valid),
      .beat_data_o (pack_data),
      .beat_bytes_o(pack_bytes),
      .done_o      (pack_done),
      .idle_o      (pack_idle)
  );

  logic aw_valid;
  logic [AddrWidth-1:0] aw_addr;
  logic [LenWidth-1:0] aw_len;
  logic w_valid;
  logic [BeatBits-1:0] w_data;
  logic [BeatBytes-1:0] w_strb;
  logic w_last;
  logic b_ready;
  logic job_done;
  logic write_error;
  logic record_done;
  logic record_error;
  logic write_unexpected;
  logic [WriteCountWidth-1:0] writes_outstanding;
  logic write_idle;

  ckd_dma_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .abort_i       (abort_i),
      .job_i         (job_i),
      .beat_valid_i  (pack_valid),
      .beat_data_i   (pack_data),
      .beat_bytes_i  (pack_bytes),
      .pack_done_i   (pack_done),
      .room_o        (pack_room),
      .record_valid_i(record_valid_i),
      .record_ready_o(record_ready_o),
      .record_i      (record_i),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (axi_rsp_i.aw_ready),
      .aw_addr_o     (aw_addr),
      .aw_len_o      (aw_len),
      .w_valid_o     (w_valid),
      .w_ready_i     (axi_rsp_i.w_ready),
      .w_data_o      (w_data),
      .w_strb_o      (w_strb),
      .w_last_o      (w_last),
      .b_ready_o     (b_ready),
      .b_valid_i     (axi_rsp_i.b_valid),
      .b_id_i        (axi_rsp_i.b.id),
      .b_resp_i      (axi_rsp_i.b.resp),
      .job_done_o    (job_done),
      .write_error_o (write_error),
      .record_done_o (record_done),
      .record_error_o(record_error),
      .unexpected_o  (write_unexpected),
      .outstanding_o (writes_outstanding),
      .idle_o        (write_idle)
  );

  // axi request
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id = ar_id;
    axi_req_o.ar.addr = ar_addr;
    axi_req_o.ar.len = ar_len;
    axi_req_o.ar.size = BeatSize;
    axi_req_o.ar.burst = BurstIncr;
    axi_req_o.r_ready = r_ready;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id = IdWidth'(WriteId);
    axi_req_o.aw.addr = aw_addr;
    axi_req_o.aw.len = aw_len;
    axi_req_o.aw.size = BeatSize;
    axi_req_o.aw.burst = BurstIncr;
    axi_req_o.w_valid = w_valid;
    axi_req_o.w.data = w_data;
    axi_req_o.w.strb = w_strb;
    axi_req_o.w.last = w_last;
    axi_req_o.b_ready = b_ready;
  end

  // status
  assign idle_o = read_idle && gather_idle && seq_idle && pack_idle && write_idle;

  always_comb begin
    status_o = '0;
    status_o.job_done = job_done;
    status_o.write_error = write_error;
    status_o.read_error = read_error;
    status_o.unexpected_response = read_unexpected || write_unexpected;
    status_o.record_done = record_done;
    status_o.record_error = record_error;
    status_o.idle = idle_o;
  end

`ifndef SYNTHESIS
  valids_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid &&
      !axi_req_o.w_valid)
  else $error("ckd_dma: AXI valid during reset");

  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("ckd_dma: AR changed while stalled");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("ckd_dma: AW changed while stalled");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("ckd_dma: W changed while stalled");

  responses_always_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.r_ready && axi_req_o.b_ready)
  else $error("ckd_dma: RREADY or BREADY low while clocked");

  reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reads_outstanding <= ReadCountWidth'(Cfg.MaxReads))
  else $error("ckd_dma: more than MaxReads reads outstanding");

  writes_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    writes_outstanding <= WriteCountWidth'(Cfg.MaxWrites))
  else $error("ckd_dma: more than MaxWrites writes outstanding");

  grid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    grid_valid && !grid_ready |=> grid_valid && $stable(
      grid
  ))
  else $error("ckd_dma: grid stream changed while stalled");

  // the gather and the sequence lane answer for their own buffers
  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (reads_outstanding == '0) && (writes_outstanding == '0) &&
        !u_read.ar_valid_q && !u_read.r_valid_q && !u_read.desc_outstanding_q &&
        (u_read.grid_outstanding == '0) && (u_read.seq_outstanding_q == '0) &&
        (u_read.ptrs_outstanding == '0) && !u_ptrs.req_valid_q &&
        gather_idle && u_seq.lane_idle && !u_seq.a_valid_q && !u_seq.b_valid_q &&
        (u_seq.cmd_count == '0) &&
        (abort_i || ((u_seq.info_count == '0) && !u_seq.head_valid && !u_seq.carry_valid_q)) &&
        !u_pack.placed_valid_q && !u_pack.flush_pending_q && (u_pack.fill_q == '0) &&
        !u_write.aw_valid_q && !u_write.w_valid_q && !u_write.b_valid_q &&
        !u_write.record_issued_q && (u_write.burst_count == '0) &&
        (u_write.llr_outstanding_q == '0) &&
        (u_write.write_pointer_q == u_write.read_pointer_q))
  else $error("ckd_dma: idle while a buffer, burst or response still holds work");
`endif

endmodule
