module ckd_dma_read
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned IdWidth = Cfg.IdWidth,
    localparam int unsigned AntennaWidth = $clog2(MaxAntennas),
    localparam int unsigned LenWidth = 8,
    localparam int unsigned ReadCountWidth = $clog2(Cfg.MaxReads + 1),
    localparam int unsigned PtrsTagWidth = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // descriptor fetch
    input  logic      desc_req_valid_i,
    output logic      desc_req_ready_o,
    input  desc_req_t desc_req_i,

    // descriptor beats are never stalled, ckd_cmd takes one every cycle
    output logic       desc_beat_valid_o,
    input  logic       desc_beat_ready_i,
    output desc_beat_t desc_beat_o,

    // grid bursts, len in beats minus one
    input  logic                    burst_valid_i,
    output logic                    burst_ready_o,
    input  logic [AntennaWidth-1:0] burst_antenna_i,
    input  logic [   AddrWidth-1:0] burst_addr_i,
    input  logic [    LenWidth-1:0] burst_len_i,

    output logic                    beat_valid_o,
    output logic [AntennaWidth-1:0] beat_antenna_o,
    output logic [    BeatBits-1:0] beat_data_o,

    // sequence bursts, len in beats minus one; beats share beat_data_o
    input  logic                 seq_burst_valid_i,
    output logic                 seq_burst_ready_o,
    input  logic [AddrWidth-1:0] seq_burst_addr_i,
    input  logic [ LenWidth-1:0] seq_burst_len_i,
    output logic                 seq_beat_valid_o,

    // pt-rs single-beat reads; beats share beat_data_o
    input  logic                    ptrs_req_valid_i,
    output logic                    ptrs_req_ready_o,
    input  logic [   AddrWidth-1:0] ptrs_req_addr_i,
    input  logic [PtrsTagWidth-1:0] ptrs_req_tag_i,
    output logic                    ptrs_beat_valid_o,
    output logic [PtrsTagWidth-1:0] ptrs_beat_tag_o,

    // axi read channels
    output logic                 ar_valid_o,
    input  logic                 ar_ready_i,
    output logic [  IdWidth-1:0] ar_id_o,
    output logic [AddrWidth-1:0] ar_addr_o,
    output logic [ LenWidth-1:0] ar_len_o,
    output logic                 r_ready_o,
    input  logic                 r_valid_i,
    input  logic [  IdWidth-1:0] r_id_i,
    input  logic [ BeatBits-1:0] r_data_i,
    input  logic [          1:0] r_resp_i,
    input  logic                 r_last_i,

    output logic                      read_error_o,
    output logic                      unexpected_o,
    output logic [ReadCountWidth-1:0] outstanding_o,
    output logic                      idle_o
);

  localparam logic [LenWidth-1:0] DescLen = LenWidth'(DescBeats - 1);
  // PT-RS reads leave an eighth of the read limit free, so a grid burst always finds a slot and
  // the grid can hold as many bursts as its round trip needs.
  localparam int unsigned PtrsReads = Cfg.MaxReads - (Cfg.MaxReads + 7) / 8;

  // address channel
  logic ar_valid_q;
  logic [IdWidth-1:0] ar_id_q;
  logic [AddrWidth-1:0] ar_addr_q;
  logic [LenWidth-1:0] ar_len_q;
  logic ar_free;
  logic read_room;
  logic desc_take;
  logic grid_take;
  logic seq_take;
  logic seq_turn_q;
  logic ptrs_take;
  logic ptrs_room;
  logic ptrs_gap_q;

  // outstanding bursts
  logic desc_outstanding_q;
  logic grid_push_ready;
  logic grid_head_valid;
  logic [AntennaWidth-1:0] grid_head_antenna;
  logic grid_pop;
  logic [ReadCountWidth-1:0] grid_outstanding;
  logic [ReadCountWidth-1:0] seq_outstanding_q;
  logic seq_pop;
  logic ptrs_push_ready;
  logic ptrs_head_valid;
  logic [PtrsTagWidth-1:0] ptrs_head_tag;
  logic ptrs_pop;
  logic [ReadCountWidth-1:0] ptrs_outstanding;
  logic [$clog2(PtrsReads+1)-1:0] ptrs_count;

  // response stage
  logic r_valid_q;
  logic [IdWidth-1:0] r_id_q;
  logic [BeatBits-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic ar_pending_desc;
  logic ar_pending_grid;
  logic ar_pending_seq;
  logic ar_pending_ptrs;
  logic r_is_desc;
  logic r_is_grid;
  logic r_is_seq;
  logic r_is_ptrs;
  logic read_error_q;
  logic unexpected_q;
  logic ptrs_error_q;

  assign ar_free = !ar_valid_q || ar_ready_i;

  // one descriptor in flight
  assign read_room = (outstanding_o < ReadCountWidth'(Cfg.MaxReads));
  assign desc_req_ready_o = ar_free && !abort_i && read_room && !desc_outstanding_q;
  assign desc_take = desc_req_valid_i && desc_req_ready_o;
  // grid and sequence bursts take turns when both wait
  assign seq_burst_ready_o = ar_free && !abort_i && read_room && !desc_take &&
      (seq_turn_q || !burst_valid_i || !grid_push_ready);
  assign seq_take = seq_burst_valid_i && seq_burst_ready_o;
  assign burst_ready_o = ar_free && !abort_i && read_room && !desc_take && grid_push_ready &&
      !seq_take;
  assign grid_take = burst_valid_i && burst_ready_o;
  // pt-rs reads take the cycles the other clients leave, at most every other cycle
  assign ptrs_room = (outstanding_o < ReadCountWidth'(PtrsReads));
  assign ptrs_req_ready_o = ar_free && !abort_i && ptrs_room && ptrs_push_ready && !ptrs_gap_q &&
      !desc_take && !grid_take && !seq_take;
  assign ptrs_take = ptrs_req_valid_i && ptrs_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptrs_gap_q <= 1'b0;
    end else begin
      ptrs_gap_q <= ptrs_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_turn_q <= 1'b0;
    end else if (seq_take) begin
      seq_turn_q <= 1'b0;
    end else if (grid_take) begin
      seq_turn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else if (desc_take) begin
      ar_valid_q <= 1'b1;
      ar_id_q <= IdWidth'(ReadIdDesc);
      ar_addr_q <= desc_req_i.addr[AddrWidth-1:0];
      ar_len_q <= DescLen;
    end else if (grid_take) begin
      ar_valid_q <= 1'b1;
      ar_id_q <= IdWidth'(ReadIdGrid);
      ar_addr_q <= burst_addr_i;
      ar_len_q <= burst_len_i;
    end else if (seq_take) begin
      ar_valid_q <= 1'b1;
      ar_id_q <= IdWidth'(ReadIdSeq);
      ar_addr_q <= seq_burst_addr_i;
      ar_len_q <= seq_burst_len_i;
    end else if (ptrs_take) begin
      ar_valid_q <= 1'b1;
      ar_id_q <= IdWidth'(ReadIdPtrs);
      ar_addr_q <= ptrs_req_addr_i;
      ar_len_q <= '0;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_id_o = ar_id_q;
  assign ar_addr_o = ar_addr_q;
  assign ar_len_o = ar_len_q;

  // grid bursts in issue order, one id
  ckd_fifo #(
      .T(logic [AntennaWidth-1:0]),
      .Depth(Cfg.MaxReads)
  ) u_grid_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grid_take),
      .in_ready_o (grid_push_ready),
      .in_i       (burst_antenna_i),
      .out_valid_o(grid_head_valid),
      .out_ready_i(grid_pop),
      .out_o      (grid_head_antenna),
      .count_o    (grid_outstanding)
  );

  // pt-rs reads in issue order, each with its word, antenna and last-antenna tag
  ckd_fifo #(
      .T(logic [PtrsTagWidth-1:0]),
      .Depth(PtrsReads)
  ) u_ptrs_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ptrs_take),
      .in_ready_o (ptrs_push_ready),
      .in_i       (ptrs_req_tag_i),
      .out_valid_o(ptrs_head_valid),
      .out_ready_i(ptrs_pop),
      .out_o      (ptrs_head_tag),
      .count_o    (ptrs_count)
  );

  assign ptrs_outstanding = ReadCountWidth'(ptrs_count);

  // sequence bursts need no tag, only their count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_outstanding_q <= '0;
    end else begin
      seq_outstanding_q <= seq_outstanding_q + ReadCountWidth'(seq_take) - ReadCountWidth'(seq_pop);
    end
  end

  assign outstanding_o = grid_outstanding + seq_outstanding_q + ptrs_outstanding +
      ReadCountWidth'(desc_outstanding_q);

  // response stage
  assign r_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      r_id_q   <= r_id_i;
      r_data_q <= r_data_i;
      r_resp_q <= r_resp_i;
      r_last_q <= r_last_i;
    end
  end

  // a burst still waiting on the address channel cannot have been answered yet
  assign ar_pending_desc = ar_valid_q && (ar_id_q == IdWidth'(ReadIdDesc));
  assign ar_pending_grid = ar_valid_q && (ar_id_q == IdWidth'(ReadIdGrid));
  assign ar_pending_seq = ar_valid_q && (ar_id_q == IdWidth'(ReadIdSeq));
  assign ar_pending_ptrs = ar_valid_q && (ar_id_q == IdWidth'(ReadIdPtrs));
  assign r_is_desc = r_valid_q && (r_id_q == IdWidth'(ReadIdDesc)) && desc_outstanding_q &&
      !ar_pending_desc;
  assign r_is_grid = r_valid_q && (r_id_q == IdWidth'(ReadIdGrid)) && grid_head_valid &&
      !(ar_pending_grid && (grid_outstanding == ReadCountWidth'(1'b1)));
  assign grid_pop = r_is_grid && r_last_q;
  assign r_is_seq = r_valid_q && (r_id_q == IdWidth'(ReadIdSeq)) && (seq_outstanding_q != '0) &&
      !(ar_pending_seq && (seq_outstanding_q == ReadCountWidth'(1'b1)));
  assign seq_pop = r_is_seq && r_last_q;
  assign r_is_ptrs = r_valid_q && (r_id_q == IdWidth'(ReadIdPtrs)) && ptrs_head_valid &&
      !(ar_pending_ptrs && (ptrs_outstanding == ReadCountWidth'(1'b1)));
  assign ptrs_pop = r_is_ptrs && r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_outstanding_q <= 1'b0;
    end else if (desc_take) begin
      desc_outstanding_q <= 1'b1;
    end else if (r_is_desc && r_last_q) begin
      desc_outstanding_q <= 1'b0;
    end
  end

  // grid data, dropped while aborting
  assign beat_valid_o = r_is_grid && !abort_i;
  assign beat_antenna_o = grid_head_antenna;
  assign beat_data_o = r_data_q;
  assign seq_beat_valid_o = r_is_seq && !abort_i;
  assign ptrs_beat_valid_o = r_is_ptrs && !abort_i;
  assign ptrs_beat_tag_o = ptrs_head_tag;

  // descriptor beats straight from the response register
  assign desc_beat_valid_o = r_is_desc;
  assign desc_beat_o = '{data: r_data_q, last: r_last_q, error: (r_resp_q != RespOkay)};

  // status pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_q <= 1'b0;
      unexpected_q <= 1'b0;
      ptrs_error_q <= 1'b0;
    end else begin
      read_error_q <= (r_is_grid || r_is_seq) && (r_resp_q != RespOkay);
      unexpected_q <= r_valid_q && !r_is_desc && !r_is_grid && !r_is_seq && !r_is_ptrs;
      ptrs_error_q <= r_is_ptrs && (r_resp_q != RespOkay);
    end
  end

  // a pt-rs read error is a grid read error
  assign read_error_o = read_error_q || ptrs_error_q;
  assign unexpected_o = unexpected_q;
  assign idle_o = !ar_valid_q && (outstanding_o == '0) && !r_valid_q;

`ifndef SYNTHESIS
  // bursts accepted per id, retired at the response register by their last beat; the
  // design's own count and its stray flag must agree with this one
  localparam int unsigned ShadowIds = 4;
  logic [ShadowIds-1:0][ReadCountWidth:0] accepted_q;
  logic shadow_stray;
  logic shadow_stray_q;

  assign shadow_stray = r_valid_q && ((32'(r_id_q) >= ShadowIds) ||
      (accepted_q[r_id_q[1:0]] == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      shadow_stray_q <= 1'b0;
    end else begin
      shadow_stray_q <= shadow_stray;
      for (int unsigned id = 0; id < ShadowIds; id++) begin
        accepted_q[id] <= accepted_q[id] +
            (ReadCountWidth + 1)'(ar_valid_o && ar_ready_i && (32'(ar_id_o) == id)) -
            (ReadCountWidth + 1)'(r_valid_q && r_last_q && !shadow_stray && (32'(r_id_q) == id));
      end
    end
  end

  every_burst_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(outstanding_o) == 32'(accepted_q[ReadIdDesc]) + 32'(accepted_q[ReadIdGrid]) +
        32'(accepted_q[ReadIdSeq]) + 32'(accepted_q[ReadIdPtrs]) + (ar_valid_o ? 32'd1 : 32'd0))
  else $error("ckd_dma_read: burst count lost or duplicated a response");

  stray_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unexpected_o == shadow_stray_q)
  else $error("ckd_dma_read: stray response not flagged, or a real one flagged");

  ar_client_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (ar_id_o == IdWidth'(ReadIdDesc)) || (ar_id_o == IdWidth'(ReadIdGrid)) ||
        (ar_id_o == IdWidth'(ReadIdSeq)) || (ar_id_o == IdWidth'(ReadIdPtrs)))
  else $error("ckd_dma_read: burst issued on an id no client owns");

  descriptor_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(accepted_q[ReadIdDesc]) + ((ar_valid_o && (ar_id_o == IdWidth'(ReadIdDesc))) ? 32'd1 :
        32'd0) <= 32'd1)
  else $error("ckd_dma_read: two descriptor reads in flight");

  idle_means_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (accepted_q == '0) && !ar_valid_o)
  else $error("ckd_dma_read: idle with a read in flight");

  // every beat that is not a stray reaches its client in the cycle after the bus
  desc_beat_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && (r_id_q == IdWidth'(ReadIdDesc)) && !shadow_stray |-> desc_beat_valid_o)
  else $error("ckd_dma_read: descriptor beat lost");

  grid_beat_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && (r_id_q == IdWidth'(ReadIdGrid)) && !shadow_stray && !abort_i |-> beat_valid_o)
  else $error("ckd_dma_read: grid beat lost");

  seq_beat_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && (r_id_q == IdWidth'(ReadIdSeq)) && !shadow_stray && !abort_i |->
        seq_beat_valid_o)
  else $error("ckd_dma_read: sequence beat lost");

  ptrs_beat_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && (r_id_q == IdWidth'(ReadIdPtrs)) && !shadow_stray && !abort_i |->
        ptrs_beat_valid_o)
  else $error("ckd_dma_read: pt-rs beat lost");

  ptrs_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_is_ptrs |-> r_last_q)
  else $error("ckd_dma_read: pt-rs read answered with more than one beat");

  ptrs_reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ptrs_take |-> (outstanding_o < ReadCountWidth'(PtrsReads)) &&
        (ptrs_outstanding < ReadCountWidth'(PtrsReads)))
  else $error("ckd_dma_read: pt-rs read into the slots kept for the other clients");

  beats_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(beat_valid_o) + 32'(seq_beat_valid_o) + 32'(ptrs_beat_valid_o) <= 32'd1)
  else $error("ckd_dma_read: grid and sequence beats in one cycle");

  // an error response on grid or sequence data is reported once, one cycle later
  logic data_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_error_q <= 1'b0;
    end else begin
      data_error_q <= r_valid_q && !shadow_stray && (r_resp_q != RespOkay) &&
          ((r_id_q == IdWidth'(ReadIdGrid)) || (r_id_q == IdWidth'(ReadIdSeq)) ||
           (r_id_q == IdWidth'(ReadIdPtrs)));
    end
  end

  data_error_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_error_o == data_error_q)
  else $error("ckd_dma_read: read error lost or reported twice");

  responses_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_ready_o)
  else $error("ckd_dma_read: RREADY low");

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      {ar_id_o, ar_addr_o, ar_len_o}
  ))
  else $error("ckd_dma_read: AR changed while stalled");

  ar_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> ({1'b0, ar_addr_o[11:0]} + (({5'b0, ar_len_o} + 13'd1) << 5) <= 13'h1000))
  else $error("ckd_dma_read: burst crosses a 4 KB boundary");

  ar_beat_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> (ar_addr_o[4:0] == '0))
  else $error("ckd_dma_read: burst address not beat aligned");

  reads_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_o <= ReadCountWidth'(Cfg.MaxReads))
  else $error("ckd_dma_read: too many reads outstanding");

  desc_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_beat_valid_o |-> desc_beat_ready_i)
  else $error("ckd_dma_read: descriptor beat stalled");

  desc_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_i && !desc_req_ready_o |=> desc_req_valid_i && $stable(
      desc_req_i
  ))
  else $error("ckd_dma_read: descriptor request changed while stalled");

  grid_burst_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    burst_valid_i && !burst_ready_o |=> burst_valid_i &&
        $stable(
      {burst_antenna_i, burst_addr_i, burst_len_i}
  ))
  else $error("ckd_dma_read: grid burst changed while stalled");

  seq_burst_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    seq_burst_valid_i && !seq_burst_ready_o |=> seq_burst_valid_i &&
        $stable(
      {seq_burst_addr_i, seq_burst_len_i}
  ))
  else $error("ckd_dma_read: sequence burst changed while stalled");

  ptrs_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    ptrs_req_valid_i && !ptrs_req_ready_o |=> ptrs_req_valid_i &&
        $stable(
      {ptrs_req_addr_i, ptrs_req_tag_i}
  ))
  else $error("ckd_dma_read: pt-rs request changed while stalled");

  one_burst_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(desc_take) + 32'(grid_take) + 32'(seq_take) + 32'(ptrs_take) <= 32'd1)
  else $error("ckd_dma_read: two bursts taken in one cycle");
`endif

endmodule
