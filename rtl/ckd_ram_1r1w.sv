module ckd_ram_1r1w
  import ckd_pkg::*;
#(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned FlopBits = RamFlopBits
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(Words)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(Words)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o
);

  localparam int unsigned AddrWidth = $clog2(Words);

  if (Words < 2) begin : g_words_check
    $error("ckd_ram_1r1w needs at least two words");
  end

  if (Words * Width <= FlopBits) begin : g_flop

    logic [Width-1:0] memory_q  [Words];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        memory_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= memory_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macro

    localparam int unsigned Kind = ram_macro_choice(Ram1r1wMacros, Words, Width);
    localparam int unsigned MacroDepth = Ram1r1wMacros[Kind].depth;
    localparam int unsigned MacroWidth = Ram1r1wMacros[Kind].width;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned TilesDeep = (Words + MacroDepth - 1) / MacroDepth;
    localparam int unsigned TilesWide = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = TilesWide * MacroWidth;

    logic [AddrWidth-1:0] wr_tile_index;
    logic [AddrWidth-1:0] rd_tile_index;
    logic [MacroAddrWidth-1:0] wr_macro_addr;
    logic [MacroAddrWidth-1:0] rd_macro_addr;
    logic [RowWidth-1:0] macro_wdata;
    logic [TilesDeep-1:0] wr_select;
    logic [TilesDeep-1:0] rd_select;
    logic [TilesDeep-1:0] read_tile_q;
    logic [RowWidth-1:0] row_rdata[TilesDeep];
    // padding bits of the last macro column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RowWidth-1:0] main_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    if (AddrWidth >= MacroAddrWidth) begin : g_macro_addr
      assign wr_macro_addr = wr_addr_i[MacroAddrWidth-1:0];
      assign rd_macro_addr = rd_addr_i[MacroAddrWidth-1:0];
    end else begin : g_macro_addr_extend
      assign wr_macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, wr_addr_i};
      assign rd_macro_addr = {{(MacroAddrWidth - AddrWidth) {1'b0}}, rd_addr_i};
    end

    if (RowWidth > Width) begin : g_wdata_pad
      assign macro_wdata = {{(RowWidth - Width) {1'b0}}, wr_data_i};
    end else begin : g_wdata
      assign macro_wdata = wr_data_i;
    end

    if (AddrWidth > MacroAddrWidth) begin : g_tile_index
      assign wr_tile_index = AddrWidth'(wr_addr_i[AddrWidth-1:MacroAddrWidth]);
      assign rd_tile_index = AddrWidth'(rd_addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_row
      assign wr_tile_index = '0;
      assign rd_tile_index = '0;
    end

    // tile select
    for (genvar row = 0; row < TilesDeep; row++) begin : g_select
      localparam logic [AddrWidth-1:0] Row = AddrWidth'(unsigned'(row));

      assign wr_select[row] = wr_en_i && (wr_tile_index == Row);
      assign rd_select[row] = rd_en_i && (rd_tile_index == Row);
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        read_tile_q <= rd_select;
      end
    end

    // macro array
    for (genvar row = 0; row < TilesDeep; row++) begin : g_row
      for (genvar column = 0; column < TilesWide; column++) begin : g_column
        case (Kind)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (rd_select[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
                .wclk     (clk_i),
                .wen_in   (wr_select[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (rd_select[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
                .wclk     (clk_i),
                .wen_in   (wr_select[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (rd_select[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth]),
                .wclk     (clk_i),
                .wen_in   (wr_select[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}})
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

    assign rd_data_o = main_rdata[Width-1:0];

  end

`ifndef SYNTHESIS
  write_address_in_range :
  assert property (@(posedge clk_i) wr_en_i |-> (32'(wr_addr_i) < Words))
  else $error("ckd_ram_1r1w: write address %0d out of %0d words", wr_addr_i, Words);

  read_address_in_range :
  assert property (@(posedge clk_i) rd_en_i |-> (32'(rd_addr_i) < Words))
  else $error("ckd_ram_1r1w: read address %0d out of %0d words", rd_addr_i, Words);

  enables_known :
  assert property (@(posedge clk_i) !$isunknown({wr_en_i, rd_en_i}))
  else $error("ckd_ram_1r1w: enable is unknown");

  // on each port, a macro row is enabled exactly in the cycles that access an address inside it
  if (Words * Width > FlopBits) begin : g_select_check
    localparam int unsigned CheckDepth = Ram1r1wMacros[ram_macro_choice(
        Ram1r1wMacros, Words, Width
    )].depth;
    localparam int unsigned CheckRows = (Words + CheckDepth - 1) / CheckDepth;

    logic [CheckRows-1:0] write_expected;
    logic [CheckRows-1:0] read_expected;

    for (genvar row = 0; row < CheckRows; row++) begin : g_row
      assign write_expected[row] = wr_en_i && ((32'(wr_addr_i) - row * CheckDepth) < CheckDepth);
      assign read_expected[row]  = rd_en_i && ((32'(rd_addr_i) - row * CheckDepth) < CheckDepth);
    end

    write_selected_on_access :
    assert property (@(posedge clk_i) g_macro.wr_select == write_expected)
    else
      $error("ckd_ram_1r1w: write rows %b enabled for rows %b", g_macro.wr_select, write_expected);

    read_selected_on_access :
    assert property (@(posedge clk_i) g_macro.rd_select == read_expected)
    else $error("ckd_ram_1r1w: read rows %b enabled for rows %b", g_macro.rd_select, read_expected);
  end
`endif

endmodule
