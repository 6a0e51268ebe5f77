module ckd_cmd_ptrs_symbols
  import ckd_pkg::*;
(
    // only the dmrs and data flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_symbol_t [SymbolsPerSlot-1:0] symbol_map_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // the distance is kept modulo 4
    /* verilator lint_off UNUSEDSIGNAL */
    input symbol_t symbol_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output symbol_mask_t every_o,
    output symbol_mask_t second_o,
    output symbol_mask_t fourth_o
);

  // Distance modulo 4 from the latest dmrs symbol before each symbol, or from the
  // first symbol of the allocation, so only the two low bits of that symbol are kept.
  // The second symbol of a pair is the latest.
  always_comb begin
    for (int unsigned symbol = 0; symbol < SymbolsPerSlot; symbol++) begin
      logic [1:0] reference;
      logic [1:0] distance;
      logic candidate;

      reference = symbol_start_i[1:0];
      for (int unsigned earlier = 0; earlier < symbol; earlier++) begin
        if (symbol_map_i[earlier].dmrs) begin
          reference = 2'(earlier);
        end
      end
      distance = 2'(symbol) - reference;

      // allocated symbols outside the dmrs
      candidate = symbol_map_i[symbol].data && !symbol_map_i[symbol].dmrs;

      every_o[symbol] = candidate;
      second_o[symbol] = candidate && !distance[0];
      fourth_o[symbol] = candidate && (distance == 2'd0);
    end
  end

endmodule
