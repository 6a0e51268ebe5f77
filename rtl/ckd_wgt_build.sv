module ckd_wgt_build
  import ckd_pkg::*;
  import ckd_wgt_pkg::*;
#(
    parameter type chan_rsp_t = ckd_pkg::chan_rsp_t,
    parameter type cov_rsp_t  = ckd_pkg::cov_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    // only the fields of this stage are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                      job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    // slope, sums and first are taken in the unit top
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_rsp_t                 chan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cov_rsp_t                  cov_i,
    input  tag_t                      tag_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output solve_t                    out_o,
    output logic                      h_valid_o,
    output logic      [          1:0] h_row_o,
    output cplx16_t   [MaxLayers-1:0] h_o,
    output logic                      busy_o
);

  localparam int unsigned Entries = Size + OffEntries;
  localparam int unsigned ScaleStep = 0;
  localparam int unsigned ScaleLatency = 3;
  localparam int unsigned ProductStep = ScaleStep + Size + ScaleLatency;
  localparam int unsigned ProductLatency = 2;
  localparam int unsigned MaxStep = ProductStep + Entries + ProductLatency + 1;
  localparam int unsigned ExpStep = MaxStep + 1;
  localparam int unsigned NormStep = ExpStep + 1;
  localparam int unsigned Steps = NormStep + 1;
  localparam int unsigned StoreStep = ScaleStep + ScaleLatency + Size;
  localparam int unsigned StepWidth = unsigned'($clog2(Steps + 1));
  localparam int unsigned AWidth = 40;
  localparam int unsigned ProductWidth = 33;
  localparam int unsigned HalfWidth = ProductWidth + 1;
  localparam int unsigned ShiftWidth = 7;
  localparam int unsigned MaxLeft = 30;
  localparam int unsigned LzcWidth = unsigned'($clog2(AWidth + 1));

  typedef struct packed {
    logic signed [AWidth-1:0] im;
    logic signed [AWidth-1:0] re;
  } c40_acc_t;

  typedef struct packed {
    logic signed [HalfWidth-1:0] im;
    logic signed [HalfWidth-1:0] re;
  } half_t;

  // lower triangle in build order: (0,0) (1,0) (1,1) (2,0) (2,1) (2,2) (3,0) (3,1) (3,2) (3,3)
  localparam logic [Entries-1:0][1:0] RowOf = {
    2'd3, 2'd3, 2'd3, 2'd3, 2'd2, 2'd2, 2'd2, 2'd1, 2'd1, 2'd0
  };
  localparam logic [Entries-1:0][1:0] ColOf = {
    2'd3, 2'd2, 2'd1, 2'd0, 2'd2, 2'd1, 2'd0, 2'd1, 2'd0, 2'd0
  };

  logic load;
  logic run;
  logic [StepWidth-1:0] step;
  solve_t ctx_q;
  cplx16_t [MaxAntennas-1:0] h_q[MaxLayers];
  cplx16_t [MaxLayers-1:0][MaxAntennas-1:0] hp_q;
  logic [Size-1:0][DiagWidth-1:0] r_diag_q;
  c32_t [OffEntries-1:0] r_off_q;
  logic [ScaleWidth-1:0] scale_q;
  c40_acc_t [Entries-1:0] a_q;
  half_t [1:0] half_q;
  logic [AWidth-1:0] largest_q;
  logic signed [NormWidth-1:0] t_q;
  logic [LzcWidth-1:0] leading;
  logic largest_zero;

  ckd_wgt_ctrl #(
      .Steps(Steps)
  ) u_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .load_o     (load),
      .run_o      (run),
      .step_o     (step),
      .busy_o     (busy_o)
  );

  // data scale g in UQ2.15, registered so that it does not feed the h multiply directly
  always_ff @(posedge clk_i) begin
    if (load) begin
      logic [33:0] scaled;
      scaled = (34'(job_i.dmrs_scale) * 34'd46341 + 34'd16384) >> 15;
      scale_q <= (scaled > 34'h1ffff) ? ScaleWidth'(17'h1ffff) : scaled[ScaleWidth-1:0];
    end
  end

  // capture the responses
  always_ff @(posedge clk_i) begin
    if (load) begin
      hp_q <= chan_i.h;
      for (int unsigned a = 0; a < Size; a++) begin
        r_diag_q[a] <= cov_i.diag[a];
      end
      for (int unsigned n = 0; n < OffEntries; n++) begin
        r_off_q[n].re <= cov_i.offdiag[n][31:0];
        r_off_q[n].im <= cov_i.offdiag[n][63:32];
      end
    end
  end

  // h scaled by g, per layer lane
  for (genvar l = 0; l < MaxLayers; l++) begin : g_scale
    logic issue;
    logic [1:0] antenna;
    logic valid;
    logic signed [33:0] product_re;
    logic signed [33:0] product_im;
    logic signed [15:0] scaled_re;
    logic signed [15:0] scaled_im;
    logic [1:0] antenna_out;

    assign issue = run && (step < StepWidth'(ScaleStep + Size)) && job_i.layer_enable[l] &&
        job_i.antenna_enable[antenna];
    assign antenna = step[1:0];
    assign antenna_out = 2'(step - StepWidth'(ScaleLatency));
    assign valid = run && (step >= StepWidth'(ScaleStep + ScaleLatency)) &&
        (step < StepWidth'(ScaleStep + ScaleLatency + Size)) && job_i.layer_enable[l];

    ckd_wgt_mul #(
        .AWidth(16),
        .BWidth(18)
    ) u_re (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(issue),
        .a_i    (hp_q[l][antenna].i),
        .b_i    ({1'b0, scale_q}),
        .p_o    (product_re)
    );

    ckd_wgt_mul #(
        .AWidth(16),
        .BWidth(18)
    ) u_im (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .valid_i(issue),
        .a_i    (hp_q[l][antenna].q),
        .b_i    ({1'b0, scale_q}),
        .p_o    (product_im)
    );

    ckd_wgt_shift #(
        .InWidth   (34),
        .OutWidth  (16),
        .ShiftWidth(6),
        .MaxLeft   (0)
    ) u_round_re (
        .value_i(product_re),
        .shift_i(6'sd15),
        .value_o(scaled_re)
    );

    ckd_wgt_shift #(
        .InWidth   (34),
        .OutWidth  (16),
        .ShiftWidth(6),
        .MaxLeft   (0)
    ) u_round_im (
        .value_i(product_im),
        .shift_i(6'sd15),
        .value_o(scaled_im)
    );

    always_ff @(posedge clk_i) begin
      if (load) begin
        h_q[l] <= '0;
      end else if (valid && job_i.antenna_enable[antenna_out]) begin
        h_q[l][antenna_out].i <= scaled_re;
        h_q[l][antenna_out].q <= scaled_im;
      end
    end
  end

  // h times h^H, one product per layer lane and entry
  logic [MaxLayers-1:0][2*ProductWidth-1:0] product;
  logic [3:0] entry_issue;
  logic [3:0] entry_out;

  assign entry_issue =
      (step >= StepWidth'(ProductStep) && step < StepWidth'(ProductStep + Entries)) ?
      4'(step - StepWidth'(ProductStep)) : 4'(Entries - 1);
  assign entry_out = 4'(step - StepWidth'(ProductStep + ProductLatency + 1));

  for (genvar l = 0; l < MaxLayers; l++) begin : g_product
    ckd_cmul #(
        .AWidth  (16),
        .BWidth  (16),
        .OutWidth(ProductWidth),
        .Shift   (0)
    ) u_cmul (
        .clk_i (clk_i),
        .en_i  (run && job_i.layer_enable[l]),
        .conj_i(1'b1),
        .a_i   (h_q[l][RowOf[entry_issue]]),
        .b_i   (h_q[l][ColOf[entry_issue]]),
        .p_o   (product[l])
    );
  end

  // disabled layer lanes are cut at the adder inputs
  logic [MaxLayers-1:0][2*ProductWidth-1:0] product_masked;

  always_comb begin
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      product_masked[l] = job_i.layer_enable[l] ? product[l] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run) begin
      half_q[0].re <= HalfWidth'($signed(
          product_masked[0][ProductWidth-1:0]
      )) + HalfWidth'($signed(
          product_masked[1][ProductWidth-1:0]
      ));
      half_q[0].im <= HalfWidth'($signed(
          product_masked[0][2*ProductWidth-1:ProductWidth]
      )) + HalfWidth'($signed(
          product_masked[1][2*ProductWidth-1:ProductWidth]
      ));
      half_q[1].re <= HalfWidth'($signed(
          product_masked[2][ProductWidth-1:0]
      )) + HalfWidth'($signed(
          product_masked[3][ProductWidth-1:0]
      ));
      half_q[1].im <= HalfWidth'($signed(
          product_masked[2][2*ProductWidth-1:ProductWidth]
      )) + HalfWidth'($signed(
          product_masked[3][2*ProductWidth-1:ProductWidth]
      ));
    end
  end

  // plus 64 R of the used antennas
  logic signed [DiagWidth-1:0] r_re;
  logic signed [DiagWidth-1:0] r_im;
  logic [1:0] row_out;
  logic [1:0] col_out;

  assign row_out = RowOf[entry_out];
  assign col_out = ColOf[entry_out];

  always_comb begin
    r_re = '0;
    r_im = '0;
    if (job_i.antenna_enable[row_out] && job_i.antenna_enable[col_out]) begin
      if (row_out == col_out) begin
        r_re = r_diag_q[row_out];
      end else begin
        r_re = r_off_q[off_index(row_out, col_out)].re;
        r_im = -r_off_q[off_index(row_out, col_out)].im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run && step >= StepWidth'(ProductStep + ProductLatency + 1) &&
        step < StepWidth'(ProductStep + ProductLatency + 1 + Entries)) begin
      a_q[entry_out].re <= AWidth'(half_q[0].re) + AWidth'(half_q[1].re) + (AWidth'(r_re) <<< 6);
      a_q[entry_out].im <= (row_out == col_out) ? '0 :
          AWidth'(half_q[0].im) + AWidth'(half_q[1].im) + (AWidth'(r_im) <<< 6);
    end
  end

  // normalisation exponent from the largest diagonal
  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(MaxStep)) begin
      logic [AWidth-1:0] upper;
      logic [AWidth-1:0] lower;
      upper = (a_q[0].re > a_q[2].re) ? a_q[0].re : a_q[2].re;
      lower = (a_q[5].re > a_q[9].re) ? a_q[5].re : a_q[9].re;
      largest_q <= (upper > lower) ? upper : lower;
    end
  end

  ckd_lzc #(
      .Width(AWidth)
  ) u_lzc (
      .value_i(largest_q),
      .count_o(leading),
      .zero_o (largest_zero)
  );

  always_ff @(posedge clk_i) begin
    if (run && step == StepWidth'(ExpStep)) begin
      t_q <= largest_zero ? -NormWidth'(15) :
          $signed(NormWidth'(AWidth) - NormWidth'(leading) - NormWidth'(29)) >>> 1;
    end
  end

  // lower triangle of A scaled by 2^-2t
  logic [Entries-1:0][DiagWidth-1:0] norm_re;
  logic [Entries-1:0][DiagWidth-1:0] norm_im;

  for (genvar n = 0; n < Entries; n++) begin : g_norm
    ckd_wgt_shift #(
        .InWidth   (AWidth),
        .OutWidth  (DiagWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (MaxLeft)
    ) u_re (
        .value_i(a_q[n].re),
        .shift_i(ShiftWidth'(t_q) <<< 1),
        .value_o(norm_re[n])
    );

    ckd_wgt_shift #(
        .InWidth   (AWidth),
        .OutWidth  (DiagWidth),
        .ShiftWidth(ShiftWidth),
        .MaxLeft   (MaxLeft)
    ) u_im (
        .value_i(a_q[n].im),
        .shift_i(ShiftWidth'(t_q) <<< 1),
        .value_o(norm_im[n])
    );
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      ctx_q.tag <= tag_i;
      ctx_q.h   <= '0;
      for (int unsigned l = 0; l < MaxLayers; l++) begin
        ctx_q.cfo[l] <= job_i.layer_enable[l] ? chan_i.cfo[l] : '0;
      end
      ctx_q.lq <= '0;
      ctx_q.y <= '0;
      ctx_q.b <= '0;
      ctx_q.zq <= '0;
      ctx_q.xq <= '0;
      ctx_q.beta <= '0;
    end else if (run && step == StepWidth'(NormStep)) begin
      ctx_q.t <= t_q;
      for (int unsigned n = 0; n < Entries; n++) begin
        if (RowOf[n] == ColOf[n]) begin
          ctx_q.diag[RowOf[n]] <= norm_re[n];
        end else begin
          ctx_q.off[off_index(RowOf[n], ColOf[n])].re <= norm_re[n];
          ctx_q.off[off_index(RowOf[n], ColOf[n])].im <= norm_im[n];
        end
      end
    end
  end

  assign out_o = ctx_q;

  // h goes to the channel buffer one antenna row per step, since only the
  // forward substitution reads it
  assign h_valid_o = run && (step >= StepWidth'(StoreStep)) && (step < StepWidth'(StoreStep + Size));
  assign h_row_o = 2'(step - StepWidth'(StoreStep));

  always_comb begin
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      h_o[l] = h_q[l][h_row_o];
    end
  end

`ifndef SYNTHESIS
  disabled_layer_contributes_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run |-> (product_masked[0] == '0 || job_i.layer_enable[0]) &&
            (product_masked[1] == '0 || job_i.layer_enable[1]) &&
            (product_masked[2] == '0 || job_i.layer_enable[2]) &&
            (product_masked[3] == '0 || job_i.layer_enable[3]))
  else $error("ckd_wgt_build: a disabled layer reached the sum");

  disabled_antenna_contributes_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step >= StepWidth'(ProductStep + ProductLatency + 1) &&
    step < StepWidth'(ProductStep + ProductLatency + 1 + Entries) &&
    !(job_i.antenna_enable[row_out] && job_i.antenna_enable[col_out]) |->
      half_q[0] == '0 && half_q[1] == '0 && r_re == '0 && r_im == '0)
  else $error("ckd_wgt_build: a disabled antenna reached the sum");

  diagonal_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(MaxStep) |->
      !a_q[0].re[AWidth-1] && !a_q[2].re[AWidth-1] && !a_q[5].re[AWidth-1] && !a_q[9].re[AWidth-1])
  else $error("ckd_wgt_build: negative diagonal");

  exponent_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && step == StepWidth'(NormStep) |-> t_q >= -NormWidth'(15) && t_q <= NormWidth'(4))
  else $error("ckd_wgt_build: normalisation exponent out of range");

  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> $stable(
      out_o
  ))
  else $error("ckd_wgt_build: result changed before it was taken");
`endif

endmodule
