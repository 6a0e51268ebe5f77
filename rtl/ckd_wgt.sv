module ckd_wgt
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic chan_rsp_valid_i,
    output logic chan_rsp_ready_o,
    input chan_rsp_t chan_rsp_i,
    input logic cov_rsp_valid_i,
    output logic cov_rsp_ready_o,
    input cov_rsp_t cov_rsp_i,
    output logic chan_req_valid_o,
    input logic chan_req_ready_i,
    output chan_req_t chan_req_o,
    output logic cov_req_valid_o,
    input logic cov_req_ready_i,
    output cov_req_t cov_req_o,
    output logic weights_valid_o,
    input logic weights_ready_i,
    output weights_t weights_o,
    input logic [1:0] bank_busy_i,
    output logic idle_o
);

  localparam int unsigned InFlight = 4;
  localparam int unsigned Stages = 4;
  localparam int unsigned Hops = Stages - 1;
  localparam int unsigned TagCountWidth = unsigned'($clog2(InFlight + 1));
  localparam int unsigned ChannelSolves = 16;
  localparam int unsigned ChannelWords = ChannelSolves * MaxAntennas;
  localparam int unsigned ChannelSolveWidth = unsigned'($clog2(ChannelSolves));
  localparam int unsigned ChannelWidth = $bits(cplx16_t) * MaxLayers;

  if (Cfg.NumAntennas > MaxAntennas || Cfg.NumLayers > MaxLayers) begin : g_size_check
    $error("ckd_wgt: the solve is built for at most four antennas and four layers");
  end

  logic seq_idle;
  logic tag_push;
  tag_t tag_in;
  logic tag_ready;
  logic tag_valid;
  tag_t tag;
  logic [TagCountWidth-1:0] tag_count;
  logic build_valid;
  logic build_ready;
  logic build_load;
  slope_t slope_q;
  logic [MaxLayers-1:0][47:0] rsrp_q;
  logic [MaxLayers-1:0][31:0] cfo_sum_q;

  // stage chain: build, ldl, substitutions, out; hop n leaves stage n
  logic [Hops-1:0] hop_valid;
  logic [Hops-1:0] hop_ready;
  matrix_t matrix;
  factor_t factor;
  result_t result;
  logic [Stages-1:0] stage_busy;

  // channel buffer: h of each solve from the build to the forward substitution
  logic h_write;
  logic [1:0] h_write_row;
  cplx16_t [MaxLayers-1:0] h_write_data;
  logic h_read;
  logic [1:0] h_read_row;
  logic [ChannelWidth-1:0] h_read_data;
  logic [ChannelSolveWidth-1:0] h_write_solve_q;
  logic [ChannelSolveWidth-1:0] h_read_solve_q;
  logic [ChannelSolveWidth:0] h_count_q;
  logic h_push;
  logic h_pop;

  ckd_wgt_seq #(
      .Credits(InFlight)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .job_i           (job_i),
      .chan_req_valid_o(chan_req_valid_o),
      .chan_req_ready_i(chan_req_ready_i),
      .chan_req_o      (chan_req_o),
      .cov_req_valid_o (cov_req_valid_o),
      .cov_req_ready_i (cov_req_ready_i),
      .cov_req_o       (cov_req_o),
      .tag_valid_o     (tag_push),
      .tag_o           (tag_in),
      .release_i       (build_load),
      .idle_o          (seq_idle)
  );

  ckd_fifo #(
      .T    (tag_t),
      .Depth(InFlight)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (tag_push),
      .in_ready_o (tag_ready),
      .in_i       (tag_in),
      .out_valid_o(tag_valid),
      .out_ready_i(build_load),
      .out_o      (tag),
      .count_o    (tag_count)
  );

  // responses come back in request order, one of each per solve
  assign build_valid = chan_rsp_valid_i && cov_rsp_valid_i && tag_valid;
  assign build_load = build_valid && build_ready;
  assign chan_rsp_ready_o = build_load;
  assign cov_rsp_ready_o = build_load;

  // slope and report sums ride with the first prb of a segment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_q <= '0;
      rsrp_q <= '0;
      cfo_sum_q <= '0;
    end else if (flush_i) begin
      slope_q <= '0;
      rsrp_q <= '0;
      cfo_sum_q <= '0;
    end else if (build_load && chan_rsp_i.first) begin
      slope_q <= chan_rsp_i.slope;
      rsrp_q <= chan_rsp_i.sums.rsrp;
      cfo_sum_q <= chan_rsp_i.sums.cfo;
    end
  end

  ckd_wgt_build #(
      .Cfg(Cfg)
  ) u_build (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .job_i      (job_i),
      .in_valid_i (build_valid),
      .in_ready_o (build_ready),
      .chan_i     (chan_rsp_i),
      .cov_i      (cov_rsp_i),
      .tag_i      (tag),
      .out_valid_o(hop_valid[0]),
      .out_ready_i(hop_ready[0]),
      .out_o      (matrix),
      .h_valid_o  (h_write),
      .h_row_o    (h_write_row),
      .h_o        (h_write_data),
      .busy_o     (stage_busy[0])
  );

  ckd_wgt_ldl #(
      .Cfg(Cfg)
  ) u_ldl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .job_i      (job_i),
      .in_valid_i (hop_valid[0]),
      .in_ready_o (hop_ready[0]),
      .in_i       (matrix),
      .out_valid_o(hop_valid[1]),
      .out_ready_i(hop_ready[1]),
      .out_o      (factor),
      .busy_o     (stage_busy[1])
  );

  ckd_wgt_subst #(
      .Cfg(Cfg)
  ) u_subst (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .job_i      (job_i),
      .in_valid_i (hop_valid[1]),
      .in_ready_o (hop_ready[1]),
      .in_i       (factor),
      .out_valid_o(hop_valid[2]),
      .out_ready_i(hop_ready[2]),
      .out_o      (result),
      .h_read_o   (h_read),
      .h_row_o    (h_read_row),
      .h_i        (h_read_data),
      .busy_o     (stage_busy[2])
  );

  ckd_ram_1r1w #(
      .Words(ChannelWords),
      .Width(ChannelWidth)
  ) u_channel (
      .clk_i    (clk_i),
      .wr_en_i  (h_write),
      .wr_addr_i({h_write_solve_q, h_write_row}),
      .wr_data_i(h_write_data),
      .rd_en_i  (h_read),
      .rd_addr_i({h_read_solve_q, h_read_row}),
      .rd_data_o(h_read_data)
  );

  // a solve's h is pushed as the build hands it on and popped after its last row is read
  assign h_push = hop_valid[0] && hop_ready[0];
  assign h_pop  = h_read && (h_read_row == 2'(MaxAntennas - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_write_solve_q <= '0;
      h_read_solve_q <= '0;
      h_count_q <= '0;
    end else if (flush_i) begin
      h_write_solve_q <= '0;
      h_read_solve_q <= '0;
      h_count_q <= '0;
    end else begin
      if (h_push) begin
        h_write_solve_q <= h_write_solve_q + 1'b1;
      end
      if (h_pop) begin
        h_read_solve_q <= h_read_solve_q + 1'b1;
      end
      h_count_q <= h_count_q + (ChannelSolveWidth + 1)'(h_push) - (ChannelSolveWidth + 1)'(h_pop);
    end
  end

  ckd_wgt_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .job_i          (job_i),
      .in_valid_i     (hop_valid[2]),
      .in_ready_o     (hop_ready[2]),
      .in_i           (result),
      .slope_i        (slope_q),
      .rsrp_i         (rsrp_q),
      .cfo_sum_i      (cfo_sum_q),
      .weights_valid_o(weights_valid_o),
      .weights_ready_i(weights_ready_i),
      .weights_o      (weights_o),
      .bank_busy_i    (bank_busy_i),
      .busy_o         (stage_busy[3])
  );

  assign idle_o = seq_idle && !tag_valid && (stage_busy == '0);

`ifndef SYNTHESIS
  channel_buffer_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    h_push |-> h_count_q < (ChannelSolveWidth + 1)'(ChannelSolves))
  else $error("ckd_wgt: channel buffer overrun");

  channel_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) h_read |-> h_count_q != '0)
  else $error("ckd_wgt: channel buffer read while empty");

  tag_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_push |-> tag_ready)
  else $error("ckd_wgt: request issued without room for its tag");

  first_response_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    build_load |-> chan_rsp_i.first == tag.first)
  else $error("ckd_wgt: channel response out of step with its request");

  tags_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_count <= TagCountWidth'(InFlight))
  else $error("ckd_wgt: more solves in flight than credits");

  idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    idle_o |-> !weights_valid_o && !chan_req_valid_o && !cov_req_valid_o)
  else $error("ckd_wgt: transfer while idle");

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> u_seq.idle_o && !u_seq.chan_pending_q &&
        !u_seq.cov_pending_q && (32'(u_seq.credits_q) == InFlight) && (tag_count == '0) &&
        !u_build.u_ctrl.full_q && (u_ldl.full_q == '0) && !u_subst.forward_full_q &&
        !u_subst.back_full_q && !u_out.u_ctrl.full_q && !u_out.header_q &&
        !u_out.u_mean.u_ctrl.full_q && (h_count_q == '0))
  else $error("ckd_wgt: idle while a request, a solve or a weights transfer still holds work");
`endif

endmodule
