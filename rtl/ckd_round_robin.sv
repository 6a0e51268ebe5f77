module ckd_round_robin #(
    parameter  int unsigned Count      = 4,
    localparam int unsigned IndexWidth = unsigned'($clog2(Count))
) (
    input  logic [     Count-1:0] request_i,
    input  logic [IndexWidth-1:0] last_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  if (Count < 2) begin : g_count_check
    $error("ckd_round_robin needs at least two requesters");
  end

  // first request after the last grant, which itself comes last
  always_comb begin
    valid_o = 1'b0;
    index_o = '0;
    for (int unsigned step = 1; step <= Count; step++) begin
      logic [  IndexWidth:0] sum;
      logic [IndexWidth-1:0] candidate;
      sum = {1'b0, last_i} + (IndexWidth + 1)'(step);
      candidate = (sum >= (IndexWidth + 1)'(Count)) ? IndexWidth'(sum - (IndexWidth + 1)'(Count)) :
          IndexWidth'(sum);
      if (!valid_o && request_i[candidate]) begin
        valid_o = 1'b1;
        index_o = candidate;
      end
    end
  end

endmodule
