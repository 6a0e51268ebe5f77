module ckd_cmd_positions
  import ckd_pkg::*;
(
    input logic mapping_type_b_i,
    input logic double_symbol_i,
    input logic typea_pos3_i,
    input logic [1:0] additional_positions_i,
    input logic [SymbolWidth:0] duration_i,
    output logic found_o,
    output logic [2:0] count_o,
    output symbol_t [MaxPositions-1:0] symbol_o
);

  // one column of a table row: l0 plus up to three added symbols
  typedef struct packed {
    logic found;
    logic [1:0] added;
    symbol_t [MaxPositions-2:0] symbol;
  } column_t;

  localparam column_t NoEntry = '0;
  localparam symbol_t TypeAPos2 = 2;
  localparam symbol_t TypeAPos3 = 3;

  function automatic column_t entry(input logic [1:0] added, input symbol_t first = '0,
                                    input symbol_t second = '0, input symbol_t third = '0);
    entry.found = 1'b1;
    entry.added = added;
    entry.symbol[0] = first;
    entry.symbol[1] = second;
    entry.symbol[2] = third;
  endfunction

  function automatic column_t pick(input logic [1:0] select, input column_t pos0,
                                   input column_t pos1, input column_t pos2, input column_t pos3);
    case (select)
      2'd0: pick = pos0;
      2'd1: pick = pos1;
      2'd2: pick = pos2;
      default: pick = pos3;
    endcase
  endfunction

  column_t column;

  // TS 38.211 section 6.4.1.1.3, no intra-slot frequency hopping, columns for
  // dmrs-AdditionalPosition 0 to 3; l0 is implied
  always_comb begin
    column = NoEntry;
    case ({
      double_symbol_i, mapping_type_b_i
    })
      // table 6.4.1.1.3-3, mapping type A
      2'b00: begin
        case (duration_i)
          5'd4, 5'd5, 5'd6, 5'd7:
          column = pick(additional_positions_i, entry(0), entry(0), entry(0), entry(0));
          5'd8, 5'd9:
          column = pick(additional_positions_i, entry(0), entry(1, 7), entry(1, 7), entry(1, 7));
          5'd10, 5'd11:
          column =
              pick(additional_positions_i, entry(0), entry(1, 9), entry(2, 6, 9), entry(2, 6, 9));
          5'd12:
          column = pick(additional_positions_i, entry(0), entry(1, 9), entry(2, 6, 9),
                        entry(3, 5, 8, 11));
          5'd13, 5'd14:
          column = pick(additional_positions_i, entry(0), entry(1, 11), entry(2, 7, 11),
                        entry(3, 5, 8, 11));
          default: column = NoEntry;
        endcase
      end

      // table 6.4.1.1.3-3, mapping type B
      2'b01: begin
        case (duration_i)
          5'd1, 5'd2, 5'd3, 5'd4:
          column = pick(additional_positions_i, entry(0), entry(0), entry(0), entry(0));
          5'd5, 5'd6, 5'd7:
          column = pick(additional_positions_i, entry(0), entry(1, 4), entry(1, 4), entry(1, 4));
          5'd8, 5'd9:
          column =
              pick(additional_positions_i, entry(0), entry(1, 6), entry(2, 3, 6), entry(2, 3, 6));
          5'd10, 5'd11:
          column = pick(additional_positions_i, entry(0), entry(1, 8), entry(2, 4, 8),
                        entry(3, 3, 6, 9));
          5'd12, 5'd13, 5'd14:
          column = pick(additional_positions_i, entry(0), entry(1, 10), entry(2, 5, 10),
                        entry(3, 3, 6, 9));
          default: column = NoEntry;
        endcase
      end

      // table 6.4.1.1.3-4, mapping type A
      2'b10: begin
        case (duration_i)
          5'd4, 5'd5, 5'd6, 5'd7, 5'd8, 5'd9:
          column = pick(additional_positions_i, entry(0), entry(0), NoEntry, NoEntry);
          5'd10, 5'd11, 5'd12:
          column = pick(additional_positions_i, entry(0), entry(1, 8), NoEntry, NoEntry);
          5'd13, 5'd14:
          column = pick(additional_positions_i, entry(0), entry(1, 10), NoEntry, NoEntry);
          default: column = NoEntry;
        endcase
      end

      // table 6.4.1.1.3-4, mapping type B
      default: begin
        case (duration_i)
          5'd5, 5'd6, 5'd7:
          column = pick(additional_positions_i, entry(0), entry(0), NoEntry, NoEntry);
          5'd8, 5'd9:
          column = pick(additional_positions_i, entry(0), entry(1, 5), NoEntry, NoEntry);
          5'd10, 5'd11:
          column = pick(additional_positions_i, entry(0), entry(1, 7), NoEntry, NoEntry);
          5'd12, 5'd13, 5'd14:
          column = pick(additional_positions_i, entry(0), entry(1, 9), NoEntry, NoEntry);
          default: column = NoEntry;
        endcase
      end
    endcase
  end

  // l0 is relative to the slot for type A and to the allocation for type B
  assign found_o = column.found;
  assign count_o = column.found ? 3'(column.added) + 3'd1 : 3'd0;
  assign symbol_o[0] = mapping_type_b_i ? '0 : (typea_pos3_i ? TypeAPos3 : TypeAPos2);

  for (genvar index = 1; index < MaxPositions; index++) begin : g_symbol
    assign symbol_o[index] = column.symbol[index-1];
  end

endmodule
