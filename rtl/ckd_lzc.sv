module ckd_lzc #(
    parameter int unsigned Width = 32
) (
    input  logic [          Width-1:0] value_i,
    output logic [$clog2(Width+1)-1:0] count_o,
    output logic                       zero_o
);

  localparam int unsigned CountWidth = unsigned'($clog2(Width + 1));
  localparam int unsigned Levels = unsigned'((Width > 1) ? $clog2(Width) : 1);
  localparam int unsigned Padded = 1 << Levels;
  localparam int unsigned NodeWidth = Levels;

  // ones below the value stop the count at Width
  logic [Padded-1:0] padded;

  if (Padded > Width) begin : g_pad
    assign padded = {value_i, {(Padded - Width) {1'b1}}};
  end else begin : g_no_pad
    assign padded = value_i;
  end

  // binary tree, node 0 of each level on the most significant side
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Padded >> level;

    logic [Nodes-1:0] found;
    logic [Nodes-1:0][NodeWidth-1:0] count;

    for (genvar node = 0; node < Nodes; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign found[node] = padded[Padded-1-node];
        assign count[node] = '0;
      end else begin : g_merge
        logic upper_found;
        logic lower_found;
        logic [NodeWidth-1:0] upper_count;
        logic [NodeWidth-1:0] lower_count;

        assign upper_found = g_level[level-1].found[2*node];
        assign lower_found = g_level[level-1].found[2*node+1];
        assign upper_count = g_level[level-1].count[2*node];
        assign lower_count = g_level[level-1].count[2*node+1];
        assign found[node] = upper_found || lower_found;
        assign count[node] = upper_found ?
            upper_count : (lower_count | (NodeWidth'(1'b1) << (level - 1)));
      end
    end
  end

  assign zero_o = ~|value_i;
  if (CountWidth > NodeWidth) begin : g_count_extend
    assign count_o = g_level[Levels].found[0] ?
        {{(CountWidth - NodeWidth) {1'b0}}, g_level[Levels].count[0]} : CountWidth'(Width);
  end else begin : g_count
    assign count_o = g_level[Levels].found[0] ? g_level[Levels].count[0] : CountWidth'(Width);
  end

endmodule
