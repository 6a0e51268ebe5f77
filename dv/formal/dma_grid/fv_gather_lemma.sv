// the ckd_dma_gather lemmas, asserted by dv/formal/dma_grid and assumed by the top-level gate
// proof
module fv_gather_lemma
  import ckd_pkg::*;
#(
    parameter bit Assume = 1'b0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush_i,
    input logic        abort_i,
    input logic        gather_valid_i,
    input logic        gather_ready_i,
    input gather_cmd_t gather_i,
    input logic        beat_valid_i,
    input logic        grid_valid_i,
    input logic        grid_ready_i,
    input grid_t       grid_i,
    input logic        idle_i
);

  // idle in the last cycle, with no gather command, abort or read beat
  logic quiet_q = 1'b0;

  always_ff @(posedge clk_i) begin
    quiet_q <= rst_ni && idle_i && !abort_i && !gather_valid_i && !beat_valid_i;
  end

  // the last command of the second estimation pass in and out, and estimation commands after it
  logic command_taken;
  logic end_in_q = 1'b0;
  logic late_q = 1'b0;
  logic end_out_q = 1'b0;

  assign command_taken = gather_valid_i && gather_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      end_in_q  <= 1'b0;
      late_q    <= 1'b0;
      end_out_q <= 1'b0;
    end else begin
      if (command_taken && (gather_i.pass == PassEst2) && gather_i.last_of_pass) begin
        end_in_q <= 1'b1;
      end
      if (command_taken && end_in_q && (gather_i.pass != PassData)) begin
        late_q <= 1'b1;
      end
      if (grid_valid_i && grid_ready_i && (grid_i.pass == PassEst2) && grid_i.last_of_pass) begin
        end_out_q <= 1'b1;
      end
    end
  end

  logic est_valid;

  assign est_valid = grid_valid_i && (grid_i.pass != PassData);

  if (Assume) begin : g_assume
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        gather_quiet_when_idle : assume (!idle_i || abort_i || !grid_valid_i);
        gather_stays_idle : assume (!quiet_q || idle_i);
        gather_est_ends : assume (!(end_out_q && !late_q) || !est_valid);
        gather_end_follows : assume (!end_out_q || end_in_q);
      end
    end
  end else begin : g_assert
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        gather_quiet_when_idle : assert (!idle_i || abort_i || !grid_valid_i);
        gather_stays_idle : assert (!quiet_q || idle_i);
        gather_est_ends : assert (!(end_out_q && !late_q) || !est_valid);
        gather_end_follows : assert (!end_out_q || end_in_q);
      end
    end
  end

endmodule
