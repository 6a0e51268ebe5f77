module tb_clock (
    output logic [1:0] done_o,
    output int unsigned errors_o[2]
);

  localparam int unsigned Cycles = 4000;
  localparam int unsigned Period = 10;

  logic clk;
  logic enable;
  logic test_enable;
  logic gated_clk;
  logic rst_n;
  logic [1:0] sync_rst_n;
  int unsigned cycle;
  int unsigned gate_errors;
  int unsigned sync_errors;
  int unsigned expected_edges;
  int unsigned gated_edges;
  realtime rise_time;
  logic risen;

  initial begin
    clk = 1'b0;
    enable = 1'b0;
    test_enable = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
    gate_errors = 0;
    sync_errors = 0;
    expected_edges = 0;
    gated_edges = 0;
    rise_time = 0;
    done_o = 2'b00;
    errors_o[0] = 0;
    errors_o[1] = 0;
    risen = 1'b0;
  end

  always #(Period / 2) clk = ~clk;

  ckd_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (enable),
      .test_en_i(test_enable),
      .clk_o    (gated_clk)
  );

  ckd_rst_sync #(
      .Stages(2)
  ) u_sync2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(sync_rst_n[0])
  );

  ckd_rst_sync #(
      .Stages(3)
  ) u_sync3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(sync_rst_n[1])
  );

  // clock gate: one full pulse for every edge whose enable was set before it
  always @(posedge clk) begin
    if (enable || test_enable) expected_edges++;
    cycle <= cycle + 1;
    enable <= ($urandom_range(1) == 0);
    test_enable <= ($urandom_range(7) == 0);
  end

  always @(posedge gated_clk) begin
    gated_edges++;
    rise_time = $realtime;
    risen = 1'b1;
  end

  always @(negedge gated_clk) begin
    if (risen && ($realtime - rise_time != Period / 2)) begin
      if (gate_errors < 10)
        $display("clk_gate: pulse of %0t at cycle %0d", $realtime - rise_time, cycle);
      gate_errors++;
    end
  end

  // the enable also moves while the clock is high, which must not reach the output
  always @(posedge clk) begin
    logic latched;
    latched = enable || test_enable;
    #1;
    if ($urandom_range(3) == 0) enable = ~enable;
    #1;
    if (gated_clk !== latched) gate_errors++;
    #(Period / 2);
    if (gated_clk !== 1'b0) gate_errors++;
  end

  // reset synchronizer: asynchronous assertion, release after Stages edges
  initial begin
    int unsigned release_edges;
    for (int unsigned trial = 0; trial < 40; trial++) begin
      repeat ($urandom_range(5, 1)) @(posedge clk);
      #($urandom_range(Period - 3, 2));
      rst_n = 1'b0;
      #1;
      if (sync_rst_n !== 2'b00) begin
        $display("rst_sync: output not asserted at once in trial %0d", trial);
        sync_errors++;
      end
      repeat ($urandom_range(3, 1)) @(posedge clk);
      #($urandom_range(Period - 3, 2));
      rst_n = 1'b1;
      release_edges = 0;
      while (sync_rst_n !== 2'b11 && release_edges < 10) begin
        @(posedge clk);
        release_edges++;
        #1;
        if (sync_rst_n[0] !== (release_edges >= 2) || sync_rst_n[1] !== (release_edges >= 3)) begin
          $display("rst_sync: release wrong after %0d edges in trial %0d", release_edges, trial);
          sync_errors++;
        end
      end
    end
  end

  // counted on the falling edge, after the gated edge of the same cycle
  always @(negedge clk) begin
    if (cycle == Cycles && done_o == 2'b00) begin
      if (gated_edges != expected_edges) begin
        $display("clk_gate: %0d gated edges, expected %0d", gated_edges, expected_edges);
        gate_errors++;
      end
      $display("%s clk_gate: %0d of %0d edges passed, %0d errors",
               (gate_errors == 0) ? "PASS" : "FAIL", gated_edges, cycle, gate_errors);
      $display("%s rst_sync: 40 resets, %0d errors", (sync_errors == 0) ? "PASS" : "FAIL",
               sync_errors);
      errors_o[0] <= gate_errors;
      errors_o[1] <= sync_errors;
      done_o <= 2'b11;
    end
  end

endmodule
