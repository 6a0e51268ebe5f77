module ckd_dmrs_ptrs
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned ScInPrbWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // only the allocation and PT-RS port fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // one pilot RE of the first DMRS symbol, uncovered bits per layer
    input logic                         capture_i,
    input prb_t                         capture_prb_i,
    input logic [ScInPrbWidth-1:0]      capture_sc_i,
    input logic [   MaxLayers-1:0][1:0] capture_bits_i,

    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  symbol_t cmd_symbol_i,

    output logic      ref_valid_o,
    input  logic      ref_ready_i,
    output ptrs_ref_t ref_o,

    output logic busy_o
);

  localparam int unsigned Entries = (Cfg.MaxPrbs + 1) / 2;
  localparam int unsigned Ports = MaxPtrsPorts;

  typedef logic [PtrsIndexWidth-1:0] index_t;
  typedef logic [1:0] ref_bits_t;

  // capture stage
  logic                         capture_q;
  prb_t                         capture_prb_q;
  logic [ScInPrbWidth-1:0]      capture_sc_q;
  logic [   MaxLayers-1:0][1:0] capture_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
    end else if (flush_i) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= capture_i && job_i.ptrs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i && job_i.ptrs) begin
      capture_prb_q  <= capture_prb_i;
      capture_sc_q   <= capture_sc_i;
      capture_bits_q <= capture_bits_i;
    end
  end

  // store write, entry i of port p holds PRB rb_offset + i*K
  logic      [Ports-1:0] write;
  index_t    [Ports-1:0] write_index;
  ref_bits_t [Ports-1:0] write_bits;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      prb_t offset;
      offset = capture_prb_q - prb_t'(job_i.ptrs_port[port].rb_offset);
      write_bits[port] = capture_bits_q[job_i.ptrs_port[port].layer];
      if (job_i.ptrs_port[port].density4) begin
        write_index[port] = index_t'(offset >> 2);
        write[port] = offset[1:0] == 2'd0;
      end else begin
        write_index[port] = index_t'(offset >> 1);
        write[port] = !offset[0];
      end
      write[port] = write[port] && capture_q && job_i.ptrs_port[port].enable &&
          capture_prb_q >= prb_t'(job_i.ptrs_port[port].rb_offset) &&
          capture_sc_q == job_i.ptrs_port[port].re_offset &&
          32'(write_index[port]) < Entries;
    end
  end

  ref_bits_t [Ports-1:0][Entries-1:0] store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
    end else if (flush_i) begin
      store_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (write[port]) begin
          store_q[port][write_index[port]] <= write_bits[port];
        end
      end
    end
  end

  // sender, one walk per port merged by PRB
  logic                   send_busy_q;
  symbol_t                send_symbol_q;
  logic       [Ports-1:0] send_active_q;
  index_t     [Ports-1:0] send_index_q;
  prb_t       [Ports-1:0] send_prb_q;
  logic                   cmd_accept;
  logic                   push_ready;
  logic                   push;
  logic       [Ports-1:0] winner;
  ptrs_port_t             winner_port;
  logic                   any_active;
  ptrs_ref_t              push_ref;

  assign cmd_ready_o = !send_busy_q && !capture_q;
  assign cmd_accept = cmd_valid_i && cmd_ready_o;
  assign push = send_busy_q && push_ready;
  assign any_active = |send_active_q;

  // lowest PRB first, the lower port on a tie
  always_comb begin
    winner_port = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      winner[port] = send_active_q[port];
      for (int unsigned other = 0; other < Ports; other++) begin
        if (other < port) begin
          winner[port] &= !send_active_q[other] || send_prb_q[port] < send_prb_q[other];
        end else if (other > port) begin
          winner[port] &= !send_active_q[other] || send_prb_q[port] <= send_prb_q[other];
        end
      end
      if (winner[port]) begin
        winner_port = ptrs_port_t'(port);
      end
    end
  end

  // every port reads its own entry, so the choice only selects among four
  ref_bits_t [Ports-1:0] head;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      head[port] = '0;
      if (32'(send_index_q[port]) < Entries) begin
        head[port] = store_q[port][send_index_q[port]];
      end
    end
  end

  always_comb begin
    push_ref = '0;
    push_ref.symbol = send_symbol_q;
    push_ref.last = !any_active;
    if (any_active) begin
      push_ref.port = winner_port;
      {push_ref.neg_i, push_ref.neg_q} = head[winner_port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_busy_q   <= 1'b0;
      send_symbol_q <= '0;
      send_active_q <= '0;
      send_index_q  <= '0;
      send_prb_q    <= '0;
    end else if (flush_i) begin
      send_busy_q   <= 1'b0;
      send_active_q <= '0;
    end else if (cmd_accept) begin
      send_busy_q   <= 1'b1;
      send_symbol_q <= cmd_symbol_i;
      for (int unsigned port = 0; port < Ports; port++) begin
        send_active_q[port] <= job_i.ptrs_port[port].enable &&
            32'(cmd_symbol_i) < SymbolsPerSlot && job_i.ptrs_port[port].symbols[cmd_symbol_i] &&
            job_i.ptrs_port[port].prbs != '0;
        send_index_q[port] <= '0;
        send_prb_q[port] <= prb_t'(job_i.ptrs_port[port].rb_offset);
      end
    end else if (push) begin
      if (!any_active) begin
        send_busy_q <= 1'b0;
      end
      for (int unsigned port = 0; port < Ports; port++) begin
        if (winner[port]) begin
          send_index_q[port] <= send_index_q[port] + 1'b1;
          send_prb_q[port]   <= send_prb_q[port] + (job_i.ptrs_port[port].density4 ? prb_t'(4) : prb_t'(2));
          if (prb_t'(send_index_q[port]) + 1'b1 == job_i.ptrs_port[port].prbs) begin
            send_active_q[port] <= 1'b0;
          end
        end
      end
    end
  end

  ckd_skid #(
      .T(ptrs_ref_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_i       (push_ref),
      .out_valid_o(ref_valid_o),
      .out_ready_i(ref_ready_i),
      .out_o      (ref_o)
  );

  assign busy_o = send_busy_q || ref_valid_o || capture_q;

`ifndef SYNTHESIS
  logic stalled;

  assign stalled = ref_valid_o && !ref_ready_i && !flush_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> ref_valid_o && $stable(ref_o))
  else $error("%m: reference changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(winner))
  else $error("%m: two ports chosen for one reference");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && any_active |->
      32'(send_prb_q[winner_port]) < 32'(job_i.prb_count))
  else $error("%m: reference outside the allocation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && any_active &&
      prb_t'(send_index_q[winner_port]) + 1'b1 == job_i.ptrs_port[winner_port].prbs |->
      32'(send_prb_q[winner_port]) + (job_i.ptrs_port[winner_port].density4 ? 32'd4 : 32'd2) >=
      32'(job_i.prb_count))
  else $error("%m: port PRB count ends before the allocation does");
  assert property (@(posedge clk_i) disable iff (!rst_ni) |write |-> !send_busy_q)
  else $error("%m: store written while references are sent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_q |->
      job_i.ptrs_port[0].enable || job_i.ptrs_port[1].enable ||
      job_i.ptrs_port[2].enable || job_i.ptrs_port[3].enable)
  else $error("%m: capture in a job without an enabled port");
`endif

endmodule
