module ckd_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Words);
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MacroKinds = 9;

  // fakeram7 macros of the platform
  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Each macro is charged FlopBits on top of its own bits, so fewer and
  // larger macros win over many small ones of equal waste.
  function automatic int unsigned best_macro(int unsigned words, int unsigned width);
    int unsigned best_kind;
    longint unsigned best_cost;
    best_kind = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      longint unsigned depth;
      longint unsigned bits;
      longint unsigned tiles;
      longint unsigned cost;
      depth = 64'(macro_depth(kind));
      bits  = 64'(macro_width(kind));
      tiles = ((64'(words) + depth - 1) / depth) * ((64'(width) + bits - 1) / bits);
      cost  = tiles * (depth * bits + 64'(FlopBits));
      if (cost < best_cost) begin
        best_cost = cost;
        best_kind = kind;
      end
    end
    return best_kind;
  endfunction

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

    localparam int unsigned Kind = best_macro(Words, Width);
    localparam int unsigned MacroDepth = macro_depth(Kind);
    localparam int unsigned MacroWidth = macro_width(Kind);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned TilesDeep = (Words >= MacroDepth) ? Words / MacroDepth : 1;
    localparam int unsigned TilesWide = (Width >= MacroWidth) ? Width / MacroWidth : 1;
    localparam int unsigned MainWords = (Words >= MacroDepth) ? TilesDeep * MacroDepth : Words;
    localparam int unsigned MainWidth = (Width >= MacroWidth) ? TilesWide * MacroWidth : Width;
    localparam int unsigned RowWidth = TilesWide * MacroWidth;
    localparam int unsigned TailWords = Words - MainWords;
    localparam int unsigned TailWidth = Width - MainWidth;

    logic in_main;
    logic [AddrWidth-1:0] tile_index;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] macro_wdata;
    logic [TilesDeep-1:0] tile_select;
    logic [TilesDeep-1:0] read_tile_q;
    logic read_tail_q;
    logic [RowWidth-1:0] row_rdata[TilesDeep];
    // padding bits of a partly used macro row are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RowWidth-1:0] main_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MainWidth-1:0] tail_rdata;

    assign in_main = (TailWords == 0) || (addr_i < AddrWidth'(MainWords));

    if (AddrWidth >= MacroAddrWidth) begin : g_macro_addr
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
    end else begin : g_macro_addr_extend
      assign macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, addr_i};
    end

    if (RowWidth > MainWidth) begin : g_wdata_pad
      assign macro_wdata = {{(RowWidth - MainWidth) {1'b0}}, wdata_i[MainWidth-1:0]};
    end else begin : g_wdata
      assign macro_wdata = wdata_i[MainWidth-1:0];
    end

    if (AddrWidth > MacroAddrWidth) begin : g_tile_index
      assign tile_index = AddrWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign tile_index = '0;
    end

    // tile select
    for (genvar row = 0; row < TilesDeep; row++) begin : g_select
      assign tile_select[row] = req_i && in_main && (tile_index == AddrWidth'(unsigned'(row)));
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_tile_q <= tile_select;
        read_tail_q <= !in_main;
      end
    end

    // macro array
    for (genvar row = 0; row < TilesDeep; row++) begin : g_row
      for (genvar column = 0; column < TilesWide; column++) begin : g_column
        case (Kind)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_select[row]),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
                .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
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

    // leftover rows
    if (TailWords > 0) begin : g_depth_tail
      localparam int unsigned SubWords = (TailWords < 2) ? 2 : TailWords;
      localparam int unsigned SubAddrWidth = $clog2(SubWords);

      logic [SubAddrWidth-1:0] tail_addr;

      assign tail_addr = SubAddrWidth'(addr_i - AddrWidth'(MainWords));

      ckd_ram_sp #(
          .Words(SubWords),
          .Width(MainWidth)
      ) u_tail (
          .clk_i  (clk_i),
          .req_i  (req_i && !in_main),
          .we_i   (we_i),
          .addr_i (tail_addr),
          .wdata_i(wdata_i[MainWidth-1:0]),
          .rdata_o(tail_rdata)
      );
    end else begin : g_no_depth_tail
      assign tail_rdata = '0;
    end

    assign rdata_o[MainWidth-1:0] = read_tail_q ? tail_rdata : main_rdata[MainWidth-1:0];

    // leftover columns
    if (TailWidth > 0) begin : g_width_tail
      ckd_ram_sp #(
          .Words(Words),
          .Width(TailWidth)
      ) u_tail (
          .clk_i  (clk_i),
          .req_i  (req_i),
          .we_i   (we_i),
          .addr_i (addr_i),
          .wdata_i(wdata_i[Width-1:MainWidth]),
          .rdata_o(rdata_o[Width-1:MainWidth])
      );
    end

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
`endif

endmodule
