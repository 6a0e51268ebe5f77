module ckd_tdec_reorder
  import ckd_pkg::*;
  import ckd_tdec_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic        [PointWidth-1:0] points_i,
    input  logic        [DigitCount-1:0] active_i,
    input  radix_t                       radix_i      [DigitCount],
    input  logic signed [  PointWidth:0] increment_i  [DigitCount],
    input  logic                         write_i,
    output logic                         write_ready_o,
    input  cplx16_t                      write_data_i,
    input  logic                         head_valid_i,
    output logic                         head_pop_o,
    input  entry_t                       head_i,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output out_record_t                  out_o,
    output logic                         idle_o
);

  localparam int unsigned AddrWidth = $clog2(MaxPoints);
  localparam int unsigned BankWords = 3328;
  localparam int unsigned DigitWidth = 3;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);

  typedef logic [AddrWidth-1:0] addr_t;

  logic write_select_q;
  logic read_select_q;
  logic [1:0] full_q;
  logic symbol_written;
  logic read_issue;
  logic read_last;

  // write address, digit-reversed across the stages
  logic [DigitWidth-1:0] digit_q[DigitCount];
  logic [DigitCount-1:0] at_max;
  logic [DigitCount-1:0] wraps;
  logic [DigitCount-1:0] counts;
  addr_t write_addr_q;
  logic signed [PointWidth:0] write_increment;

  always_comb begin
    for (int unsigned slot = 0; slot < DigitCount; slot++) begin
      at_max[slot] = !active_i[slot] || (digit_q[slot] == DigitWidth'(radix_i[slot] - 1'b1));
    end
    wraps = '0;
    counts = '0;
    write_increment = '0;
    // the last stage is the fastest digit
    for (int slot = DigitCount - 1; slot >= 0; slot--) begin
      if (slot == int'(DigitCount) - 1 || wraps[slot+1]) begin
        if (at_max[slot]) begin
          wraps[slot] = 1'b1;
        end else begin
          counts[slot] = 1'b1;
          write_increment = increment_i[slot];
        end
      end
    end
  end

  assign symbol_written = write_i && wraps[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < DigitCount; slot++) begin
        digit_q[slot] <= '0;
      end
      write_addr_q   <= '0;
      write_select_q <= 1'b0;
    end else if (clear_i) begin
      for (int unsigned slot = 0; slot < DigitCount; slot++) begin
        digit_q[slot] <= '0;
      end
      write_addr_q   <= '0;
      write_select_q <= 1'b0;
    end else if (write_i) begin
      for (int unsigned slot = 0; slot < DigitCount; slot++) begin
        if (wraps[slot]) begin
          digit_q[slot] <= '0;
        end else if (counts[slot]) begin
          digit_q[slot] <= digit_q[slot] + 1'b1;
        end
      end
      if (wraps[0]) begin
        write_addr_q   <= '0;
        write_select_q <= !write_select_q;
      end else begin
        write_addr_q <= addr_t'($signed({1'b0, write_addr_q}) + write_increment);
      end
    end
  end

  assign write_ready_o = !full_q[write_select_q];

  // bank state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      read_select_q <= 1'b0;
    end else if (clear_i) begin
      full_q <= '0;
      read_select_q <= 1'b0;
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        if (symbol_written && write_select_q == bank[0]) begin
          full_q[bank] <= 1'b1;
        end else if (read_issue && head_i.data && read_last && read_select_q == bank[0]) begin
          full_q[bank] <= 1'b0;
        end
      end
      if (read_issue && head_i.data && read_last) begin
        read_select_q <= !read_select_q;
      end
    end
  end

  // read side
  addr_t read_addr_q;
  logic [CountWidth-1:0] out_count;
  logic issue_q;
  logic fetch_q;
  logic fetch_bank_q;
  out_record_t issue_record_q;
  out_record_t fetch_record_q;
  cplx16_t bank_rdata[2];
  logic credit;

  assign credit = ({1'b0, out_count} + (CountWidth + 1)'(issue_q) + (CountWidth + 1)'(fetch_q)) <
      (CountWidth + 1)'(OutDepth);
  assign read_last = !head_i.data || (read_addr_q == addr_t'(points_i - 1'b1));
  assign read_issue = head_valid_i && credit && (!head_i.data || full_q[read_select_q]);
  assign head_pop_o = read_issue && read_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
      issue_q <= 1'b0;
      fetch_q <= 1'b0;
    end else if (clear_i) begin
      read_addr_q <= '0;
      issue_q <= 1'b0;
      fetch_q <= 1'b0;
    end else begin
      issue_q <= read_issue;
      fetch_q <= issue_q;
      if (read_issue && head_i.data) begin
        read_addr_q <= read_last ? '0 : read_addr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      issue_record_q.x <= '0;
      issue_record_q.symbol <= head_i.symbol;
      issue_record_q.sinr <= head_i.data ? head_i.sinr : '0;
      issue_record_q.data <= head_i.data;
      issue_record_q.last_of_symbol <= head_i.data ? read_last : head_i.last_of_symbol;
      issue_record_q.last_of_job <= head_i.last_of_job && read_last;
    end
    if (issue_q) begin
      fetch_record_q <= issue_record_q;
    end
  end

  // RAM ports from flops, one cycle after the decision
  logic port_request_q[2];
  logic port_write_q[2];
  addr_t port_addr_q[2];
  cplx16_t port_data_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        port_request_q[bank] <= 1'b0;
        port_write_q[bank] <= 1'b0;
        port_addr_q[bank] <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        port_request_q[bank] <= !clear_i &&
            ((write_i && (write_select_q == bank[0])) ||
             (read_issue && head_i.data && (read_select_q == bank[0])));
        if (write_i && (write_select_q == bank[0])) begin
          port_write_q[bank] <= 1'b1;
          port_addr_q[bank]  <= write_addr_q;
        end else if (read_issue && head_i.data && (read_select_q == bank[0])) begin
          port_write_q[bank] <= 1'b0;
          port_addr_q[bank]  <= read_addr_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      fetch_bank_q <= read_select_q;
    end
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (write_i && (write_select_q == bank[0])) begin
        port_data_q[bank] <= write_data_i;
      end
    end
  end

  logic bank_q;

  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      bank_q <= fetch_bank_q;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    ckd_ram_sp #(
        .Words(BankWords),
        .Width($bits(cplx16_t))
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (port_request_q[bank]),
        .we_i   (port_write_q[bank]),
        .addr_i (port_addr_q[bank]),
        .wdata_i(port_data_q[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // output queue
  out_record_t push_record;
  logic push_ready;

  always_comb begin
    push_record = fetch_record_q;
    if (fetch_record_q.data) begin
      push_record.x = bank_rdata[bank_q];
    end
  end

  ckd_fifo #(
      .T(out_record_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (fetch_q),
      .in_ready_o (push_ready),
      .in_i       (push_record),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .count_o    (out_count)
  );

  assign idle_o = !issue_q && !fetch_q && !out_valid_o && (out_count == '0);

`ifndef SYNTHESIS
  push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fetch_q |-> push_ready)
  else $error("ckd_tdec_reorder: output queue overrun");

  write_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    write_i |-> !full_q[write_select_q])
  else $error("ckd_tdec_reorder: write into a bank still being read");

  banks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (write_i && read_issue && head_i.data) |-> (write_select_q != read_select_q))
  else $error("ckd_tdec_reorder: read and write meet on one bank");

  address_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    write_i |-> (PointWidth'(write_addr_q) < points_i))
  else $error("ckd_tdec_reorder: write address outside the symbol");
`endif

endmodule
