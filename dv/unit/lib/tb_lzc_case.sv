module tb_lzc_case #(
    parameter int unsigned Width = 32,
    parameter string Name = "lzc"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned CountWidth = $clog2(Width + 1);
  localparam int unsigned Trials = 4000;

  logic [Width-1:0] value;
  logic [CountWidth-1:0] count;
  logic zero;
  int unsigned trial;

  ckd_lzc #(
      .Width(Width)
  ) u_dut (
      .value_i(value),
      .count_o(count),
      .zero_o (zero)
  );

  // reference: scan from the top bit
  function automatic int unsigned leading_zeros(logic [Width-1:0] word);
    for (int bit_index = Width - 1; bit_index >= 0; bit_index--) begin
      if (word[bit_index]) return Width - 1 - bit_index;
    end
    return Width;
  endfunction

  // zero, every single-bit pattern with random bits below it, then random words
  function automatic logic [Width-1:0] stimulus(int unsigned number);
    logic [Width-1:0] word;
    int unsigned top;
    if (number == 0) return '0;
    word = '0;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    if (number <= 2 * Width) begin
      top = (number - 1) % Width;
      word = word & ((Width'(1) << top) - 1'b1);
      word[top] = 1'b1;
    end else begin
      word = word >> $urandom_range(Width - 1);
    end
    return word;
  endfunction

  initial begin
    trial = 0;
    done_o = 1'b0;
    errors_o = 0;
    value = '0;
  end

  always @(posedge clk_i) begin
    if (!done_o) begin
      if (trial != 0) begin
        if ((32'(count) != leading_zeros(value)) || (zero !== (value == '0))) begin
          if (errors_o < 10) begin
            $display("%s: value %h got %0d %b expected %0d", Name, value, count, zero,
                     leading_zeros(value));
          end
          errors_o <= errors_o + 1;
        end
      end
      if (trial == Trials) begin
        done_o <= 1'b1;
        $display("%s %s: %0d values, %0d mismatches", (errors_o == 0) ? "PASS" : "FAIL", Name,
                 Trials, errors_o);
      end
      value <= stimulus(trial);
      trial <= trial + 1;
    end
  end

endmodule
