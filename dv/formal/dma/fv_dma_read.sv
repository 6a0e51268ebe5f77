module fv_dma_read
  import ckd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic      desc_req_valid_i,
    input desc_req_t desc_req_i,
    input logic      desc_beat_ready_i,

    input logic        burst_valid_i,
    input logic [ 0:0] burst_antenna_bit_i,
    input logic [47:0] burst_addr_i,
    input logic [ 3:0] burst_len_i,

    input logic        seq_burst_valid_i,
    input logic [47:0] seq_burst_addr_i,
    input logic [ 3:0] seq_burst_len_i,

    input logic        ptrs_req_valid_i,
    input logic [47:0] ptrs_req_addr_i,
    input logic [ 5:0] ptrs_req_tag_i,

    input logic       ar_ready_i,
    input logic       r_valid_i,
    input logic [1:0] r_id_i,
    input logic [1:0] r_resp_i,
    input logic       r_last_i
);

  // reduced configuration
  localparam cfg_t CfgFormal = '{
      NumAntennas: 2,
      NumLayers: 2,
      MaxPrbs: 273,
      AddrWidth: 48,
      IdWidth: 2,
      QueueDepth: 16,
      MaxReads: 4,
      MaxWrites: 2
  };
  localparam int unsigned CountWidth = $clog2(CfgFormal.MaxReads + 1);
  localparam int unsigned Ids = 4;

  logic burst_ready;
  logic seq_burst_ready;
  logic seq_beat_valid;
  logic ptrs_req_ready;
  logic ptrs_beat_valid;
  logic [5:0] ptrs_beat_tag;
  logic desc_req_ready;
  logic desc_beat_valid;
  desc_beat_t desc_beat;
  logic beat_valid;
  logic [1:0] beat_antenna;
  logic [BeatBits-1:0] beat_data;
  logic ar_valid;
  logic [1:0] ar_id;
  logic [47:0] ar_addr;
  logic [7:0] ar_len;
  logic r_ready;
  logic read_error;
  logic unexpected;
  logic [CountWidth-1:0] outstanding;
  logic idle;

  ckd_dma_read #(
      .Cfg(CfgFormal)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .desc_req_valid_i (desc_req_valid_i),
      .desc_req_ready_o (desc_req_ready),
      .desc_req_i       (desc_req_i),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready_i),
      .desc_beat_o      (desc_beat),
      .burst_valid_i    (burst_valid_i),
      .burst_ready_o    (burst_ready),
      .burst_antenna_i  ({1'b0, burst_antenna_bit_i}),
      .burst_addr_i     (burst_addr_i),
      .burst_len_i      ({4'b0, burst_len_i}),
      .beat_valid_o     (beat_valid),
      .beat_antenna_o   (beat_antenna),
      .beat_data_o      (beat_data),
      .seq_burst_valid_i(seq_burst_valid_i),
      .seq_burst_ready_o(seq_burst_ready),
      .seq_burst_addr_i (seq_burst_addr_i),
      .seq_burst_len_i  ({4'b0, seq_burst_len_i}),
      .seq_beat_valid_o (seq_beat_valid),
      .ptrs_req_valid_i (ptrs_req_valid_i),
      .ptrs_req_ready_o (ptrs_req_ready),
      .ptrs_req_addr_i  (ptrs_req_addr_i),
      .ptrs_req_tag_i   (ptrs_req_tag_i),
      .ptrs_beat_valid_o(ptrs_beat_valid),
      .ptrs_beat_tag_o  (ptrs_beat_tag),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready_i),
      .ar_id_o          (ar_id),
      .ar_addr_o        (ar_addr),
      .ar_len_o         (ar_len),
      .r_ready_o        (r_ready),
      .r_valid_i        (r_valid_i),
      .r_id_i           (r_id_i),
      .r_data_i         ('0),
      .r_resp_i         (r_resp_i),
      .r_last_i         (r_last_i),
      .read_error_o     (read_error),
      .unexpected_o     (unexpected),
      .outstanding_o    (outstanding),
      .idle_o           (idle)
  );

  // start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // the gather side holds a burst request until it is taken, unless aborting
  logic burst_wait_q;
  logic [52:0] burst_held_q;
  always_ff @(posedge clk_i) begin
    burst_wait_q <= rst_ni && burst_valid_i && !burst_ready && !abort_i;
    burst_held_q <= {burst_antenna_bit_i, burst_addr_i, burst_len_i};
  end

  logic seq_wait_q;
  logic [51:0] seq_held_q;
  always_ff @(posedge clk_i) begin
    seq_wait_q <= rst_ni && seq_burst_valid_i && !seq_burst_ready && !abort_i;
    seq_held_q <= {seq_burst_addr_i, seq_burst_len_i};
  end

  logic ptrs_wait_q;
  logic [53:0] ptrs_held_q;
  always_ff @(posedge clk_i) begin
    ptrs_wait_q <= rst_ni && ptrs_req_valid_i && !ptrs_req_ready && !abort_i;
    ptrs_held_q <= {ptrs_req_addr_i, ptrs_req_tag_i};
  end

  logic desc_wait_q;
  desc_req_t desc_held_q;
  always_ff @(posedge clk_i) begin
    desc_wait_q <= rst_ni && desc_req_valid_i && !desc_req_ready;
    desc_held_q <= desc_req_i;
  end

  // abstract subordinate: any id with a burst outstanding may answer, in any order across
  // ids, and a response on an id with nothing outstanding is a stray; the count drops at the
  // dut's response register, one cycle after the bus
  logic [Ids-1:0][CountWidth:0] accepted_q;
  logic r_valid_q;
  logic [1:0] r_id_q;
  logic r_last_q;
  logic [1:0] r_resp_q;
  logic stray;
  logic stray_q;
  logic data_error_q;

  assign stray = r_valid_q && (accepted_q[r_id_q] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_last_q <= 1'b0;
      r_resp_q <= '0;
      stray_q <= 1'b0;
      data_error_q <= 1'b0;
    end else begin
      r_resp_q <= r_resp_i;
      data_error_q <= r_valid_q && !stray && (r_resp_q != RespOkay) &&
          ((r_id_q == 2'(ReadIdGrid)) || (r_id_q == 2'(ReadIdSeq)) || (r_id_q == 2'(ReadIdPtrs)));
      r_valid_q <= r_valid_i;
      r_id_q <= r_id_i;
      r_last_q <= r_last_i;
      stray_q <= stray;
      for (int unsigned id = 0; id < Ids; id++) begin
        accepted_q[id] <= accepted_q[id]
            + (ar_valid && ar_ready_i && (ar_id == 2'(id)) ? 1'b1 : 1'b0)
            - (r_valid_q && r_last_q && !stray && (r_id_q == 2'(id)) ? 1'b1 : 1'b0);
      end
    end
  end

  always @(posedge clk_i) begin
    if (first_q) begin
      start_in_reset : assume (!rst_ni);
    end
    if (!first_q) begin
      reset_held : assume (rst_ni);
    end
    if (burst_wait_q) begin
      burst_request_held :
      assume (burst_valid_i && ({burst_antenna_bit_i, burst_addr_i, burst_len_i} == burst_held_q));
    end
    if (desc_wait_q) begin
      desc_request_held : assume (desc_req_valid_i && (desc_req_i == desc_held_q));
    end
    if (ptrs_wait_q) begin
      ptrs_request_held :
      assume (ptrs_req_valid_i && ({ptrs_req_addr_i, ptrs_req_tag_i} == ptrs_held_q));
    end
    if (seq_wait_q) begin
      seq_request_held :
      assume (seq_burst_valid_i && ({seq_burst_addr_i, seq_burst_len_i} == seq_held_q));
    end
    descriptor_aligned : assume (desc_req_i.addr[7:0] == '0);
    seq_burst_in_4k :
    assume (13'(seq_burst_addr_i[11:0]) + 13'(seq_burst_len_i + 5'd1) * 13'd32 <= 13'h1000);
    seq_burst_aligned : assume (seq_burst_addr_i[4:0] == '0);
    grid_burst_in_4k :
    assume (13'(burst_addr_i[11:0]) + 13'(burst_len_i + 5'd1) * 13'd32 <= 13'h1000);
    grid_burst_aligned : assume (burst_addr_i[4:0] == '0);
    ptrs_read_aligned : assume (ptrs_req_addr_i[4:0] == '0);
    // pt-rs reads are single beats
    ptrs_single_beat : assume (!(r_valid_i && r_id_i == 2'(ReadIdPtrs)) || r_last_i);

    if (rst_ni && !first_q) begin
      // every burst gets exactly one response: the dut's count follows the subordinate's
      outstanding_matches :
      assert (32'(outstanding) == 32'(accepted_q[ReadIdDesc]) + 32'(accepted_q[ReadIdGrid])
          + 32'(accepted_q[ReadIdSeq]) + 32'(accepted_q[ReadIdPtrs]) + (ar_valid ? 32'd1 : 32'd0));

      // pt-rs reads leave a slot of the limit to the other clients
      ptrs_share : assert (32'(accepted_q[ReadIdPtrs]) < CfgFormal.MaxReads);

      reads_within_limit : assert (outstanding <= CountWidth'(CfgFormal.MaxReads));

      // a response is flagged exactly when nothing is outstanding on its id
      stray_flagged : assert (unexpected == stray_q);

      grid_beat_delivered :
      assert (!(r_valid_q && (r_id_q == 2'(ReadIdGrid)) && !stray && !abort_i) || beat_valid);

      desc_beat_delivered :
      assert (!(r_valid_q && (r_id_q == 2'(ReadIdDesc)) && !stray) || desc_beat_valid);

      seq_beat_delivered :
      assert (!(r_valid_q && (r_id_q == 2'(ReadIdSeq)) && !stray && !abort_i) || seq_beat_valid);

      ptrs_beat_delivered :
      assert (!(r_valid_q && (r_id_q == 2'(ReadIdPtrs)) && !stray && !abort_i) || ptrs_beat_valid);

      beats_apart : assert (32'(beat_valid) + 32'(seq_beat_valid) + 32'(ptrs_beat_valid) <= 32'd1);

      // an error response on grid or sequence data is reported once, one cycle later
      data_error_reported : assert (read_error == data_error_q);

      descriptor_one_at_a_time :
      assert (32'(accepted_q[ReadIdDesc]) + ((ar_valid && ar_id == 2'(ReadIdDesc)) ? 32'd1 : 32'd0)
          <= 32'd1);

      idle_means_quiet : assert (!idle || (accepted_q == '0 && !ar_valid));

      ar_in_4k :
      assert (!ar_valid || (13'(ar_addr[11:0]) + 13'(ar_len + 9'd1) * 13'd32 <= 13'h1000));

      responses_taken : assert (r_ready);

      // reachability of the cases the proof is about
      full_cover : cover (outstanding == CountWidth'(CfgFormal.MaxReads));
      mixed_cover : cover (accepted_q[ReadIdDesc] == 1 && accepted_q[ReadIdGrid] == 2);
      seq_cover : cover (accepted_q[ReadIdSeq] == 2 && accepted_q[ReadIdGrid] == 1);
      seq_error_cover :
      cover (r_valid_q && !stray && (r_id_q == 2'(ReadIdSeq)) && (r_resp_q != RespOkay));
      stray_cover : cover (unexpected && outstanding != '0);
      ptrs_cover : cover (accepted_q[ReadIdPtrs] == 2 && accepted_q[ReadIdGrid] == 1);
    end
  end

  // outputs that the properties do not use
  logic unused;
  assign unused = ^{desc_beat_valid, desc_beat, beat_antenna, beat_data, ptrs_beat_tag};

endmodule
