module ckd_wgt_cmul_wide #(
    parameter int unsigned AWidth = 24,
    parameter int unsigned BWidth = 32,
    parameter int unsigned MulStages = 3
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          valid_i,
    input  logic                          conj_i,
    input  logic signed [     AWidth-1:0] a_re_i,
    input  logic signed [     AWidth-1:0] a_im_i,
    input  logic signed [     BWidth-1:0] b_re_i,
    input  logic signed [     BWidth-1:0] b_im_i,
    output logic signed [AWidth+BWidth:0] re_o,
    output logic signed [AWidth+BWidth:0] im_o
);

  localparam int unsigned ProductWidth = AWidth + BWidth;
  localparam int unsigned MulLatency = MulStages;

  logic signed [ProductWidth-1:0] re_re;
  logic signed [ProductWidth-1:0] im_im;
  logic signed [ProductWidth-1:0] im_re;
  logic signed [ProductWidth-1:0] re_im;
  logic [MulLatency-1:0] valid_q;
  logic product_valid;
  logic [MulLatency-1:0] conj_q;
  logic signed [ProductWidth:0] re_q;
  logic signed [ProductWidth:0] im_q;

  ckd_wgt_mul #(
      .AWidth(AWidth),
      .BWidth(BWidth),
      .Stages(MulStages)
  ) u_re_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(valid_i),
      .a_i    (a_re_i),
      .b_i    (b_re_i),
      .p_o    (re_re)
  );

  ckd_wgt_mul #(
      .AWidth(AWidth),
      .BWidth(BWidth),
      .Stages(MulStages)
  ) u_im_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(valid_i),
      .a_i    (a_im_i),
      .b_i    (b_im_i),
      .p_o    (im_im)
  );

  ckd_wgt_mul #(
      .AWidth(AWidth),
      .BWidth(BWidth),
      .Stages(MulStages)
  ) u_im_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(valid_i),
      .a_i    (a_im_i),
      .b_i    (b_re_i),
      .p_o    (im_re)
  );

  ckd_wgt_mul #(
      .AWidth(AWidth),
      .BWidth(BWidth),
      .Stages(MulStages)
  ) u_re_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .valid_i(valid_i),
      .a_i    (a_re_i),
      .b_i    (b_im_i),
      .p_o    (re_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MulLatency-2:0], valid_i};
    end
  end

  assign product_valid = valid_q[MulLatency-1];

  // the conjugate select travels with the products
  always_ff @(posedge clk_i) begin
    conj_q <= {conj_q[MulLatency-2:0], conj_i};
  end

  // complex sum, one stage after the products
  always_ff @(posedge clk_i) begin
    if (product_valid) begin
      if (conj_q[MulLatency-1]) begin
        re_q <= (ProductWidth + 1)'(re_re) + (ProductWidth + 1)'(im_im);
        im_q <= (ProductWidth + 1)'(im_re) - (ProductWidth + 1)'(re_im);
      end else begin
        re_q <= (ProductWidth + 1)'(re_re) - (ProductWidth + 1)'(im_im);
        im_q <= (ProductWidth + 1)'(im_re) + (ProductWidth + 1)'(re_im);
      end
    end
  end

  assign re_o = re_q;
  assign im_o = im_q;

`ifndef SYNTHESIS
  conj_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(conj_i))
  else $error("ckd_wgt_cmul_wide: conjugate select unknown on a valid op");
`endif

endmodule
