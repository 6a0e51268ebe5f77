module tb_ram #(
    parameter int unsigned Cases = 13
) (
    input  logic                    clk_i,
    output logic        [Cases-1:0] done_o,
    output int unsigned             errors_o[Cases]
);



  // flops, then sizes that leave part of the last macro row or column unused
  tb_ram_case #(
      .Words(64),
      .Width(32),
      .Name ("ram_sp_64x32")
  ) u_sp_64x32 (
      .clk_i   (clk_i),
      .done_o  (done_o[0]),
      .errors_o(errors_o[0])
  );

  tb_ram_case #(
      .Words(100),
      .Width(100),
      .Name ("ram_sp_100x100")
  ) u_sp_100x100 (
      .clk_i   (clk_i),
      .done_o  (done_o[1]),
      .errors_o(errors_o[1])
  );

  tb_ram_case #(
      .Words(273),
      .Width(512),
      .Name ("ram_sp_273x512")
  ) u_sp_273x512 (
      .clk_i   (clk_i),
      .done_o  (done_o[2]),
      .errors_o(errors_o[2])
  );

  tb_ram_case #(
      .Words(3240),
      .Width(36),
      .Name ("ram_sp_3240x36")
  ) u_sp_3240x36 (
      .clk_i   (clk_i),
      .done_o  (done_o[3]),
      .errors_o(errors_o[3])
  );

  tb_ram_case #(
      .Words(16),
      .Width(2048),
      .Name ("ram_sp_16x2048")
  ) u_sp_16x2048 (
      .clk_i   (clk_i),
      .done_o  (done_o[4]),
      .errors_o(errors_o[4])
  );

  tb_ram_case #(
      .Words(1000),
      .Width(16),
      .Name ("ram_sp_1000x16")
  ) u_sp_1000x16 (
      .clk_i   (clk_i),
      .done_o  (done_o[5]),
      .errors_o(errors_o[5])
  );

  tb_ram_case #(
      .Words(32),
      .Width(64),
      .TwoPort(1'b1),
      .Name("ram_1r1w_32x64")
  ) u_1r1w_32x64 (
      .clk_i   (clk_i),
      .done_o  (done_o[6]),
      .errors_o(errors_o[6])
  );

  tb_ram_case #(
      .Words(100),
      .Width(64),
      .TwoPort(1'b1),
      .Name("ram_1r1w_100x64")
  ) u_1r1w_100x64 (
      .clk_i   (clk_i),
      .done_o  (done_o[7]),
      .errors_o(errors_o[7])
  );

  tb_ram_case #(
      .Words(300),
      .Width(100),
      .TwoPort(1'b1),
      .Name("ram_1r1w_300x100")
  ) u_1r1w_300x100 (
      .clk_i   (clk_i),
      .done_o  (done_o[8]),
      .errors_o(errors_o[8])
  );

  tb_ram_case #(
      .Words(40),
      .Width(256),
      .TwoPort(1'b1),
      .Name("ram_1r1w_40x256")
  ) u_1r1w_40x256 (
      .clk_i   (clk_i),
      .done_o  (done_o[9]),
      .errors_o(errors_o[9])
  );

  tb_ram_case #(
      .Words(546),
      .Width(256),
      .Name ("ram_sp_546x256")
  ) u_sp_546x256 (
      .clk_i   (clk_i),
      .done_o  (done_o[10]),
      .errors_o(errors_o[10])
  );

  tb_ram_case #(
      .Words(1092),
      .Width(512),
      .Name ("ram_sp_1092x512")
  ) u_sp_1092x512 (
      .clk_i   (clk_i),
      .done_o  (done_o[11]),
      .errors_o(errors_o[11])
  );

  tb_ram_case #(
      .Words   (8),
      .Width   (128),
      .TwoPort (1'b1),
      .FlopBits(0),
      .Name    ("ram_1r1w_8x128_macro")
  ) u_1r1w_8x128 (
      .clk_i   (clk_i),
      .done_o  (done_o[12]),
      .errors_o(errors_o[12])
  );

endmodule
