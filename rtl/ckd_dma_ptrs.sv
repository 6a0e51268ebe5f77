module ckd_dma_ptrs
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned PtrsTagWidth = 6,
    localparam int unsigned OrderWidth = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,
    // only the allocation, grid image and pt-rs port fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // any gather command taken, and the other gathers in and out, for the order
    input logic start_i,
    input logic data_cmd_i,
    input logic data_done_i,

    // PassPtrs commands, of which the symbol and the position are used
    input  logic        cmd_valid_i,
    output logic        cmd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gather_cmd_t cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // single-beat reads, tagged with word, antenna and last antenna of the RE
    output logic                    req_valid_o,
    input  logic                    req_ready_i,
    output logic [   AddrWidth-1:0] req_addr_o,
    output logic [PtrsTagWidth-1:0] req_tag_o,

    input logic                    beat_valid_i,
    input logic [PtrsTagWidth-1:0] beat_tag_i,
    input logic [    BeatBits-1:0] beat_data_i,

    // turn_o gives this unit the grid output until its terminator is taken
    output logic  turn_o,
    output logic  grid_valid_o,
    input  logic  grid_ready_i,
    output grid_t grid_o,

    output logic idle_o
);

  localparam int unsigned NumAntennas = Cfg.NumAntennas;
  localparam int unsigned AntennaWidth = $clog2(MaxAntennas);
  localparam int unsigned PortWidth = $clog2(MaxPtrsPorts);
  localparam int unsigned WordWidth = 3;
  localparam int unsigned RowWidth = 36;
  localparam int unsigned NextWidth = PrbWidth + 1;
  localparam int unsigned PositionWidth = $clog2(PtrsBufferDepth);
  localparam int unsigned CountWidth = $clog2(PtrsBufferDepth + 1);
  localparam int unsigned SetupWidth = 3;
  localparam int unsigned SetupCycles = 2 + MaxAntennas;

  typedef logic [AddrWidth-1:0] address_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [NextWidth-1:0] next_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic [WordWidth-1:0] word;
    logic [AntennaWidth-1:0] antenna;
    logic last;
  } tag_t;

  typedef enum logic [2:0] {
    FetchIdle,
    FetchSetup,
    FetchWalk,
    FetchFull,
    FetchEmit
  } fetch_e;

  logic clear;
  assign clear = flush_i || abort_i;

  // job constants
  logic [MaxAntennas-1:0] antenna_enable_q;
  logic [MaxPtrsPorts-1:0] port_on_q;
  logic [MaxPtrsPorts-1:0] density4_q;
  logic [MaxPtrsPorts-1:0][3:0] re_offset_q;
  logic [MaxPtrsPorts-1:0][1:0] rb_offset_q;
  next_t prb_count_q;
  prb_t prb_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      antenna_enable_q <= '0;
      port_on_q <= '0;
      density4_q <= '0;
      re_offset_q <= '0;
      rb_offset_q <= '0;
      prb_count_q <= '0;
      prb_start_q <= '0;
    end else begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        antenna_enable_q[a] <= job_i.antenna_enable[a] && (a < NumAntennas);
      end
      for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
        port_on_q[p]   <= job_i.ptrs && job_i.ptrs_port[p].enable;
        density4_q[p]  <= job_i.ptrs_port[p].density4;
        re_offset_q[p] <= job_i.ptrs_port[p].re_offset;
        rb_offset_q[p] <= job_i.ptrs_port[p].rb_offset;
      end
      prb_count_q <= next_t'(job_i.prb_count);
      prb_start_q <= job_i.prb_start;
    end
  end

  // symbols left to fetch, armed by the job's first gather command
  logic started_q;
  symbol_mask_t pending_q;
  symbol_t symbol_q;
  symbol_t lowest;
  fetch_e state_q;
  logic fetch_start;

  always_comb begin
    lowest = '0;
    for (int s = SymbolsPerSlot - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        lowest = symbol_t'(s);
      end
    end
  end

  assign fetch_start = (state_q == FetchIdle) && (pending_q != '0) && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (flush_i) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      symbol_q  <= '0;
    end else if (clear) begin
      pending_q <= '0;
      symbol_q  <= '0;
    end else if (start_i && !started_q) begin
      pending_q <= job_i.ptrs ? job_i.ptrs_symbols : '0;
    end else if (fetch_start) begin
      pending_q[lowest] <= 1'b0;
      symbol_q <= lowest;
    end
  end

  // symbol row, then one base per antenna through one adder
  logic [SetupWidth-1:0] setup_q;
  row_t row_low_q;
  row_t row_high_q;
  row_t row_q;
  address_t [MaxAntennas-1:0] symbol_base_q;
  logic [AntennaWidth-1:0] setup_antenna;

  function automatic row_t partial(logic [1:0] bits, logic [31:0] stride);
    row_t term0;
    row_t term1;
    term0 = bits[0] ? row_t'(stride) : '0;
    term1 = bits[1] ? row_t'(stride) << 1 : '0;
    return term0 + term1;
  endfunction

  assign setup_antenna = AntennaWidth'(setup_q - SetupWidth'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else if (clear || (state_q != FetchSetup)) begin
      setup_q <= '0;
    end else begin
      setup_q <= setup_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FetchSetup) begin
      if (setup_q == '0) begin
        row_low_q  <= partial(symbol_q[1:0], job_i.symbol_stride);
        row_high_q <= partial(symbol_q[3:2], job_i.symbol_stride) << 2;
      end
      if (setup_q == SetupWidth'(1)) begin
        row_q <= row_low_q + row_high_q;
      end
      if (setup_q >= SetupWidth'(2)) begin
        symbol_base_q[setup_antenna] <= job_i.grid_base[setup_antenna][AddrWidth-1:0] +
            address_t'(row_q);
      end
    end
  end

  // RE walk in gather order: the port whose next PRB is lowest, the lower port on a tie
  logic [MaxPtrsPorts-1:0] port_active_q;
  next_t [MaxPtrsPorts-1:0] next_q;
  logic [MaxPtrsPorts-1:0] live;
  logic [MaxPtrsPorts-1:0] wins;
  logic [PortWidth-1:0] chosen;
  logic walk_begin;
  logic fetch_begin;
  logic walking;
  logic walk_done;
  logic step;
  logic r_valid_q;
  logic r_free;
  prb_t r_prb_q;
  logic [PortWidth-1:0] r_port_q;
  logic [3:0] r_re_offset_q;

  always_comb begin
    chosen = '0;
    for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
      live[p] = port_active_q[p] && (next_q[p] < prb_count_q);
    end
    for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
      wins[p] = live[p];
      for (int unsigned other = 0; other < MaxPtrsPorts; other++) begin
        if (other < p) begin
          wins[p] = wins[p] && !(live[other] && (next_q[other] <= next_q[p]));
        end else if (other > p) begin
          wins[p] = wins[p] && !(live[other] && (next_q[other] < next_q[p]));
        end
      end
    end
    for (int p = MaxPtrsPorts - 1; p >= 0; p--) begin
      if (wins[p]) begin
        chosen = PortWidth'(p);
      end
    end
  end

  assign walking = (state_q == FetchWalk) || (state_q == FetchEmit);
  assign walk_done = (live == '0);
  assign step = walking && !walk_done && r_free && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_active_q <= '0;
      next_q <= '0;
    end else if (clear) begin
      port_active_q <= '0;
      next_q <= '0;
    end else if (walk_begin) begin
      for (int unsigned p = 0; p < MaxPtrsPorts; p++) begin
        port_active_q[p] <= port_on_q[p] && job_i.ptrs_port[p].symbols[symbol_q];
        next_q[p] <= next_t'(rb_offset_q[p]);
      end
    end else if (step) begin
      next_q[chosen] <= next_q[chosen] + (density4_q[chosen] ? next_t'(4) : next_t'(2));
    end
  end

  // RE stages: the PRB and port, then the carrier subcarrier
  logic s_valid_q;
  logic s_free;
  logic s_take;
  logic s_load;
  sc_t s_sc_q;
  prb_t s_prb_q;
  logic [PortWidth-1:0] s_port_q;
  sc_t r_carrier_prb;

  assign r_free = !r_valid_q || s_load;
  assign s_load = r_valid_q && s_free;
  assign s_free = !s_valid_q || s_take;
  assign r_carrier_prb = sc_t'(prb_start_q) + sc_t'(r_prb_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
    end else if (clear) begin
      r_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
    end else begin
      if (r_free) begin
        r_valid_q <= step;
      end
      if (s_free) begin
        s_valid_q <= r_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      r_prb_q <= prb_t'(next_q[chosen]);
      r_port_q <= chosen;
      r_re_offset_q <= re_offset_q[chosen];
    end
    if (s_load) begin
      s_sc_q   <= (r_carrier_prb << 3) + (r_carrier_prb << 2) + sc_t'(r_re_offset_q);
      s_prb_q  <= r_prb_q;
      s_port_q <= r_port_q;
    end
  end

  // one read per antenna in use, lowest antenna first
  logic [MaxAntennas-1:0] left_q;
  logic [AntennaWidth-1:0] antenna;
  logic [MaxAntennas-1:0] antenna_bit;
  logic req_valid_q;
  logic req_free;
  logic issue;
  // grid bases and the stride are 4-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  address_t read_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t req_tag_q;
  address_t req_addr_q;
  count_t fetched_q;

  always_comb begin
    antenna = '0;
    for (int a = MaxAntennas - 1; a >= 0; a--) begin
      if (left_q[a]) begin
        antenna = AntennaWidth'(a);
      end
    end
    antenna_bit = '0;
    antenna_bit[antenna] = 1'b1;
  end

  assign req_free = !req_valid_q || req_ready_i;
  assign issue = (state_q == FetchWalk) && s_valid_q && req_free && !clear;
  assign read_addr = symbol_base_q[antenna] + address_t'({s_sc_q, 2'b00});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      req_valid_q <= 1'b0;
      fetched_q <= '0;
    end else if (clear) begin
      left_q <= '0;
      req_valid_q <= 1'b0;
      fetched_q <= '0;
    end else begin
      if (s_load) begin
        left_q <= antenna_enable_q;
      end else if (issue) begin
        left_q <= left_q & ~antenna_bit;
      end
      if (req_free) begin
        req_valid_q <= issue;
      end
      if (fetch_begin) begin
        fetched_q <= '0;
      end else if (issue && ((left_q & ~antenna_bit) == '0)) begin
        fetched_q <= fetched_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_addr_q <= {read_addr[AddrWidth-1:5], 5'b0};
      req_tag_q <= '{
          word: read_addr[4:2],
          antenna: antenna,
          last: ((left_q & ~antenna_bit) == '0)
      };
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_addr_o  = req_addr_q;
  assign req_tag_o   = req_tag_q;

  // responses fill the buffer, one antenna word per beat
  tag_t beat_tag;
  logic [PositionWidth-1:0] write_position_q;
  count_t received_q;

  assign beat_tag = beat_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_position_q <= '0;
      received_q <= '0;
    end else if (clear || fetch_begin) begin
      write_position_q <= '0;
      received_q <= '0;
    end else if (beat_valid_i && beat_tag.last) begin
      write_position_q <= write_position_q + 1'b1;
      received_q <= received_q + 1'b1;
    end
  end

  // command and its place among the other gathers
  logic cmd_valid_q;
  logic cmd_sent_q;
  symbol_t cmd_symbol_q;
  position_t cmd_position_q;
  logic [OrderWidth-1:0] data_in_q;
  logic [OrderWidth-1:0] data_out_q;
  logic [OrderWidth-1:0] barrier_q;
  logic cmd_take;
  logic term_taken;

  assign cmd_ready_o = abort_i || !cmd_valid_q;
  assign cmd_take = cmd_valid_i && !cmd_valid_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_in_q  <= '0;
      data_out_q <= '0;
    end else if (flush_i) begin
      data_in_q  <= '0;
      data_out_q <= '0;
    end else begin
      if (data_cmd_i) begin
        data_in_q <= data_in_q + 1'b1;
      end
      if (data_done_i) begin
        data_out_q <= data_out_q + 1'b1;
      end
    end
  end

  // the command stays through an abort, so the output it owns stays offered until the flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (flush_i) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_take) begin
      cmd_valid_q <= 1'b1;
    end else if (term_taken) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      cmd_symbol_q <= cmd_i.symbol;
      cmd_position_q <= cmd_i.position;
      barrier_q <= data_in_q;
    end
  end

  assign turn_o = cmd_valid_q && (data_out_q == barrier_q);

  // emission: buffer read, then the output register
  logic emit_begin;
  logic read;
  logic e1_valid_q;
  logic e1_free;
  sc_t e1_sc_q;
  prb_t e1_prb_q;
  logic [PortWidth-1:0] e1_port_q;
  logic [PositionWidth-1:0] read_position_q;
  logic first_q;
  logic out_valid_q;
  logic out_free;
  logic out_load;
  logic term_load;
  grid_t out_q;
  logic [MaxAntennas-1:0][31:0] bank_rdata;

  assign emit_begin = (state_q == FetchFull) && turn_o && !cmd_sent_q && !clear;
  assign out_free = !out_valid_q || grid_ready_i;
  assign out_load = e1_valid_q && out_free && !clear;
  assign e1_free = !e1_valid_q || out_load;
  assign read = (state_q == FetchEmit) && s_valid_q && e1_free && !clear;
  assign s_take = issue ? ((left_q & ~antenna_bit) == '0) : read;
  assign term_load = (state_q == FetchEmit) && walk_done && !r_valid_q && !s_valid_q &&
      !e1_valid_q && out_free && !clear;
  assign term_taken = out_valid_q && grid_ready_i && out_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      read_position_q <= '0;
      first_q <= 1'b0;
      cmd_sent_q <= 1'b0;
    end else if (clear) begin
      e1_valid_q <= 1'b0;
      read_position_q <= '0;
      first_q <= 1'b0;
      cmd_sent_q <= flush_i ? 1'b0 : cmd_sent_q;
    end else begin
      if (e1_free) begin
        e1_valid_q <= read;
      end
      if (emit_begin) begin
        read_position_q <= '0;
      end else if (read) begin
        read_position_q <= read_position_q + 1'b1;
      end
      if (emit_begin) begin
        first_q <= 1'b1;
      end else if (out_load || term_load) begin
        first_q <= 1'b0;
      end
      if (term_load) begin
        cmd_sent_q <= 1'b1;
      end else if (term_taken) begin
        cmd_sent_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      e1_sc_q   <= s_sc_q;
      e1_prb_q  <= s_prb_q;
      e1_port_q <= s_port_q;
    end
  end

  // one bank per antenna, so a beat writes one word and an RE reads all four
  for (genvar a = 0; a < MaxAntennas; a++) begin : g_bank
    if (a < NumAntennas) begin : g_built
      logic write;
      logic bank_read;

      assign write = beat_valid_i && !clear && (beat_tag.antenna == AntennaWidth'(unsigned'(a)));
      assign bank_read = read && antenna_enable_q[a];

      ckd_ram_sp #(
          .Words(PtrsBufferDepth),
          .Width(32)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (write || bank_read),
          .we_i   (write),
          .addr_i (write ? write_position_q : read_position_q),
          .wdata_i(beat_data_i[{beat_tag.word, 5'b0}+:32]),
          .rdata_o(bank_rdata[a])
      );
    end else begin : g_absent
      assign bank_rdata[a] = '0;
    end
  end

  // the output stays offered through an abort until the flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load || term_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load || term_load) begin
      out_q <= '0;
      out_q.layer_data <= '1;
      out_q.symbol <= cmd_symbol_q;
      out_q.position <= cmd_position_q;
      out_q.pass <= PassPtrs;
      out_q.first <= first_q;
      out_q.last <= term_load;
      if (out_load) begin
        for (int unsigned a = 0; a < MaxAntennas; a++) begin
          out_q.re[a] <= antenna_enable_q[a] ? bank_rdata[a] : '0;
        end
        out_q.sc <= e1_sc_q;
        out_q.prb <= e1_prb_q;
        out_q.ptrs_port <= e1_port_q;
      end
    end
  end

  assign grid_valid_o = out_valid_q;
  assign grid_o = out_q;

  // fetch sequence
  logic fetch_full;

  assign fetch_begin = (state_q == FetchSetup) && (setup_q == SetupWidth'(SetupCycles - 1)) &&
      !clear;
  assign walk_begin = fetch_begin || emit_begin;
  assign fetch_full = (state_q == FetchWalk) && walk_done && !r_valid_q && !s_valid_q &&
      !req_valid_q && (received_q == fetched_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FetchIdle;
    end else if (clear) begin
      state_q <= FetchIdle;
    end else begin
      case (state_q)
        FetchIdle: begin
          if (fetch_start) begin
            state_q <= FetchSetup;
          end
        end
        FetchSetup: begin
          if (fetch_begin) begin
            state_q <= FetchWalk;
          end
        end
        FetchWalk: begin
          if (fetch_full) begin
            state_q <= FetchFull;
          end
        end
        FetchFull: begin
          if (emit_begin) begin
            state_q <= FetchEmit;
          end
        end
        FetchEmit: begin
          if (term_load) begin
            state_q <= FetchIdle;
          end
        end
        default: state_q <= FetchIdle;
      endcase
    end
  end

  // A buffered symbol that waits for its command needs no clock. The output held through an
  // abort does not keep the drain waiting on its consumer.
  assign idle_o = (((state_q == FetchIdle) && (pending_q == '0)) || (state_q == FetchFull)) &&
      !req_valid_q && (abort_i || (!cmd_valid_q && !out_valid_q));

`ifndef SYNTHESIS
  grid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    grid_valid_o && !grid_ready_i |=> grid_valid_o && $stable(
      grid_o
  ))
  else $error("ckd_dma_ptrs: grid output changed while stalled");

  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      {req_addr_o, req_tag_o}
  ))
  else $error("ckd_dma_ptrs: read request changed while stalled");

  command_symbol :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    emit_begin |-> (cmd_symbol_q == symbol_q))
  else
    $error(
        "ckd_dma_ptrs: PassPtrs command for symbol %0d, buffer holds %0d", cmd_symbol_q, symbol_q
    );

  command_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    cmd_take |-> started_q || start_i)
  else $error("ckd_dma_ptrs: PassPtrs command before the job ran");

  beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    beat_valid_i |-> (state_q == FetchWalk) && (received_q < fetched_q + count_t'(1)))
  else $error("ckd_dma_ptrs: pt-rs beat outside a fetch");

  buffer_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetched_q <= count_t'(PtrsBufferDepth)) && (received_q <= fetched_q))
  else $error("ckd_dma_ptrs: more REs than the buffer holds");

  read_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read && beat_valid_i))
  else $error("ckd_dma_ptrs: buffer read and write in one cycle");

  emission_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    term_load |-> (32'(read_position_q) == 32'(fetched_q)))
  else $error("ckd_dma_ptrs: emitted %0d REs of %0d fetched", read_position_q, fetched_q);

  antennas_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    (state_q == FetchWalk) |-> (antenna_enable_q != '0))
  else $error("ckd_dma_ptrs: fetch with no antenna in use");

  idle_holds_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o && !abort_i |-> !r_valid_q && !s_valid_q && !e1_valid_q && !req_valid_q &&
        !grid_valid_o && !cmd_valid_q)
  else $error("ckd_dma_ptrs: idle with work held");
`endif

endmodule
