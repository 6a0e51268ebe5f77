`timescale 1ns / 1ps

module gate_reset_tb;

  localparam integer HalfPeriod = 5;
  localparam integer ResetCycles = 8;
  localparam integer Timeout = 200;
`ifdef CHECK_CYCLES
  localparam integer CheckCycles = `CHECK_CYCLES;
`else
  localparam integer CheckCycles = 2000;
`endif

  // register map and ID of doc/interface.rst
  localparam [31:0] RegId = 32'h000;
  localparam [31:0] RegIrqEnable = 32'h010;
  localparam [31:0] IdValue = 32'h434B_4410;
  localparam [31:0] IrqEnableValue = 32'h5;

  // bit positions of the default ckd_pkg port structs, first field at the top
  localparam integer AxiReqBits = 448;
  localparam integer AxiRspBits = 274;
  localparam integer LiteReqBits = 111;
  localparam integer LiteRspBits = 41;

  localparam integer AxiAwValid = 370;
  localparam integer AxiWValid = 80;
  localparam integer AxiBReady = 79;
  localparam integer AxiArValid = 1;
  localparam integer AxiRReady = 0;

  localparam integer LiteAwAddr = 79;
  localparam integer LiteAwValid = 75;
  localparam integer LiteWData = 43;
  localparam integer LiteWStrb = 39;
  localparam integer LiteWValid = 38;
  localparam integer LiteBReady = 37;
  localparam integer LiteArAddr = 5;
  localparam integer LiteArValid = 1;
  localparam integer LiteRReady = 0;

  localparam integer LiteAwReady = 40;
  localparam integer LiteWReady = 39;
  localparam integer LiteBResp = 37;
  localparam integer LiteBValid = 36;
  localparam integer LiteArReady = 35;
  localparam integer LiteRData = 3;
  localparam integer LiteRResp = 1;
  localparam integer LiteRValid = 0;

  localparam integer PowerOnCycles = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg [LiteReqBits-1:0] lite_req = {LiteReqBits{1'b0}};
  reg [AxiRspBits-1:0] axi_rsp = {AxiRspBits{1'b0}};
  wire [AxiReqBits-1:0] axi_req;
  wire [LiteRspBits-1:0] lite_rsp;
  wire irq;

  always #(HalfPeriod) clk = ~clk;

  ckd_top dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .irq_o     (irq)
  );

  integer errors = 0;
  integer checked = 0;
  reg checking = 1'b0;

  wire [10:0] control = {
    axi_req[AxiAwValid],
    axi_req[AxiWValid],
    axi_req[AxiBReady],
    axi_req[AxiArValid],
    axi_req[AxiRReady],
    lite_rsp[LiteAwReady],
    lite_rsp[LiteWReady],
    lite_rsp[LiteBValid],
    lite_rsp[LiteArReady],
    lite_rsp[LiteRValid],
    irq
  };

  // control outputs, sampled mid-cycle
  always @(negedge clk) begin
    if (checking) begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("ERROR cycle %0d: unknown control output (aw_valid w_valid b_ready ar_valid r_ready | lite aw_ready w_ready b_valid ar_ready r_valid | irq) %b",
                   checked, control);
      end
      checked = checked + 1;
    end
  end

  reg [31:0] read_data;
  reg [1:0] read_resp;
  reg [1:0] write_resp;
  reg read_done;
  reg write_done;
  reg aw_taken;
  reg w_taken;
  integer read_wait;
  integer write_wait;

  // requests change one time unit after a rising edge, and READY and VALID are
  // sampled one time unit before it
  task read_register(input [31:0] addr);
    begin
      read_done = 1'b0;
      lite_req[LiteArAddr+:32] = addr;
      lite_req[LiteArValid] = 1'b1;
      lite_req[LiteRReady] = 1'b1;
      read_wait = 0;
      #(2 * HalfPeriod - 2);
      while (lite_rsp[LiteArReady] !== 1'b1 && read_wait < Timeout) begin
        #(2 * HalfPeriod);
        read_wait = read_wait + 1;
      end
      #2;
      lite_req[LiteArValid] = 1'b0;
      read_wait = 0;
      #(2 * HalfPeriod - 2);
      while (lite_rsp[LiteRValid] !== 1'b1 && read_wait < Timeout) begin
        #(2 * HalfPeriod);
        read_wait = read_wait + 1;
      end
      read_data = lite_rsp[LiteRData+:32];
      read_resp = lite_rsp[LiteRResp+:2];
      read_done = lite_rsp[LiteRValid] === 1'b1;
      #2;
      lite_req[LiteRReady] = 1'b0;
    end
  endtask

  task write_register(input [31:0] addr, input [31:0] data);
    begin
      write_done = 1'b0;
      lite_req[LiteAwAddr+:32] = addr;
      lite_req[LiteWData+:32] = data;
      lite_req[LiteWStrb+:4] = 4'hF;
      lite_req[LiteAwValid] = 1'b1;
      lite_req[LiteWValid] = 1'b1;
      lite_req[LiteBReady] = 1'b1;
      write_wait = 0;
      #(2 * HalfPeriod - 2);
      while ((lite_req[LiteAwValid] || lite_req[LiteWValid]) && write_wait < Timeout) begin
        aw_taken = lite_req[LiteAwValid] && lite_rsp[LiteAwReady] === 1'b1;
        w_taken = lite_req[LiteWValid] && lite_rsp[LiteWReady] === 1'b1;
        #2;
        if (aw_taken) lite_req[LiteAwValid] = 1'b0;
        if (w_taken) lite_req[LiteWValid] = 1'b0;
        #(2 * HalfPeriod - 2);
        write_wait = write_wait + 1;
      end
      write_wait = 0;
      while (lite_rsp[LiteBValid] !== 1'b1 && write_wait < Timeout) begin
        #(2 * HalfPeriod);
        write_wait = write_wait + 1;
      end
      write_resp = lite_rsp[LiteBResp+:2];
      write_done = lite_rsp[LiteBValid] === 1'b1;
      #2;
      lite_req[LiteBReady] = 1'b0;
    end
  endtask

  initial begin
    // A few cycles out of reset first, as at power-on. The control outputs must
    // still be unknown then, or the run did not start from X.
    repeat (PowerOnCycles) @(posedge clk);
    #1;
    if (^control !== 1'bx) begin
      errors = errors + 1;
      $display("ERROR every control output known before the first reset: %b", control);
    end

    // reset with the clock running
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    checking = 1'b1;

    // both accesses start in the first cycle after reset
    fork
      read_register(RegId);
      write_register(RegIrqEnable, IrqEnableValue);
    join
    if (!read_done || read_resp !== 2'b00 || read_data !== IdValue) begin
      errors = errors + 1;
      $display("ERROR first read of ID after reset: done %b data %h response %b", read_done,
               read_data, read_resp);
    end
    if (!write_done || write_resp !== 2'b00) begin
      errors = errors + 1;
      $display("ERROR first write after reset: done %b response %b", write_done, write_resp);
    end

    @(posedge clk);
    #1;
    read_register(RegIrqEnable);
    if (!read_done || read_resp !== 2'b00 || read_data !== IrqEnableValue) begin
      errors = errors + 1;
      $display("ERROR IRQ_ENABLE read back: done %b data %h response %b", read_done, read_data,
               read_resp);
    end

    while (checked < CheckCycles) @(posedge clk);
    $display("checked %0d control outputs for %0d cycles from the end of reset", 11, checked);
    if (errors == 0) $display("RESULT gate_reset PASS");
    else $display("RESULT gate_reset FAIL %0d errors", errors);
    $finish;
  end

endmodule
