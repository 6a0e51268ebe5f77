// Stands in for the gather of ckd_dma, whose lane counters the held-beat
// tests of the testbench read by name and a netlist no longer has. The lanes
// read as empty, so a held-beat test on a gate-level build finds no held beat
// and fails. The gate target runs only the model case, which reads neither.
module ckd_gate_dma_gather;

  localparam int Lanes = 4;
  localparam int CountWidth = 4;

  wire idle_o = 1'b1;

  if (1) begin : u_lanes
    wire [Lanes-1:0][CountWidth-1:0] stored_q = '0;
  end

endmodule
