module ckd_tb_lite_driver
  import ckd_pkg::*;
  import ckd_tb_pkg::*;
#(
    parameter type lite_req_t = ckd_pkg::lite_req_t,
    parameter type lite_rsp_t = ckd_pkg::lite_rsp_t,
    parameter int unsigned HalfPeriod = 5
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output lite_req_t lite_req_o,
    input  lite_rsp_t lite_rsp_i
);

  lite_req_t req = '0;
  assign lite_req_o = req;

  int  max_gap = 3;
  int  timeout = 2000;
  bit  in_order = 0;

  // time of the last completed handshakes
  time write_time;
  time read_address_time;
  time read_time;

  function automatic int gap();
    return in_order ? 0 : $urandom_range(max_gap, 0);
  endfunction

  task automatic idle_cycles(int count);

    repeat (count) @(negedge clk_i);
  endtask

  // requests change at the falling edge and READY and VALID are sampled one time unit
  // before the rising edge, so the driver never races the registers of the block
  task automatic send_aw(logic [31:0] addr, int delay, output time done);

    int waited = 0;
    idle_cycles(delay);
    req.aw.addr  = addr;
    req.aw.prot  = '0;
    req.aw_valid = 1;
    forever begin
      #(HalfPeriod - 1);
      if (lite_rsp_i.aw_ready) break;
      if (++waited > timeout) begin
        fail($sformatf("AWREADY timeout at %h", addr));
        break;
      end
      @(negedge clk_i);
    end
    @(posedge clk_i);
    done = $time;
    @(negedge clk_i);
    req.aw_valid = 0;
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb, int delay, output time done);

    int waited = 0;
    idle_cycles(delay);
    req.w.data  = data;
    req.w.strb  = strb;
    req.w_valid = 1;
    forever begin
      #(HalfPeriod - 1);
      if (lite_rsp_i.w_ready) break;
      if (++waited > timeout) begin
        fail("WREADY timeout");
        break;
      end
      @(negedge clk_i);
    end
    @(posedge clk_i);
    done = $time;
    @(negedge clk_i);
    req.w_valid = 0;
  endtask

  // full write with random AW and W order and gaps
  task automatic write_strb(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp);
    time aw_done;
    time w_done;
    int  aw_delay = gap();
    int  w_delay = gap();
    int  waited = 0;
    @(negedge clk_i);
    fork
      send_aw(addr, aw_delay, aw_done);
      send_w(data, strb, w_delay, w_done);
    join
    write_time = aw_done > w_done ? aw_done : w_done;
    idle_cycles(gap());
    req.b_ready = 1;
    forever begin
      #(HalfPeriod - 1);
      if (lite_rsp_i.b_valid) break;
      if (++waited > timeout) begin
        fail($sformatf("BVALID timeout at %h", addr));
        break;
      end
      @(negedge clk_i);
    end
    resp = lite_rsp_i.b_resp;
    @(posedge clk_i);
    @(negedge clk_i);
    req.b_ready = 0;
  endtask

  task automatic write(logic [31:0] addr, logic [31:0] data, output logic [1:0] resp);

    write_strb(addr, data, 4'hF, resp);
  endtask

  task automatic read(logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);

    int waited = 0;
    @(negedge clk_i);
    idle_cycles(gap());
    req.ar.addr  = addr;
    req.ar.prot  = '0;
    req.ar_valid = 1;
    forever begin
      #(HalfPeriod - 1);
      if (lite_rsp_i.ar_ready) break;
      if (++waited > timeout) begin
        fail($sformatf("ARREADY timeout at %h", addr));
        break;
      end
      @(negedge clk_i);
    end
    @(posedge clk_i);
    read_address_time = $time;
    @(negedge clk_i);
    req.ar_valid = 0;
    idle_cycles(gap());
    req.r_ready = 1;
    waited = 0;
    forever begin
      #(HalfPeriod - 1);
      if (lite_rsp_i.r_valid) break;
      if (++waited > timeout) begin
        fail($sformatf("RVALID timeout at %h", addr));
        break;
      end
      @(negedge clk_i);
    end
    data = lite_rsp_i.r_data;
    resp = lite_rsp_i.r_resp;
    @(posedge clk_i);
    read_time = $time;
    @(negedge clk_i);
    req.r_ready = 0;
  endtask

  // protocol checks on the subordinate side
  lite_rsp_t previous_rsp;
  lite_req_t previous_req;
  logic checking = 0;
  always @(posedge clk_i) begin
    if (checks_on && !rst_ni && (lite_rsp_i.aw_ready || lite_rsp_i.w_ready || lite_rsp_i.ar_ready))
      fail("AXI4-Lite READY asserted during reset");
    if (!checks_on || !checking || !rst_ni) begin
    end else if (previous_rsp.b_valid && !previous_req.b_ready) begin
      if (!lite_rsp_i.b_valid || lite_rsp_i.b_resp != previous_rsp.b_resp)
        fail("AXI4-Lite B changed while stalled");
    end
    if (checks_on && checking && rst_ni && previous_rsp.r_valid && !previous_req.r_ready) begin
      if (!lite_rsp_i.r_valid || lite_rsp_i.r_data != previous_rsp.r_data ||
          lite_rsp_i.r_resp != previous_rsp.r_resp)
        fail("AXI4-Lite R changed while stalled");
    end
    previous_rsp <= lite_rsp_i;
    previous_req <= req;
    checking <= rst_ni;
  end

endmodule
