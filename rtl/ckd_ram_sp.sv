module ckd_ram_sp
  import ckd_pkg::*;
#(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned FlopBits = RamFlopBits
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Words);

  typedef struct packed {
    int unsigned main;
    int unsigned tail;
  } layout_t;

  // elaboration evaluates the layout functions into parameters, so they never run in simulation
  // verilator coverage_off
  function automatic longint unsigned tiles(ram_macro_t macro, int unsigned words,
                                            int unsigned width);
    longint unsigned depth;
    longint unsigned bits;
    depth = 64'(macro.depth);
    bits  = 64'(macro.width);
    return ((64'(words) + depth - 1) / depth) * ((64'(width) + bits - 1) / bits);
  endfunction

  function automatic longint unsigned macro_cost(ram_macro_t macro);
    return 64'(macro.depth) * 64'(macro.width) + 64'(RamFlopBits);
  endfunction

  // The full rows take the macro of ram_macro_choice, or another macro whose
  // depth leaves a remainder that a shallower macro holds in one last row.
  // The pair is taken when it costs fewer bits under the same rule and needs
  // no more macros, because every macro leaks the same whatever its size.
  function automatic layout_t macro_layout(int unsigned words, int unsigned width);
    layout_t best;
    longint unsigned best_cost;
    longint unsigned uniform_count;
    best.main = ram_macro_choice(RamSpMacros, words, width);
    best.tail = best.main;
    best_cost = tiles(RamSpMacros[best.main], words, width) * macro_cost(RamSpMacros[best.main]);
    uniform_count = tiles(RamSpMacros[best.main], words, width);
    for (int unsigned main = 0; main < RamMacroSlots; main++) begin
      for (int unsigned tail = 0; tail < RamMacroSlots; tail++) begin
        int unsigned main_depth;
        int unsigned tail_depth;
        int unsigned rest;
        longint unsigned full_rows;
        longint unsigned count;
        longint unsigned cost;
        main_depth = RamSpMacros[main].depth;
        tail_depth = RamSpMacros[tail].depth;
        if (main_depth != 0 && tail_depth != 0 && tail_depth < main_depth &&
            words > main_depth) begin
          rest = words % main_depth;
          full_rows = 64'(words / main_depth);
          if (rest != 0 && rest <= tail_depth) begin
            count = full_rows * tiles(RamSpMacros[main], main_depth, width) +
                tiles(RamSpMacros[tail], rest, width);
            cost = full_rows * tiles(RamSpMacros[main], main_depth, width) *
                macro_cost(RamSpMacros[main]) +
                tiles(RamSpMacros[tail], rest, width) * macro_cost(RamSpMacros[tail]);
            if (cost < best_cost && count <= uniform_count) begin
              best_cost = cost;
              best.main = main;
              best.tail = tail;
            end
          end
        end
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  if (Words < 2) begin : g_words_check
    $error("ckd_ram_sp needs at least two words");
  end

  if (Words * Width <= FlopBits) begin : g_flop

    logic [Width-1:0] memory_q[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam layout_t Layout = macro_layout(Words, Width);
    localparam int unsigned Kind = Layout.main;
    localparam int unsigned TailKind = Layout.tail;
    localparam int unsigned MacroDepth = RamSpMacros[Kind].depth;
    localparam int unsigned MacroWidth = RamSpMacros[Kind].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned TailWidth = RamSpMacros[TailKind].width;
    localparam int unsigned TilesDeep = (Words + MacroDepth - 1) / MacroDepth;
    localparam int unsigned TilesWide = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned TailWide = (Width + TailWidth - 1) / TailWidth;
    localparam int unsigned RowWidth = (TilesWide * MacroWidth > TailWide * TailWidth) ?
        TilesWide * MacroWidth : TailWide * TailWidth;

    logic [AddrWidth-1:0] tile_index;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] macro_wdata;
    logic [TilesDeep-1:0] tile_select;
    logic [TilesDeep-1:0] read_tile_q;
    logic [RowWidth-1:0] row_rdata[TilesDeep];
    // padding bits of the last macro column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RowWidth-1:0] main_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    if (AddrWidth >= MacroAddrWidth) begin : g_macro_addr
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
    end else begin : g_macro_addr_extend
      assign macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, addr_i};
    end

    if (RowWidth > Width) begin : g_wdata_pad
      assign macro_wdata = {{(RowWidth - Width) {1'b0}}, wdata_i};
    end else begin : g_wdata
      assign macro_wdata = wdata_i;
    end

    if (AddrWidth > MacroAddrWidth) begin : g_tile_index
      assign tile_index = AddrWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign tile_index = '0;
    end

    // tile select
    for (genvar row = 0; row < TilesDeep; row++) begin : g_select
      assign tile_select[row] = req_i && (tile_index == AddrWidth'(unsigned'(row)));
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_tile_q <= tile_select;
      end
    end

    // macro array; the last row holds fewer words than the main depth, so it
    // takes the low address bits of its own macro
    for (genvar row = 0; row < TilesDeep; row++) begin : g_row
      localparam int unsigned RowKind = (row == TilesDeep - 1) ? TailKind : Kind;
      localparam int unsigned RowMacroWidth = RamSpMacros[RowKind].width;
      localparam int unsigned RowAddrWidth = $clog2(RamSpMacros[RowKind].depth);
      localparam int unsigned Columns = (Width + RowMacroWidth - 1) / RowMacroWidth;

      logic [RowAddrWidth-1:0] row_addr;

      assign row_addr = macro_addr[RowAddrWidth-1:0];

      if (Columns * RowMacroWidth < RowWidth) begin : g_rdata_pad
        assign row_rdata[row][RowWidth-1:Columns*RowMacroWidth] = '0;
      end

      for (genvar column = 0; column < Columns; column++) begin : g_column
        case (RowKind)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(row_addr),
                .wd_in  (macro_wdata[column*RowMacroWidth+:RowMacroWidth]),
                .rd_out (row_rdata[row][column*RowMacroWidth+:RowMacroWidth])
            );
          end
        endcase
      end
    end

    // read mux
    always_comb begin
      main_rdata = '0;
      for (int unsigned row = 0; row < TilesDeep; row++) begin
        if (read_tile_q[row]) begin
          main_rdata = main_rdata | row_rdata[row];
        end
      end
    end

    assign rdata_o = main_rdata[Width-1:0];

  end

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Words))
  else $error("ckd_ram_sp: address %0d out of %0d words", addr_i, Words);

  request_known :
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("ckd_ram_sp: request is unknown");

  access_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("ckd_ram_sp: write enable or address is unknown");

  // A macro row is selected exactly in the cycles that access an address inside it. The write
  // enable of the macros is shared and acts only with the select.
  if (Words * Width > FlopBits) begin : g_select_check
    localparam layout_t CheckLayout = macro_layout(Words, Width);
    localparam int unsigned CheckDepth = RamSpMacros[CheckLayout.main].depth;
    localparam int unsigned CheckRows = (Words + CheckDepth - 1) / CheckDepth;

    logic [CheckRows-1:0] select_expected;

    for (genvar row = 0; row < CheckRows; row++) begin : g_row
      assign select_expected[row] = req_i && ((32'(addr_i) - row * CheckDepth) < CheckDepth);
    end

    macro_selected_on_access :
    assert property (@(posedge clk_i) g_macro.tile_select == select_expected)
    else
      $error(
          "ckd_ram_sp: macro rows %b selected for rows %b", g_macro.tile_select, select_expected
      );
  end
`endif

endmodule
