module ckd_skid #(
    parameter type T = logic [31:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_o
);

  logic out_valid_q;
  logic skid_valid_q;
  logic in_ready_q;
  T     out_q;
  T     skid_q;
  logic push;
  logic out_free;

  assign push = in_valid_i && in_ready_o;
  assign out_free = !out_valid_q || out_ready_i;

  // valids, with ready low in reset and in the cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else if (flush_i) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else if (push) begin
      skid_valid_q <= 1'b1;
      in_ready_q   <= 1'b0;
    end else begin
      in_ready_q <= !skid_valid_q;
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_q <= skid_q;
      end else if (push) begin
        out_q <= in_i;
      end
    end else if (push) begin
      skid_q <= in_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

`ifndef SYNTHESIS
  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("ckd_skid: output changed while stalled");

  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("ckd_skid: producer changed a stalled input");

  ready_matches_skid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_q |-> !skid_valid_q)
  else $error("ckd_skid: ready while the skid entry is full");

  skid_implies_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q)
  else $error("ckd_skid: skid entry without an output entry");

  valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}))
  else $error("ckd_skid: handshake input is unknown");
`endif

endmodule
