module tb_lib;

  localparam int unsigned ArithCases = 14;
  localparam int unsigned StreamCases = 7;
  localparam int unsigned RamCases = 13;
  localparam int unsigned ClockCases = 2;
  localparam int unsigned Cases = ArithCases + StreamCases + RamCases + ClockCases;

  logic clk;
  logic [ArithCases-1:0] arith_done;
  logic [StreamCases-1:0] stream_done;
  logic [RamCases-1:0] ram_done;
  logic [ClockCases-1:0] clock_done;
  int unsigned arith_errors[ArithCases];
  int unsigned stream_errors[StreamCases];
  int unsigned ram_errors[RamCases];
  int unsigned clock_errors[ClockCases];
  logic [Cases-1:0] done;
  int unsigned errors[Cases];

  initial clk = 1'b0;

  always #5 clk = ~clk;

  tb_arith u_arith (
      .clk_i   (clk),
      .done_o  (arith_done),
      .errors_o(arith_errors)
  );

  tb_stream u_stream (
      .clk_i   (clk),
      .done_o  (stream_done),
      .errors_o(stream_errors)
  );

  tb_ram u_ram (
      .clk_i   (clk),
      .done_o  (ram_done),
      .errors_o(ram_errors)
  );

  tb_clock u_clock (
      .done_o  (clock_done),
      .errors_o(clock_errors)
  );

  assign done = {clock_done, ram_done, stream_done, arith_done};

  always_comb begin
    for (int unsigned i = 0; i < ArithCases; i++) errors[i] = arith_errors[i];
    for (int unsigned i = 0; i < StreamCases; i++) errors[ArithCases+i] = stream_errors[i];
    for (int unsigned i = 0; i < RamCases; i++) errors[ArithCases+StreamCases+i] = ram_errors[i];
    for (int unsigned i = 0; i < ClockCases; i++) begin
      errors[ArithCases+StreamCases+RamCases+i] = clock_errors[i];
    end
  end

  tb_finish #(
      .Cases(Cases),
      .TimeoutCycles(200000)
  ) u_finish (
      .clk_i   (clk),
      .done_i  (done),
      .errors_i(errors)
  );

endmodule
