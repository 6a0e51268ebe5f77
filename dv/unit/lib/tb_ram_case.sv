module tb_ram_case #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter bit TwoPort = 1'b0,
    parameter int unsigned FlopBits = 4096,
    parameter string Name = "ram"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned Cycles = 6000;
  localparam int unsigned HotWords = 8;

  logic [Width-1:0] model[Words];
  bit written[Words];
  logic [AddrWidth-1:0] hot[HotWords];
  logic req;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [AddrWidth-1:0] rd_addr;
  logic [AddrWidth-1:0] read_addr;
  logic rd_en;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic expect_valid;
  logic [Width-1:0] expect_data;
  int unsigned cycle;
  int unsigned reads;
  int unsigned checks;

  function automatic logic [Width-1:0] random_word();
    logic [Width+63:0] bits;
    bits = '0;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      bits = (bits << 32) | (Width + 64)'($urandom());
    end
    return bits[Width-1:0];
  endfunction

  // half of the accesses go to a few words, so reads find what was written
  function automatic logic [AddrWidth-1:0] random_address();
    if ($urandom_range(1) == 0) return hot[$urandom_range(HotWords-1)];
    return AddrWidth'($urandom_range(Words - 1));
  endfunction

  if (TwoPort) begin : g_1r1w
    ckd_ram_1r1w #(
        .Words   (Words),
        .Width   (Width),
        .FlopBits(FlopBits)
    ) u_dut (
        .clk_i    (clk_i),
        .wr_en_i  (req && we),
        .wr_addr_i(addr),
        .wr_data_i(wdata),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rdata)
    );
    assign rd_addr = read_addr;
  end else begin : g_sp
    ckd_ram_sp #(
        .Words   (Words),
        .Width   (Width),
        .FlopBits(FlopBits)
    ) u_dut (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
    assign rd_addr = addr;
  end

  initial begin
    cycle = 0;
    reads = 0;
    checks = 0;
    req = 1'b0;
    we = 1'b0;
    rd_en = 1'b0;
    read_addr = '0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;
    expect_data = '0;
    done_o = 1'b0;
    errors_o = 0;
    for (int unsigned i = 0; i < Words; i++) written[i] = 1'b0;
    for (int unsigned i = 0; i < HotWords; i++) begin
      hot[i] = (i == 0) ?
          '0 : (i == 1) ? AddrWidth'(Words - 1) : AddrWidth'($urandom_range(Words - 1));
    end
  end

  always @(posedge clk_i) begin
    if (!done_o) begin
      logic read;
      logic [AddrWidth-1:0] next_addr;
      cycle <= cycle + 1;

      // read data holds until the next read
      if (expect_valid) begin
        checks++;
        if (rdata !== expect_data) begin
          if (errors_o < 10) begin
            $display("%s: cycle %0d read %h expected %h", Name, cycle, rdata, expect_data);
          end
          errors_o++;
        end
      end

      // the read sees the contents before a write in the same cycle
      read = TwoPort ? rd_en : (req && !we);
      if (read) begin
        reads++;
        expect_valid = written[rd_addr];
        expect_data  = model[rd_addr];
      end
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end

      req <= ($urandom_range(9) < 7);
      we  <= ($urandom_range(1) == 0);
      next_addr = random_address();
      addr  <= next_addr;
      wdata <= random_word();
      if (TwoPort) begin
        rd_en <= ($urandom_range(9) < 6);
        read_addr <= ($urandom_range(3) == 0) ? next_addr : random_address();
      end

      if (cycle == Cycles) begin
        if (checks < Cycles / 4) begin
          $display("%s: only %0d checks", Name, checks);
          errors_o++;
        end
        done_o <= 1'b1;
        $display("%s %s: %0d reads, %0d checks, %0d mismatches", (errors_o == 0) ? "PASS" : "FAIL",
                 Name, reads, checks, errors_o);
      end
    end
  end

endmodule
