module ckd_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountWidth = unsigned'($clog2(Depth + 1));
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned Width = $bits(T);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  logic in_ready_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // occupancy, with ready low in reset and in the cycle after it
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      in_ready_q <= 1'b0;
    end else if (flush_i) begin
      count_q    <= '0;
      in_ready_q <= 1'b1;
    end else begin
      count_q    <= count_next;
      in_ready_q <= (count_next != CountWidth'(Depth));
    end
  end

  assign in_ready_o = in_ready_q;
  assign count_o = count_q;

  if (Depth < 1) begin : g_depth_check
    $error("ckd_fifo needs a depth of at least one");
  end

  if (Depth == 1) begin : g_single

    logic head_valid_q;
    T     head_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
      end else if (flush_i) begin
        head_valid_q <= 1'b0;
      end else if (push || pop) begin
        head_valid_q <= push;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        head_q <= in_i;
      end
    end

    assign out_valid_o = head_valid_q;
    assign out_o = head_q;

  end else if (Depth * Width <= FlopBits) begin : g_flop

    // output register in front of a flop ring of Depth - 1 entries
    localparam int unsigned Entries = Depth - 1;
    localparam int unsigned PointerWidth = (Entries > 1) ? $clog2(Entries) : 1;

    logic head_valid_q;
    T head_q;
    T storage_q[Entries];
    logic [PointerWidth-1:0] write_pointer_q;
    logic [PointerWidth-1:0] read_pointer_q;
    logic [CountWidth-1:0] stored_q;
    logic head_free;
    logic bypass;
    logic store;
    logic refill;

    assign head_free = !head_valid_q || out_ready_i;
    assign refill = head_free && (stored_q != '0);
    assign bypass = push && head_free && (stored_q == '0);
    assign store = push && !bypass;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q    <= 1'b0;
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        stored_q        <= '0;
      end else if (flush_i) begin
        head_valid_q    <= 1'b0;
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        stored_q        <= '0;
      end else begin
        if (head_free) begin
          head_valid_q <= refill || bypass;
        end
        if (store) begin
          write_pointer_q <= (write_pointer_q == PointerWidth'(Entries - 1)) ?
              '0 : write_pointer_q + 1'b1;
        end
        if (refill) begin
          read_pointer_q <= (read_pointer_q == PointerWidth'(Entries - 1)) ?
              '0 : read_pointer_q + 1'b1;
        end
        if (store && !refill) begin
          stored_q <= stored_q + 1'b1;
        end else if (refill && !store) begin
          stored_q <= stored_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (store) begin
        storage_q[write_pointer_q] <= in_i;
      end
      if (refill) begin
        head_q <= storage_q[read_pointer_q];
      end else if (bypass) begin
        head_q <= in_i;
      end
    end

    assign out_valid_o = head_valid_q;
    assign out_o = head_q;

  end else begin : g_ram

    // RAM behind a two-entry prefetch stage, which covers the read latency
    localparam int unsigned PointerWidth = $clog2(Depth);

    logic head_valid_q;
    logic spare_valid_q;
    T head_q;
    T spare_q;
    logic read_pending_q;
    logic [PointerWidth-1:0] write_pointer_q;
    logic [PointerWidth-1:0] read_pointer_q;
    logic [CountWidth-1:0] stored_q;
    logic [Width-1:0] ram_rdata;
    logic [1:0] staged;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic arrive;
    logic incoming;
    T incoming_data;
    logic head_free;

    // entries held in or headed for the prefetch stage
    assign staged = 2'(head_valid_q) + 2'(spare_valid_q) + 2'(read_pending_q);
    assign bypass = push && (stored_q == '0) && !read_pending_q && (staged - 2'(pop) < 2'd2);
    assign ram_write = push && !bypass;
    assign ram_read = (stored_q != '0) && (staged - 2'(pop) < 2'd2);
    assign arrive = read_pending_q;
    assign incoming = arrive || bypass;
    assign incoming_data = arrive ? T'(ram_rdata) : in_i;
    assign head_free = !head_valid_q || out_ready_i;

    ckd_ram_1r1w #(
        .Words(Depth),
        .Width(Width)
    ) u_storage (
        .clk_i    (clk_i),
        .wr_en_i  (ram_write),
        .wr_addr_i(write_pointer_q),
        .wr_data_i(Width'(in_i)),
        .rd_en_i  (ram_read),
        .rd_addr_i(read_pointer_q),
        .rd_data_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q    <= 1'b0;
        spare_valid_q   <= 1'b0;
        read_pending_q  <= 1'b0;
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        stored_q        <= '0;
      end else if (flush_i) begin
        head_valid_q    <= 1'b0;
        spare_valid_q   <= 1'b0;
        read_pending_q  <= 1'b0;
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        stored_q        <= '0;
      end else begin
        read_pending_q <= ram_read;
        if (head_free) begin
          head_valid_q  <= spare_valid_q || incoming;
          spare_valid_q <= spare_valid_q && incoming;
        end else if (incoming) begin
          spare_valid_q <= 1'b1;
        end
        if (ram_write) begin
          write_pointer_q <= (write_pointer_q == PointerWidth'(Depth - 1)) ?
              '0 : write_pointer_q + 1'b1;
        end
        if (ram_read) begin
          read_pointer_q <= (read_pointer_q == PointerWidth'(Depth - 1)) ?
              '0 : read_pointer_q + 1'b1;
        end
        if (ram_write && !ram_read) begin
          stored_q <= stored_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          stored_q <= stored_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_free) begin
        if (spare_valid_q) begin
          head_q <= spare_q;
        end else if (incoming) begin
          head_q <= incoming_data;
        end
      end
      if (incoming && (spare_valid_q || !head_free)) begin
        spare_q <= incoming_data;
      end
    end

    assign out_valid_o = head_valid_q;
    assign out_o = head_q;

`ifndef SYNTHESIS
    prefetch_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      incoming |-> !(spare_valid_q && head_valid_q && !out_ready_i))
    else $error("ckd_fifo: prefetch stage overflow");
`endif

  end

`ifndef SYNTHESIS
  never_written_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (count_q < CountWidth'(Depth)))
  else $error("ckd_fifo: written while full");

  never_read_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> (count_q != '0))
  else $error("ckd_fifo: read while empty");

  ready_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o |-> (count_q != CountWidth'(Depth)))
  else $error("ckd_fifo: ready while full");

  valid_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> (count_q != '0))
  else $error("ckd_fifo: output valid with no entry");

  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("ckd_fifo: output changed while stalled");

  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("ckd_fifo: producer changed a stalled input");

  handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}))
  else $error("ckd_fifo: handshake input is unknown");
`endif

endmodule
