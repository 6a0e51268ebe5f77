// non-default parameter sets of the leaves, for lint only
module lint_leaves (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] in_i,
    output logic [63:0] out_o
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [59:0] value;
  } payload_t;

  logic [99:0] ram_sp_rdata;
  logic [35:0] ram_tail_rdata;
  logic [99:0] ram_1r1w_rdata;
  payload_t fifo_out;
  logic fifo_valid;
  logic fifo_ready;
  logic [7:0] fifo_count;
  logic [47:0] cmul_product;
  logic [21:0] cordic_x;
  logic [21:0] cordic_y;
  logic [15:0] cordic_z;
  logic cordic_valid;
  logic cordic_busy;
  logic [4:0] lzc_count;
  logic lzc_zero;
  logic [1:0] small_fifo_ready;
  logic [1:0] small_fifo_valid;
  logic [1:0] small_fifo_out;
  logic sync_rst_n;

  ckd_ram_sp #(
      .Words(100),
      .Width(100)
  ) u_ram_sp (
      .clk_i  (clk_i),
      .req_i  (in_i[0]),
      .we_i   (in_i[1]),
      .addr_i (in_i[8:2]),
      .wdata_i({in_i[63:28], in_i}),
      .rdata_o(ram_sp_rdata)
  );

  ckd_ram_sp #(
      .Words(3240),
      .Width(36)
  ) u_ram_tail (
      .clk_i  (clk_i),
      .req_i  (in_i[0]),
      .we_i   (in_i[1]),
      .addr_i (in_i[13:2]),
      .wdata_i(in_i[49:14]),
      .rdata_o(ram_tail_rdata)
  );

  ckd_ram_1r1w #(
      .Words(300),
      .Width(100)
  ) u_ram_1r1w (
      .clk_i    (clk_i),
      .wr_en_i  (in_i[0]),
      .wr_addr_i(in_i[10:2]),
      .wr_data_i({in_i[63:28], in_i}),
      .rd_en_i  (in_i[1]),
      .rd_addr_i(in_i[19:11]),
      .rd_data_o(ram_1r1w_rdata)
  );

  ckd_fifo #(
      .T    (payload_t),
      .Depth(200)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (in_i[2]),
      .in_valid_i (in_i[0]),
      .in_ready_o (fifo_ready),
      .in_i       (payload_t'(in_i)),
      .out_valid_o(fifo_valid),
      .out_ready_i(in_i[1]),
      .out_o      (fifo_out),
      .count_o    (fifo_count)
  );

  ckd_cmul #(
      .AWidth  (12),
      .BWidth  (18),
      .OutWidth(24),
      .Shift   (0)
  ) u_cmul (
      .clk_i (clk_i),
      .en_i  (in_i[0]),
      .conj_i(in_i[1]),
      .a_i   (in_i[23:0]),
      .b_i   (in_i[63:28]),
      .p_o   (cmul_product)
  );

  ckd_cordic #(
      .Width (20),
      .Rotate(1'b1)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (in_i[0]),
      .flush_i(in_i[62]),
      .valid_i(in_i[1]),
      .x_i    (in_i[21:2]),
      .y_i    (in_i[41:22]),
      .z_i    (in_i[57:42]),
      .valid_o(cordic_valid),
      .x_o    (cordic_x),
      .y_o    (cordic_y),
      .z_o    (cordic_z),
      .busy_o (cordic_busy)
  );

  ckd_lzc #(
      .Width(24)
  ) u_lzc (
      .value_i(in_i[23:0]),
      .count_o(lzc_count),
      .zero_o (lzc_zero)
  );

  for (genvar depth = 1; depth <= 2; depth++) begin : g_small_fifo
    logic [$clog2(depth+1)-1:0] count;

    ckd_fifo #(
        .T    (logic),
        .Depth(depth)
    ) u_small_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (in_i[2]),
        .in_valid_i (in_i[0]),
        .in_ready_o (small_fifo_ready[depth-1]),
        .in_i       (in_i[3]),
        .out_valid_o(small_fifo_valid[depth-1]),
        .out_ready_i(in_i[1]),
        .out_o      (small_fifo_out[depth-1]),
        .count_o    (count)
    );
  end

  ckd_rst_sync #(
      .Stages(3)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sync_rst_n)
  );

  // every output reaches out_o, so nothing is left unused
  logic [447:0] collected;

  assign collected = {
    ram_sp_rdata,
    ram_tail_rdata,
    ram_1r1w_rdata,
    fifo_count,
    fifo_valid,
    fifo_ready,
    cmul_product,
    64'(fifo_out),
    cordic_x,
    cordic_y,
    cordic_z,
    cordic_valid,
    cordic_busy,
    lzc_count,
    lzc_zero,
    small_fifo_ready,
    small_fifo_valid,
    small_fifo_out,
    g_small_fifo[1].count,
    g_small_fifo[2].count,
    sync_rst_n,
    12'd0
  };

  always_comb begin
    out_o = '0;
    for (int unsigned word = 0; word < 7; word++) begin
      out_o = out_o ^ collected[64*word+:64];
    end
  end

endmodule
