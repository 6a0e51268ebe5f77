module ckd_llr
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    // the job and the equalized tags carry fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input job_t job_i,
    input logic eq_valid_i,
    output logic eq_ready_o,
    input eq_t eq_i,
    input logic tdec_valid_i,
    output logic tdec_ready_o,
    input eq_t tdec_i,
    output logic llr_valid_o,
    input logic llr_ready_i,
    output llr_t llr_o,
    output logic report_valid_o,
    input logic report_ready_i,
    output report_t report_o,
    output logic idle_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumLayers = Cfg.NumLayers;
  localparam int unsigned Stages = 6;
  localparam int unsigned Depth = Stages + 1;

  typedef struct packed {
    logic data;
    logic [NumLayers-1:0] layer_data;
    logic last_of_job;
  } tag_t;

  // output of the built lanes, widened to llr_t at the port
  typedef struct packed {
    logic [NumLayers-1:0][MaxQm-1:0][7:0] llr;
    logic data;
    logic [NumLayers-1:0] layer_data;
    logic last_of_job;
  } lane_llr_t;

  // input select
  logic advance;
  logic skid_ready;
  logic in_valid;
  logic in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  eq_t in_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept;
  logic report_start_ready;
  logic [NumLayers-1:0] in_layer_data;

  assign in_valid = job_i.dfts ? tdec_valid_i : eq_valid_i;
  assign in_data = job_i.dfts ? tdec_i : eq_i;
  // every sample of the transform decoder is data for its layer
  assign in_layer_data = job_i.dfts ? '1 : eq_i.layer_data[NumLayers-1:0];
  assign advance = skid_ready;
  // the job's last transfer waits until the report has read its sums
  assign in_ready = advance && (report_start_ready || !in_data.last_of_job);
  assign eq_ready_o = in_ready && !job_i.dfts;
  assign tdec_ready_o = in_ready && job_i.dfts;
  assign accept = in_valid && in_ready;

  // sample parity within a symbol, for pi/2-BPSK
  logic odd_q;
  logic odd0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q <= 1'b0;
    end else if (flush_i) begin
      odd_q <= 1'b0;
    end else if (accept) begin
      if (in_data.last_of_symbol) begin
        odd_q <= 1'b0;
      end else if (in_data.data) begin
        odd_q <= !odd_q;
      end
    end
  end

  // tag pipeline
  logic [Depth-1:0] valid_q;
  tag_t [Depth-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Depth-2:0], accept && (in_data.data || in_data.last_of_job)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      tag_q[0] <= '{
          data: in_data.data,
          layer_data: in_layer_data,
          last_of_job: in_data.last_of_job
      };
      for (int unsigned stage = 1; stage < Depth; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // input registers, held for unused layers
  cplx16_t [NumLayers-1:0] x0_q;
  logic [NumLayers-1:0][23:0] sinr0_q;
  logic [NumLayers-1:0] load;

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      load[layer] = advance && accept && in_data.data && job_i.layer_enable[layer];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (load[layer]) begin
        x0_q[layer] <= in_data.x[layer];
        sinr0_q[layer] <= in_data.sinr[layer];
      end
    end
    if (advance && accept && in_data.data) begin
      odd0_q <= odd_q;
    end
  end

  // demappers
  logic [NumLayers-1:0][MaxQm-1:0][7:0] llr;

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
    logic [Stages-1:0] step;

    always_comb begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        step[stage] = advance && valid_q[stage] && tag_q[stage].data && job_i.layer_enable[layer];
      end
    end

    ckd_llr_demap #(
        .Stages(Stages)
    ) u_demap (
        .clk_i (clk_i),
        .step_i(step),
        .qm_i  (job_i.layer[layer].qm),
        .x_i   (x0_q[layer]),
        .sinr_i(sinr0_q[layer]),
        .odd_i (odd0_q),
        .llr_o (llr[layer])
    );
  end

  // output
  lane_llr_t skid_in;
  lane_llr_t skid_out;
  logic skid_valid;

  always_comb begin
    skid_in = '0;
    skid_in.data = tag_q[Depth-1].data;
    skid_in.layer_data = tag_q[Depth-1].layer_data;
    skid_in.last_of_job = tag_q[Depth-1].last_of_job;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      if (job_i.layer_enable[layer] && tag_q[Depth-1].data) begin
        skid_in.llr[layer] = llr[layer];
      end
    end
  end

  ckd_skid #(
      .T(lane_llr_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (valid_q[Depth-1]),
      .in_ready_o (skid_ready),
      .in_i       (skid_in),
      .out_valid_o(skid_valid),
      .out_ready_i(llr_ready_i),
      .out_o      (skid_out)
  );

  // unbuilt lanes read as zero
  always_comb begin
    llr_o = '0;
    llr_o.data = skid_out.data;
    llr_o.last_of_job = skid_out.last_of_job;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      llr_o.llr[layer] = skid_out.llr[layer];
      llr_o.layer_data[layer] = skid_out.layer_data[layer];
    end
  end

  assign llr_valid_o = skid_valid;

  // reports
  logic report_idle;

  ckd_llr_report #(
      .Cfg(Cfg)
  ) u_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .job_i         (job_i),
      .active_i      (in_valid),
      .start_valid_i (in_valid && in_data.last_of_job && advance),
      .start_ready_o (report_start_ready),
      .sums_i        (in_data.sums),
      .slope_i       (in_data.slope),
      .report_valid_o(report_valid_o),
      .report_ready_i(report_ready_i),
      .report_o      (report_o),
      .idle_o        (report_idle)
  );

  assign idle_o = (valid_q == '0) && !skid_valid && report_idle;

`ifndef SYNTHESIS
  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("ckd_llr: input transfer changed before it was taken");

  llr_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    llr_valid_o && !llr_ready_i |=> llr_valid_o && $stable(
      llr_o
  ))
  else $error("ckd_llr: output changed while stalled");

  unselected_input_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    !(job_i.dfts ? eq_valid_i : tdec_valid_i))
  else $error("ckd_llr: valid on the input the job does not select");

  // multiplier operands of disabled layers, compared with their values one cycle earlier
  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_held
    logic held_q;

    always_ff @(posedge clk_i) begin
      held_q <= rst_ni && !job_i.layer_enable[layer];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> $stable(
        {
          x0_q[layer],
          sinr0_q[layer],
          g_layer[layer].u_demap.u_product_q,
          g_layer[layer].u_demap.mant_q,
          g_layer[layer].u_demap.u3_q,
          g_layer[layer].u_demap.pair_q,
          g_layer[layer].u_demap.scaled_q,
          g_layer[layer].u_demap.pair_product_q,
          g_layer[layer].u_demap.distance4_q
        }
    ))
    else $error("%m: multiplier operand of a disabled layer moved");
  end

  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_lane_checks
    disabled_layer_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !job_i.layer_enable[layer] |-> (skid_in.llr[layer] == '0))
    else $error("ckd_llr: disabled layer reaches the output");
  end

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> (valid_q == '0) && !u_skid.out_valid_q && !u_skid.skid_valid_q &&
        u_report.idle_o && (u_report.log_valid_q == '0) && (u_report.u_recip.valid_q == '0) &&
        (u_report.cfo_valid_q == '0) && (u_report.cfo_post_q == '0) && !report_valid_o)
  else $error("ckd_llr: idle while an LLR or the report still holds work");
`endif

endmodule
