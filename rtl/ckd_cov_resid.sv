module ckd_cov_resid
  import ckd_pkg::*;
#(
    parameter int unsigned NumLayers = MaxLayers,
    parameter int unsigned NumAntennas = MaxAntennas,
    parameter type resid_est_t = ckd_pkg::resid_est_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // valid bits of the input and of stages 0 to 3
    input  logic       [            4:0]                  valid_i,
    input  logic                                          dfts_i,
    input  logic       [  NumLayers-1:0][NumAntennas-1:0] lane_en_i,
    input  logic       [MaxAntennas-1:0]                  antenna_en_i,
    // sc and the stream tags are taken by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  resid_est_t                                    entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cplx16_t    [MaxAntennas-1:0]                  residual_o
);

  localparam int unsigned TermWidth = 18;
  localparam int unsigned SignedWidth = 17;
  localparam int unsigned PartialWidth = TermWidth + 1;
  localparam int unsigned ResidualWidth = 21;
  localparam int unsigned PilotShift = 14;
  localparam logic signed [ResidualWidth-1:0] ResidualMax = ResidualWidth'(32767);
  localparam logic signed [ResidualWidth-1:0] ResidualMin = -ResidualWidth'(32768);

  typedef struct packed {
    logic signed [TermWidth-1:0] im;
    logic signed [TermWidth-1:0] re;
  } term_t;

  typedef struct packed {
    logic signed [PartialWidth-1:0] im;
    logic signed [PartialWidth-1:0] re;
  } partial_t;

  typedef struct packed {
    logic signed [SignedWidth-1:0] re_re;
    logic signed [SignedWidth-1:0] im_im;
    logic signed [SignedWidth-1:0] im_re;
    logic signed [SignedWidth-1:0] re_im;
  } signed_t;

  function automatic logic signed [15:0] saturate16(logic signed [ResidualWidth-1:0] value);
    if (value > ResidualMax) begin
      return 16'sh7fff;
    end else if (value < ResidualMin) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  // stage 0: operands, unused lanes hold
  cplx16_t [NumAntennas-1:0] y0_q;
  cplx16_t [NumLayers-1:0][NumAntennas-1:0] estimate_q;
  pilot_qpsk_t [NumLayers-1:0] pilot0_q;
  cplx16_t seq_q;

  always_ff @(posedge clk_i) begin
    if (valid_i[0]) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          y0_q[a] <= entry_i.re.y[a];
        end
      end
      for (int unsigned l = 0; l < NumLayers; l++) begin
        for (int unsigned a = 0; a < NumAntennas; a++) begin
          if (lane_en_i[l][a] && entry_i.re.pilot[l].present) begin
            estimate_q[l][a] <= entry_i.h[l][a];
          end
        end
        pilot0_q[l] <= entry_i.re.pilot[l];
      end
      if (dfts_i) begin
        seq_q <= entry_i.re.seq_value;
      end
    end
  end

  // stage 1: QPSK pilot signs
  signed_t [NumLayers-1:0][NumAntennas-1:0] signed1_q;
  pilot_qpsk_t [NumLayers-1:0] pilot1_q;
  cplx16_t [NumAntennas-1:0] y1_q;

  for (genvar l = 0; l < NumLayers; l++) begin : g_sign
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      logic signed [SignedWidth-1:0] re;
      logic signed [SignedWidth-1:0] im;
      signed_t value;

      assign re = SignedWidth'(estimate_q[l][a].i);
      assign im = SignedWidth'(estimate_q[l][a].q);
      assign value.re_re = pilot0_q[l].neg_i ? -re : re;
      assign value.im_im = pilot0_q[l].neg_q ? -im : im;
      assign value.im_re = pilot0_q[l].neg_i ? -im : im;
      assign value.re_im = pilot0_q[l].neg_q ? -re : re;

      always_ff @(posedge clk_i) begin
        if (valid_i[1] && lane_en_i[l][a] && pilot0_q[l].present && !dfts_i) begin
          signed1_q[l][a] <= value;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[1]) begin
      pilot1_q <= pilot0_q;
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          y1_q[a] <= y0_q[a];
        end
      end
    end
  end

  // sequence pilot of a transform-precoded job, layer 0 only
  logic [NumAntennas-1:0][2*TermWidth-1:0] seq_term;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_seq
    logic seq_en;

    assign seq_en = dfts_i && lane_en_i[0][a] && (valid_i[1] || valid_i[2]);

    ckd_cmul #(
        .AWidth  (16),
        .BWidth  (16),
        .OutWidth(TermWidth),
        .Shift   (PilotShift)
    ) u_seq_cmul (
        .clk_i (clk_i),
        .en_i  (seq_en),
        .conj_i(1'b0),
        .a_i   (estimate_q[0][a]),
        .b_i   (seq_q),
        .p_o   (seq_term[a])
    );
  end

  // stage 2: pilot terms
  term_t [NumLayers-1:0][NumAntennas-1:0] term2_q;
  logic [NumLayers-1:0] present2_q;
  cplx16_t [NumAntennas-1:0] y2_q;

  for (genvar l = 0; l < NumLayers; l++) begin : g_term
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      always_ff @(posedge clk_i) begin
        if (valid_i[2] && lane_en_i[l][a] && pilot1_q[l].present && !dfts_i) begin
          term2_q[l][a].re <= TermWidth'(signed1_q[l][a].re_re) - TermWidth'(signed1_q[l][a].im_im);
          term2_q[l][a].im <= TermWidth'(signed1_q[l][a].im_re) + TermWidth'(signed1_q[l][a].re_im);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[2]) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        present2_q[l] <= pilot1_q[l].present;
      end
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          y2_q[a] <= y1_q[a];
        end
      end
    end
  end

  // stage 3: sums over layer pairs, disabled lanes forced to zero
  term_t [NumLayers-1:0][NumAntennas-1:0] term_masked;
  partial_t [NumAntennas-1:0][1:0] partial;
  partial_t [NumAntennas-1:0][1:0] partial3_q;
  cplx16_t [NumAntennas-1:0] y3_q;

  always_comb begin
    for (int unsigned l = 0; l < NumLayers; l++) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (!(lane_en_i[l][a] && present2_q[l])) begin
          term_masked[l][a] = '0;
        end else if (dfts_i) begin
          term_masked[l][a] = (l == 0) ? seq_term[a] : '0;
        end else begin
          term_masked[l][a] = term2_q[l][a];
        end
      end
    end
  end

  always_comb begin
    partial = '0;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      for (int unsigned l = 0; l < NumLayers; l++) begin
        partial[a][l/2].re = partial[a][l/2].re + PartialWidth'(term_masked[l][a].re);
        partial[a][l/2].im = partial[a][l/2].im + PartialWidth'(term_masked[l][a].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[3]) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        if (antenna_en_i[a]) begin
          partial3_q[a] <= partial[a];
          y3_q[a] <= y2_q[a];
        end
      end
    end
  end

  // stage 4: residual
  logic signed [NumAntennas-1:0][ResidualWidth-1:0] residual_re;
  logic signed [NumAntennas-1:0][ResidualWidth-1:0] residual_im;
  cplx16_t [MaxAntennas-1:0] residual4_q;

  always_comb begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      residual_re[a] = ResidualWidth'(y3_q[a].i) - ResidualWidth'(partial3_q[a][0].re)
          - ResidualWidth'(partial3_q[a][1].re);
      residual_im[a] = ResidualWidth'(y3_q[a].q) - ResidualWidth'(partial3_q[a][0].im)
          - ResidualWidth'(partial3_q[a][1].im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i[4]) begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        if (a >= NumAntennas) begin
          residual4_q[a] <= '0;
        end else if (antenna_en_i[a]) begin
          residual4_q[a].i <= saturate16($signed(residual_re[a]));
          residual4_q[a].q <= saturate16($signed(residual_im[a]));
        end
      end
    end
  end

  assign residual_o = residual4_q;

`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLayers; l++) begin : g_term_check
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      disabled_term_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[3] && !lane_en_i[l][a] |-> term_masked[l][a] == '0)
      else $error("ckd_cov_resid: disabled lane %0d/%0d contributes", l, a);
    end
  end

`endif

endmodule
