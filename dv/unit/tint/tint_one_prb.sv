module tint_one_prb
  import ckd_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      flush_i,
    input  job_t      job_i,
    input  logic      chan_valid_i,
    output logic      chan_ready_o,
    input  chan_t     chan_i,
    input  logic      chan_req_valid_i,
    output logic      chan_req_ready_o,
    input  chan_req_t chan_req_i,
    output logic      chan_rsp_valid_o,
    input  logic      chan_rsp_ready_i,
    output chan_rsp_t chan_rsp_o,
    output logic      idle_o
);

  localparam cfg_t OnePrb = '{
      NumAntennas: 4,
      NumLayers: 4,
      MaxPrbs: 1,
      AddrWidth: 48,
      IdWidth: 4,
      QueueDepth: 16,
      MaxReads: 32,
      MaxWrites: 16
  };

  ckd_tint #(
      .Cfg(OnePrb)
  ) u_tint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .job_i           (job_i),
      .chan_valid_i    (chan_valid_i),
      .chan_ready_o    (chan_ready_o),
      .chan_i          (chan_i),
      .chan_req_valid_i(chan_req_valid_i),
      .chan_req_ready_o(chan_req_ready_o),
      .chan_req_i      (chan_req_i),
      .chan_rsp_valid_o(chan_rsp_valid_o),
      .chan_rsp_ready_i(chan_rsp_ready_i),
      .chan_rsp_o      (chan_rsp_o),
      .idle_o          (idle_o)
  );

endmodule
