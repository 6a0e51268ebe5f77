module tb_arith #(
    parameter int unsigned Cases = 14
) (
    input  logic                    clk_i,
    output logic        [Cases-1:0] done_o,
    output int unsigned             errors_o[Cases]
);



  tb_cmul_case #(
      .AWidth(16),
      .BWidth(16),
      .OutWidth(16),
      .Shift(15),
      .Name("cmul_a")
  ) u_cmul_a (
      .clk_i   (clk_i),
      .done_o  (done_o[0]),
      .errors_o(errors_o[0])
  );

  tb_cmul_case #(
      .AWidth(12),
      .BWidth(18),
      .OutWidth(20),
      .Shift(10),
      .Name("cmul_b")
  ) u_cmul_b (
      .clk_i   (clk_i),
      .done_o  (done_o[1]),
      .errors_o(errors_o[1])
  );

  tb_cmul_case #(
      .AWidth(16),
      .BWidth(16),
      .OutWidth(24),
      .Shift(0),
      .Name("cmul_c")
  ) u_cmul_c (
      .clk_i   (clk_i),
      .done_o  (done_o[2]),
      .errors_o(errors_o[2])
  );

  tb_sincos_case #(
      .Name("sincos")
  ) u_sincos (
      .clk_i   (clk_i),
      .done_o  (done_o[3]),
      .errors_o(errors_o[3])
  );

  tb_cordic_case #(
      .Width (16),
      .Rotate(1'b0),
      .Name  ("cordic_vector16")
  ) u_cordic_vector16 (
      .clk_i   (clk_i),
      .done_o  (done_o[4]),
      .errors_o(errors_o[4])
  );

  tb_cordic_case #(
      .Width (16),
      .Rotate(1'b1),
      .Name  ("cordic_rotate16")
  ) u_cordic_rotate16 (
      .clk_i   (clk_i),
      .done_o  (done_o[5]),
      .errors_o(errors_o[5])
  );

  tb_cordic_case #(
      .Width (20),
      .Rotate(1'b0),
      .Name  ("cordic_vector20")
  ) u_cordic_vector20 (
      .clk_i   (clk_i),
      .done_o  (done_o[6]),
      .errors_o(errors_o[6])
  );

  tb_cordic_case #(
      .Width (16),
      .Rotate(1'b0),
      .Folded(1'b1),
      .Name  ("cordic_folded16"),
      .File  ("cordic_vector16")
  ) u_cordic_folded16 (
      .clk_i   (clk_i),
      .done_o  (done_o[13]),
      .errors_o(errors_o[13])
  );

  tb_recip_case #(
      .Name("recip")
  ) u_recip (
      .clk_i   (clk_i),
      .done_o  (done_o[7]),
      .errors_o(errors_o[7])
  );

  tb_lzc_case #(
      .Width(32),
      .Name ("lzc32")
  ) u_lzc32 (
      .clk_i   (clk_i),
      .done_o  (done_o[8]),
      .errors_o(errors_o[8])
  );

  tb_lzc_case #(
      .Width(24),
      .Name ("lzc24")
  ) u_lzc24 (
      .clk_i   (clk_i),
      .done_o  (done_o[9]),
      .errors_o(errors_o[9])
  );

  tb_lzc_case #(
      .Width(5),
      .Name ("lzc5")
  ) u_lzc5 (
      .clk_i   (clk_i),
      .done_o  (done_o[10]),
      .errors_o(errors_o[10])
  );

  tb_round_robin_case #(
      .Count(4),
      .Name ("round_robin4")
  ) u_round_robin4 (
      .clk_i   (clk_i),
      .done_o  (done_o[11]),
      .errors_o(errors_o[11])
  );

  tb_round_robin_case #(
      .Count(2),
      .Name ("round_robin2")
  ) u_round_robin2 (
      .clk_i   (clk_i),
      .done_o  (done_o[12]),
      .errors_o(errors_o[12])
  );

endmodule
