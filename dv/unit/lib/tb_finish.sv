module tb_finish #(
    parameter int unsigned Cases = 1,
    parameter int unsigned TimeoutCycles = 100000
) (
    input logic                    clk_i,
    input logic        [Cases-1:0] done_i,
    input int unsigned             errors_i[Cases]
);

  int unsigned cycles;

  initial cycles = 0;

  // every case must report, and a silent one counts as failed
  always @(posedge clk_i) begin
    int unsigned failed;
    cycles <= cycles + 1;
    if (&done_i || cycles == TimeoutCycles) begin
      failed = 0;
      for (int unsigned i = 0; i < Cases; i++) begin
        if (!done_i[i]) begin
          $display("FAIL case %0d: no result after %0d cycles", i, cycles);
          failed++;
        end else if (errors_i[i] != 0) begin
          failed++;
        end
      end
      if (failed != 0) begin
        $fatal(1, "%0d of %0d cases failed", failed, Cases);
      end
      $display("all %0d cases passed", Cases);
      $finish;
    end
  end

endmodule
