module ckd_tdec
  import ckd_pkg::*;
  import ckd_tdec_pkg::*;
  import ckd_tdec_twiddle_pkg::SlotFirstPrbs;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    // only the prb count of the job is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic eq_valid_i,
    output logic eq_ready_o,
    input  eq_t  eq_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output eq_t  out_o,
    output logic idle_o
);

  localparam int unsigned EntryDepth = 8;
  localparam int unsigned SampleCountWidth = 16;

  function automatic logic [SlotCount-1:0] built_slots(int unsigned max_prbs);
    logic [SlotCount-1:0] built;
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      built[slot] = max_prbs >= SlotFirstPrbs[slot];
    end
    return built;
  endfunction

  localparam logic [SlotCount-1:0] BuiltSlots = built_slots(Cfg.MaxPrbs);

  typedef logic [SampleCountWidth-1:0] sample_count_t;

  // transform size and stage plan of the job
  logic plan_ready;
  logic [PointWidth-1:0] points;
  logic [16:0] gain;
  logic [DigitCount-1:0] active;
  radix_t radix[DigitCount];
  logic [LengthWidth-1:0] length[SlotCount];
  logic [PhaseWidth-1:0] step[SlotCount];
  logic signed [PointWidth:0] increment[DigitCount];

  ckd_tdec_plan u_plan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .prbs_i     (job_i.prb_count),
      .ready_o    (plan_ready),
      .points_o   (points),
      .gain_o     (gain),
      .active_o   (active),
      .radix_o    (radix),
      .length_o   (length),
      .step_o     (step),
      .increment_o(increment)
  );

  // input register, so that the stage enables and RAM selects start from flops
  typedef struct packed {
    cplx16_t x;
    logic [SinrWidth-1:0] sinr;
    symbol_t symbol;
    logic data;
    logic last_of_symbol;
    logic last_of_job;
  } input_t;

  logic   clear;
  logic   port_ready;
  logic   port_ended_q;
  logic   input_valid;
  logic   input_ready;
  input_t port_in;
  input_t in_q;

  always_comb begin
    port_in.x = eq_i.x[0];
    port_in.sinr = eq_i.sinr[0];
    port_in.symbol = eq_i.symbol;
    port_in.data = eq_i.data;
    port_in.last_of_symbol = eq_i.last_of_symbol;
    port_in.last_of_job = eq_i.last_of_job;
  end

  ckd_skid #(
      .T(input_t)
  ) u_input (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (eq_valid_i && plan_ready && !port_ended_q),
      .in_ready_o (port_ready),
      .in_i       (port_in),
      .out_valid_o(input_valid),
      .out_ready_i(input_ready),
      .out_o      (in_q)
  );

  // the port opens once the plan is settled and closes after the last transfer
  // of a job until its output is done
  assign eq_ready_o = port_ready && plan_ready && !port_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ended_q <= 1'b0;
    end else if (clear) begin
      port_ended_q <= 1'b0;
    end else if (eq_valid_i && eq_ready_o && eq_i.last_of_job) begin
      port_ended_q <= 1'b1;
    end
  end

  // input side
  logic ending_q;
  logic entry_ready;
  logic entry_valid;
  logic entry_pop;
  entry_t entry_in;
  entry_t entry_head;
  logic [$clog2(EntryDepth+1)-1:0] entry_count;
  logic sink_ready;
  logic accept;
  logic take_sample;
  logic drain;
  logic advance;
  sample_count_t in_count_q;
  sample_count_t out_count_q;
  logic [47:0] rsrp_sum_q;
  logic [31:0] cfo_sum_q;
  logic [39:0] sinr_sum_q;
  phase24_t slope_q;

  assign input_ready = plan_ready && !ending_q && entry_ready && sink_ready;
  assign accept = input_valid && input_ready;
  assign take_sample = accept && in_q.data;
  // the last symbol leaves the delay banks only when later samples push it, so the end
  // of the job is followed by padding advances
  assign drain = ending_q && (in_count_q != out_count_q) && sink_ready;
  assign advance = take_sample || drain;

  always_comb begin
    entry_in.symbol = in_q.symbol;
    entry_in.sinr = in_q.sinr;
    entry_in.data = in_q.data;
    entry_in.last_of_symbol = in_q.last_of_symbol;
    entry_in.last_of_job = in_q.last_of_job;
  end

  ckd_fifo #(
      .T(entry_t),
      .Depth(EntryDepth)
  ) u_entries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (accept && (in_q.last_of_symbol || in_q.last_of_job)),
      .in_ready_o (entry_ready),
      .in_i       (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_o      (entry_head),
      .count_o    (entry_count)
  );

  logic writer_ready;
  logic write_real;
  logic write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ending_q <= 1'b0;
      in_count_q <= '0;
      out_count_q <= '0;
    end else if (clear) begin
      ending_q <= 1'b0;
      in_count_q <= '0;
      out_count_q <= '0;
    end else begin
      if (accept && in_q.last_of_job) begin
        ending_q <= 1'b1;
      end
      if (take_sample) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (write) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  // samples of the symbol being received
  logic [PointWidth-1:0] symbol_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_count_q <= '0;
    end else if (clear) begin
      symbol_count_q <= '0;
    end else if (take_sample) begin
      symbol_count_q <= in_q.last_of_symbol ? '0 : symbol_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eq_valid_i && eq_ready_o && eq_i.last_of_job) begin
      rsrp_sum_q <= eq_i.sums.rsrp[0];
      cfo_sum_q  <= eq_i.sums.cfo[0];
      sinr_sum_q <= eq_i.sums.sinr[0];
      slope_q    <= eq_i.slope.slope[0];
    end
  end

  // stage chain, inputs in Q4.13
  sample_t stage_in[DigitCount+1];
  logic [DigitCount:0] stage_valid;

  assign stage_in[0].i  = take_sample ? $signed({in_q.x.i[15], in_q.x.i, 1'b0}) : 18'sd0;
  assign stage_in[0].q  = take_sample ? $signed({in_q.x.q[15], in_q.x.q, 1'b0}) : 18'sd0;
  assign stage_valid[0] = 1'b1;

  // slots that no transform of at most Cfg.MaxPrbs prbs uses are left out and pass their
  // input on, as an inactive stage does
  for (genvar slot = 0; slot < SlotCount; slot++) begin : g_stage
    if (BuiltSlots[slot]) begin : g_built
      ckd_tdec_stage #(
          .Slot(slot)
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (clear),
          .advance_i  (advance),
          .active_i   (active[slot]),
          .radix_i    (radix[slot]),
          .length_i   (length[slot]),
          .step_i     (step[slot]),
          .in_valid_i (stage_valid[slot]),
          .in_i       (stage_in[slot]),
          .out_valid_o(stage_valid[slot+1]),
          .out_o      (stage_in[slot+1])
      );
    end else begin : g_pass
      assign stage_valid[slot+1] = stage_valid[slot];
      assign stage_in[slot+1] = stage_in[slot];
    end
  end

  ckd_tdec_point u_point (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .advance_i  (advance),
      .in_valid_i (stage_valid[SlotCount]),
      .in_i       (stage_in[SlotCount]),
      .out_valid_o(stage_valid[DigitCount]),
      .out_o      (stage_in[DigitCount])
  );

  // unitary scale
  logic signed [35:0] scaled_q[2];
  logic scaled_valid_q;
  cplx16_t result_q;
  logic result_valid_q;

  function automatic logic signed [15:0] round_sat16(logic signed [35:0] value);
    logic signed [36:0] rounded;
    logic [36:15] upper;
    rounded = (37'(value) + 37'sd32768) >>> 16;
    upper   = rounded[36:15];
    if (!(&upper) && (|upper)) begin
      return rounded[36] ? -16'sd32768 : 16'sd32767;
    end
    return rounded[15:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
      result_valid_q <= 1'b0;
    end else if (clear) begin
      scaled_valid_q <= 1'b0;
      result_valid_q <= 1'b0;
    end else if (advance) begin
      scaled_valid_q <= stage_valid[DigitCount];
      result_valid_q <= scaled_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      scaled_q[0] <= stage_in[DigitCount].i * $signed({1'b0, gain});
      scaled_q[1] <= stage_in[DigitCount].q * $signed({1'b0, gain});
      result_q.i  <= round_sat16(scaled_q[0]);
      result_q.q  <= round_sat16(scaled_q[1]);
    end
  end

  // samples past the job's last input are flush padding
  assign write_real = result_valid_q && (out_count_q != in_count_q);
  assign sink_ready = !write_real || writer_ready;
  assign write = advance && write_real;

  // reorder and output
  out_record_t record;
  logic record_valid;
  logic reorder_idle;

  ckd_tdec_reorder u_reorder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .points_i     (points),
      .active_i     (active),
      .radix_i      (radix),
      .increment_i  (increment),
      .write_i      (write),
      .write_ready_o(writer_ready),
      .write_data_i (result_q),
      .head_valid_i (entry_valid),
      .head_pop_o   (entry_pop),
      .head_i       (entry_head),
      .out_valid_o  (record_valid),
      .out_ready_i  (out_ready_i),
      .out_o        (record),
      .idle_o       (reorder_idle)
  );

  always_comb begin
    out_o = '0;
    out_o.x[0] = record.x;
    out_o.sinr[0] = record.sinr;
    out_o.symbol = record.symbol;
    out_o.data = record.data;
    out_o.last_of_symbol = record.last_of_symbol;
    out_o.last_of_job = record.last_of_job;
    if (record.last_of_job) begin
      out_o.sums.rsrp[0] = rsrp_sum_q;
      out_o.sums.cfo[0] = cfo_sum_q;
      out_o.sums.sinr[0] = sinr_sum_q;
      out_o.slope.slope[0] = slope_q;
    end
  end

  assign out_valid_o = record_valid;
  assign clear = flush_i || (out_valid_o && out_ready_i && record.last_of_job);
  assign idle_o = !port_ended_q && !input_valid && !ending_q && (in_count_q == out_count_q) && (entry_count == '0) && reorder_idle;

`ifndef SYNTHESIS
  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    eq_valid_i && !eq_ready_o |=> eq_valid_i && $stable(
      eq_i
  ))
  else $error("ckd_tdec: input transfer changed before it was taken");

  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("ckd_tdec: output changed while stalled");

  job_end_closes_symbol :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    accept && in_q.data && in_q.last_of_job |-> in_q.last_of_symbol)
  else $error("ckd_tdec: job ends inside a symbol");

  symbol_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    take_sample |-> (in_q.last_of_symbol == (symbol_count_q == points - 1'b1)))
  else $error("ckd_tdec: symbol length differs from 12 times the prb count");

  no_sample_during_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> !take_sample)
  else $error("ckd_tdec: input taken while the pipeline is flushed");

  slot_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    take_sample |-> ((active[SlotCount-1:0] & ~BuiltSlots) == '0))
  else $error("ckd_tdec: prb count %0d needs a stage slot that is not built", job_i.prb_count);

  size_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) take_sample |-> (points != '0))
  else $error("ckd_tdec: prb count is not of the form 2^a 3^b 5^c");

  for (genvar layer = 1; layer < MaxLayers; layer++) begin : g_lane_checks
    other_layers_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_o.x[layer] == '0) && (out_o.sinr[layer] == '0))
    else $error("ckd_tdec: a layer other than 0 reaches the output");
  end

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !port_ended_q && !u_input.out_valid_q && !u_input.skid_valid_q && !ending_q &&
        (in_count_q == out_count_q) && (symbol_count_q == '0) && (entry_count == '0) &&
        (u_reorder.full_q == '0) && !u_reorder.issue_q && !u_reorder.fetch_q &&
        (u_reorder.out_count == '0) && !u_reorder.port_request_q[0] &&
        !u_reorder.port_request_q[1])
  else $error("ckd_tdec: idle while a sample, a symbol or an output still holds work");
`endif

endmodule
