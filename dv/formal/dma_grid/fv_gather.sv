// ckd_dma_gather alone in the gate configuration, every input free
module fv_gather
  import ckd_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  flush_i,
    input logic                                  abort_i,
    input job_t                                  job_i,
    input logic                                  gather_valid_i,
    input gather_cmd_t                           gather_i,
    input logic                                  burst_ready_i,
    input logic                                  beat_valid_i,
    input logic        [$clog2(MaxAntennas)-1:0] beat_antenna_i,
    input logic        [           BeatBits-1:0] beat_data_i,
    input logic                                  grid_ready_i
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

  logic                            gather_ready;
  logic                            burst_valid;
  logic  [$clog2(MaxAntennas)-1:0] burst_antenna;
  logic  [       AxiAddrWidth-1:0] burst_addr;
  logic  [                    7:0] burst_len;
  logic                            grid_valid;
  grid_t                           grid;
  logic                            idle;

  ckd_dma_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .abort_i        (abort_i),
      .job_i          (job_i),
      .gather_valid_i (gather_valid_i),
      .gather_ready_o (gather_ready),
      .gather_i       (gather_i),
      .burst_valid_o  (burst_valid),
      .burst_ready_i  (burst_ready_i),
      .burst_antenna_o(burst_antenna),
      .burst_addr_o   (burst_addr),
      .burst_len_o    (burst_len),
      .beat_valid_i   (beat_valid_i),
      .beat_antenna_i (beat_antenna_i),
      .beat_data_i    (beat_data_i),
      .grid_valid_o   (grid_valid),
      .grid_ready_i   (grid_ready_i),
      .grid_o         (grid),
      .idle_o         (idle)
  );

  fv_start_in_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  fv_gather_lemma u_lemma (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .abort_i       (abort_i),
      .gather_valid_i(gather_valid_i),
      .gather_ready_i(gather_ready),
      .gather_i      (gather_i),
      .beat_valid_i  (beat_valid_i),
      .grid_valid_i  (grid_valid),
      .grid_ready_i  (grid_ready_i),
      .grid_i        (grid),
      .idle_i        (idle)
  );

  // helper invariants, proven with the lemma: an entry of the last estimation command is the
  // newest estimation entry in the pipeline unless a later estimation command was taken
  localparam int unsigned RingEntries = 15;

  function automatic logic command_end(gather_cmd_t command);
    return (command.pass == PassEst2) && command.last_of_pass;
  endfunction

  function automatic logic segment_last(pass_e pass, logic last, logic last_of_pass);
    return (pass == PassEst2) && last && last_of_pass;
  endfunction

  logic est_a;
  logic est_b;
  logic est_c;
  logic est_d;
  logic est_e;
  logic est_head;
  logic est_out;
  logic end_a;
  logic end_b;
  logic end_c;
  logic end_d;
  logic end_e;
  logic end_head;
  logic end_out;

  assign est_a = u_gather.a_valid_q && (u_gather.a_cmd_q.pass != PassData);
  assign est_b = u_gather.b_valid_q && (u_gather.b_cmd_q.pass != PassData);
  assign est_c = u_gather.c_valid_q && (u_gather.c_cmd_q.pass != PassData);
  assign est_d = u_gather.d_valid_q && (u_gather.d_info_q.pass != PassData);
  assign est_e = u_gather.e_valid_q && (u_gather.e_info_q.pass != PassData);
  assign est_head = u_gather.segment_valid && (u_gather.segment_out.info.pass != PassData);
  assign est_out = u_gather.out_valid_q && (u_gather.out_q.pass != PassData);
  assign end_a = u_gather.a_valid_q && command_end(u_gather.a_cmd_q);
  assign end_b = u_gather.b_valid_q && command_end(u_gather.b_cmd_q);
  assign end_c = u_gather.c_valid_q && command_end(u_gather.c_cmd_q);
  assign end_d = u_gather.d_valid_q && segment_last(
      u_gather.d_info_q.pass, u_gather.d_info_q.last, u_gather.d_info_q.last_of_pass
  );
  assign end_e = u_gather.e_valid_q && segment_last(
      u_gather.e_info_q.pass, u_gather.e_info_q.last, u_gather.e_info_q.last_of_pass
  );
  assign end_head = u_gather.segment_valid && segment_last(
      u_gather.segment_out.info.pass,
      u_gather.segment_out.info.last,
      u_gather.segment_out.info.last_of_pass
  );
  assign end_out = u_gather.out_valid_q && (u_gather.out_q.pass == PassEst2) &&
      u_gather.out_q.last_of_pass;

  // ring entries by age, oldest first
  logic [RingEntries-1:0] est_ring;
  logic [RingEntries-1:0] end_ring;

  for (genvar age = 0; age < RingEntries; age++) begin : g_ring
    logic [3:0] entry;
    logic held;

    assign entry = 4'((32'(u_gather.u_segments.g_flop.read_pointer_q) + age) % RingEntries);
    assign held = age < 32'(u_gather.u_segments.g_flop.stored_q);
    assign est_ring[age] = held &&
        (u_gather.u_segments.g_flop.storage_q[entry].info.pass != PassData);
    assign end_ring[age] = held && segment_last(
        u_gather.u_segments.g_flop.storage_q[entry].info.pass,
        u_gather.u_segments.g_flop.storage_q[entry].info.last,
        u_gather.u_segments.g_flop.storage_q[entry].info.last_of_pass
    );
  end

  logic ring_order;

  always_comb begin
    ring_order = 1'b1;
    for (int unsigned age = 0; age < RingEntries; age++) begin
      for (int unsigned newer = age + 1; newer < RingEntries; newer++) begin
        if (end_ring[age] && est_ring[newer]) begin
          ring_order = 1'b0;
        end
      end
    end
  end

  logic upstream_a;
  logic upstream_c;
  logic upstream_d;
  logic upstream_e;
  logic upstream_ring;
  logic upstream_head;

  assign upstream_a = !est_a;
  assign upstream_c = !est_a && !est_b;
  assign upstream_d = upstream_c && !est_c;
  assign upstream_e = upstream_d && !est_d;
  assign upstream_ring = upstream_e && !est_e;
  assign upstream_head = upstream_ring && (est_ring == '0);

  logic ends_held;

  assign ends_held = end_a || end_b || end_c || end_d || end_e || (end_ring != '0) || end_head ||
      end_out;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      end_held_taken : assert (!ends_held || u_lemma.end_in_q);
      if (!u_lemma.late_q) begin
        end_b_newest : assert (!end_b || upstream_a);
        end_c_newest : assert (!end_c || upstream_c);
        end_d_newest : assert (!end_d || upstream_d);
        end_e_newest : assert (!end_e || upstream_e);
        end_ring_newest : assert ((end_ring == '0) || (upstream_ring && ring_order));
        end_head_newest : assert (!end_head || upstream_head);
        end_out_newest : assert (!end_out || (upstream_head && !est_head));
        end_out_taken : assert (!u_lemma.end_out_q || (upstream_head && !est_head && !est_out));
      end
    end
  end

  // the assumptions admit a grid entry and a return to idle after it
  logic output_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    output_seen_q <= rst_ni && (output_seen_q || (grid_valid && grid_ready_i));
    if (rst_ni) begin
      grid_output : cover (grid_valid && grid_ready_i);
      idle_after_output : cover (output_seen_q && idle && !flush_i);
    end
  end

endmodule
