module ckd_cov_norm #(
    parameter int unsigned Values = 16,
    parameter int unsigned SumWidth = 36,
    parameter int unsigned Antennas = 4,
    parameter int unsigned Pairs = 6,
    parameter int unsigned Lanes = 2,
    parameter int unsigned GroupWidth = 9,
    parameter type cov_rsp_t = ckd_pkg::cov_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    input  logic                                    enable_i,
    input  logic                                    request_i,
    input  logic     [GroupWidth-1:0]               group_i,
    input  logic                                    last_group_i,
    output logic                                    ready_o,
    output logic                                    read_o,
    input  logic     [    Values-1:0][SumWidth-1:0] word_i,
    input  logic     [          16:0]               inverse_full_i,
    input  logic     [          16:0]               inverse_last_i,
    input  logic     [           4:0]               length_full_i,
    input  logic     [           4:0]               length_last_i,
    input  logic     [          31:0]               diag_load_i,
    input  logic     [  Antennas-1:0]               antenna_en_i,
    input  logic     [     Pairs-1:0]               pair_en_i,
    output logic                                    rsp_valid_o,
    input  logic                                    rsp_ready_i,
    output cov_rsp_t                                rsp_o,
    output logic                                    idle_o
);

  localparam int unsigned Beats = Values / Lanes;
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned LowWidth = SumWidth / 2;
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned HighProductWidth = HighWidth + 17;
  localparam int unsigned LowProductWidth = LowWidth + 17;
  localparam int unsigned ProductWidth = SumWidth + 17;
  localparam int unsigned RoundBase = 14;
  localparam int unsigned ShiftBase = 15;
  localparam int unsigned Stages = 5;
  localparam logic signed [ProductWidth-1:0] ValueMax = ProductWidth'(64'sh7fff_ffff);
  localparam logic signed [ProductWidth-1:0] ValueMin = -ProductWidth'(64'sh8000_0000);
  localparam logic [32:0] LoadedMax = 33'h0_7fff_ffff;

  typedef struct packed {
    logic valid;
    logic [BeatWidth-1:0] beat;
  } tag_t;

  logic busy_q;
  logic word_load_q;
  logic beat_active_q;
  logic [BeatWidth-1:0] beat_q;
  tag_t [Stages-1:0] tag_q;
  logic rsp_valid_q;
  logic [16:0] inverse_q;
  logic [4:0] length_q;
  logic [Values-1:0][SumWidth-1:0] word_q;

  // a request for the group just served repeats the response without a read
  logic cached_q;
  logic [GroupWidth-1:0] cached_group_q;
  logic hit;

  logic last_beat_out;

  assign ready_o = enable_i && !busy_q && !rsp_valid_q;
  assign last_beat_out = tag_q[Stages-1].valid && (tag_q[Stages-1].beat == BeatWidth'(Beats - 1));
  assign hit = cached_q && (group_i == cached_group_q);
  assign read_o = request_i && !hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      word_load_q    <= 1'b0;
      beat_active_q  <= 1'b0;
      beat_q         <= '0;
      tag_q          <= '0;
      rsp_valid_q    <= 1'b0;
      cached_q       <= 1'b0;
      cached_group_q <= '0;
    end else if (flush_i) begin
      busy_q         <= 1'b0;
      word_load_q    <= 1'b0;
      beat_active_q  <= 1'b0;
      beat_q         <= '0;
      tag_q          <= '0;
      rsp_valid_q    <= 1'b0;
      cached_q       <= 1'b0;
      cached_group_q <= '0;
    end else begin
      word_load_q <= read_o;
      if (!enable_i) begin
        cached_q <= 1'b0;
      end else if (read_o) begin
        cached_q       <= 1'b0;
        cached_group_q <= group_i;
      end else if (busy_q && last_beat_out) begin
        cached_q <= 1'b1;
      end
      if (word_load_q) begin
        beat_active_q <= 1'b1;
        beat_q        <= '0;
      end else if (beat_active_q) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == BeatWidth'(Beats - 1)) begin
          beat_active_q <= 1'b0;
        end
      end
      tag_q[0].valid <= beat_active_q;
      tag_q[0].beat  <= beat_q;
      for (int unsigned s = 1; s < Stages; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
      if (read_o) begin
        busy_q <= 1'b1;
      end else if (request_i) begin
        rsp_valid_q <= 1'b1;
      end else if (last_beat_out) begin
        busy_q      <= 1'b0;
        rsp_valid_q <= 1'b1;
      end else if (rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_o) begin
      inverse_q <= last_group_i ? inverse_last_i : inverse_full_i;
      length_q  <= last_group_i ? length_last_i : length_full_i;
    end
    if (word_load_q) begin
      word_q <= word_i;
    end
  end

  // per lane: split multiply, add, round, shift and saturate, diagonal loading
  logic [Lanes-1:0][31:0] value;

  for (genvar j = 0; j < Lanes; j++) begin : g_lane
    logic [SumWidth-1:0] operand;
    logic signed [HighProductWidth-1:0] high_q;
    logic [LowProductWidth-1:0] low_q;
    logic signed [ProductWidth-1:0] product_q;
    logic signed [ProductWidth-1:0] rounded_q;
    logic signed [ProductWidth-1:0] shifted;
    logic signed [31:0] saturated_q;
    logic [32:0] loaded;
    logic [31:0] value_q;
    logic diagonal;

    assign operand  = word_q[beat_q*Lanes+j];
    assign diagonal = (32'(tag_q[3].beat) * Lanes + j) < Antennas;

    always_ff @(posedge clk_i) begin
      if (beat_active_q) begin
        high_q <= HighProductWidth'($signed(
            operand[SumWidth-1:LowWidth]
        )) * HighProductWidth'($signed(
            {1'b0, inverse_q}
        ));
        low_q <= LowProductWidth'(operand[LowWidth-1:0]) * LowProductWidth'(inverse_q);
      end
      if (tag_q[0].valid) begin
        product_q <= (ProductWidth'(high_q) <<< LowWidth) + ProductWidth'(low_q);
      end
      if (tag_q[1].valid) begin
        rounded_q <= product_q + (ProductWidth'(1) << (RoundBase + 32'(length_q)));
      end
      if (tag_q[2].valid) begin
        if (shifted > ValueMax) begin
          saturated_q <= 32'sh7fff_ffff;
        end else if (shifted < ValueMin) begin
          saturated_q <= 32'sh8000_0000;
        end else begin
          saturated_q <= shifted[31:0];
        end
      end
      if (tag_q[3].valid) begin
        if (diagonal) begin
          value_q <= (loaded > LoadedMax) ? LoadedMax[31:0] : loaded[31:0];
        end else begin
          value_q <= saturated_q;
        end
      end
    end

    assign shifted  = rounded_q >>> (ShiftBase + 32'(length_q));
    assign loaded   = 33'(saturated_q) + 33'(diag_load_i);
    assign value[j] = value_q;

`ifndef SYNTHESIS
    diagonal_positive :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_q[3].valid && diagonal |-> !saturated_q[31])
    else $error("ckd_cov_norm: negative diagonal sum");
`endif
  end

  // response
  cov_rsp_t rsp_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Beats; b++) begin
      if (tag_q[Stages-1].valid && tag_q[Stages-1].beat == BeatWidth'(b)) begin
        for (int unsigned j = 0; j < Lanes; j++) begin
          if (b * Lanes + j < Antennas) begin
            rsp_q.diag[b*Lanes+j] <= antenna_en_i[b*Lanes+j] ? value[j] : '0;
          end else if ((b * Lanes + j - Antennas) % 2 == 0) begin
            rsp_q.offdiag[(b*Lanes+j-Antennas)/2][31:0] <=
                pair_en_i[(b*Lanes+j-Antennas)/2] ? value[j] : '0;
          end else begin
            rsp_q.offdiag[(b*Lanes+j-Antennas)/2][63:32] <=
                pair_en_i[(b*Lanes+j-Antennas)/2] ? value[j] : '0;
          end
        end
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign idle_o = !busy_q && !rsp_valid_q;

`ifndef SYNTHESIS
  response_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("ckd_cov_norm: response changed while stalled");

  one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_i |-> ready_o)
  else $error("ckd_cov_norm: request while busy");
`endif

endmodule
