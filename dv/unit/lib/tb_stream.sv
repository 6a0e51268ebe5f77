module tb_stream #(
    parameter int unsigned Cases = 7
) (
    input  logic                    clk_i,
    output logic        [Cases-1:0] done_o,
    output int unsigned             errors_o[Cases]
);

  typedef struct packed {
    logic [3:0]  tag;
    logic        last;
    logic [18:0] value;
  } small_t;



  tb_stream_case #(
      .T(small_t),
      .Depth(1),
      .Name("fifo_depth1")
  ) u_fifo_depth1 (
      .clk_i   (clk_i),
      .done_o  (done_o[0]),
      .errors_o(errors_o[0])
  );

  tb_stream_case #(
      .T(small_t),
      .Depth(2),
      .Name("fifo_depth2")
  ) u_fifo_depth2 (
      .clk_i   (clk_i),
      .done_o  (done_o[1]),
      .errors_o(errors_o[1])
  );

  tb_stream_case #(
      .T(small_t),
      .Depth(5),
      .Name("fifo_depth5")
  ) u_fifo_depth5 (
      .clk_i   (clk_i),
      .done_o  (done_o[2]),
      .errors_o(errors_o[2])
  );

  tb_stream_case #(
      .T(logic [63:0]),
      .Depth(100),
      .Name("fifo_ram_100x64")
  ) u_fifo_ram_100x64 (
      .clk_i   (clk_i),
      .done_o  (done_o[3]),
      .errors_o(errors_o[3])
  );

  tb_stream_case #(
      .T(logic [39:0]),
      .Depth(200),
      .Name("fifo_ram_200x40")
  ) u_fifo_ram_200x40 (
      .clk_i   (clk_i),
      .done_o  (done_o[4]),
      .errors_o(errors_o[4])
  );

  tb_stream_case #(
      .T(small_t),
      .Skid(1'b1),
      .Name("skid_struct")
  ) u_skid_struct (
      .clk_i   (clk_i),
      .done_o  (done_o[5]),
      .errors_o(errors_o[5])
  );

  tb_stream_case #(
      .T(logic [255:0]),
      .Skid(1'b1),
      .Name("skid_256")
  ) u_skid_256 (
      .clk_i   (clk_i),
      .done_o  (done_o[6]),
      .errors_o(errors_o[6])
  );

endmodule
