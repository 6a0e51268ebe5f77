module tb_round_robin_case #(
    parameter int unsigned Count = 4,
    parameter string Name = "round_robin"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned IndexWidth = $clog2(Count);
  localparam int unsigned Trials = 2000;

  logic [Count-1:0] request;
  logic [IndexWidth-1:0] last;
  logic valid;
  logic [IndexWidth-1:0] index;
  int unsigned trial;

  ckd_round_robin #(
      .Count(Count)
  ) u_dut (
      .request_i(request),
      .last_i   (last),
      .valid_o  (valid),
      .index_o  (index)
  );

  // reference: the nearest request after the last grant, counted modulo Count
  function automatic int expected_index(logic [Count-1:0] requests, int unsigned previous);
    for (int unsigned offset = 1; offset <= Count; offset++) begin
      if (requests[(previous+offset)%Count]) return int'((previous + offset) % Count);
    end
    return -1;
  endfunction

  initial begin
    trial = 0;
    done_o = 1'b0;
    errors_o = 0;
    request = '0;
    last = '0;
  end

  always @(posedge clk_i) begin
    if (!done_o) begin
      if (trial != 0) begin
        int expected;
        expected = expected_index(request, 32'(last));
        if ((valid !== (expected >= 0)) || (valid && (32'(index) != 32'(expected)))) begin
          if (errors_o < 10) begin
            $display("%s: requests %b last %0d got %b %0d expected %0d", Name, request, last,
                     valid, index, expected);
          end
          errors_o <= errors_o + 1;
        end
      end
      if (trial == Trials) begin
        done_o <= 1'b1;
        $display("%s %s: %0d patterns, %0d mismatches", (errors_o == 0) ? "PASS" : "FAIL", Name,
                 Trials, errors_o);
      end
      request <= Count'($urandom()) & ((trial % 4 == 0) ? Count'(1) << $urandom_range(
          Count - 1
      ) : '1);
      last <= IndexWidth'($urandom_range(Count - 1));
      trial <= trial + 1;
    end
  end

endmodule
