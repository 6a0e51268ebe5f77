// ckd_top in a reduced configuration on a harness memory and a register script
module fv_top
  import ckd_pkg::*;
#(
    parameter int unsigned MaxPrbs = 2,
    parameter bit Completion = 1'b0,
    parameter int unsigned MaxWait = 2,
    parameter int unsigned Bound = 1000,
    parameter bit RecordCheck = 1'b1,
    parameter bit LightJob = 1'b0,
    parameter bit LightPlaced = 1'b0,
    parameter int unsigned LateCount = 0
) (
    input logic clk_i,

    input logic [DescBits-1:0] desc_i,
    input logic [BeatBits-1:0] data_i,
    input logic [         3:0] stall_i,
    input logic                free_valid_i,
    input logic [         2:0] free_select_i,
    input logic [        31:0] free_data_i
);

  localparam cfg_t Cfg = '{
      NumAntennas: 1,
      NumLayers: 1,
      MaxPrbs: MaxPrbs,
      AddrWidth: AxiAddrWidth,
      IdWidth: AxiIdWidth,
      QueueDepth: 2,
      MaxReads: 2,
      MaxWrites: 2
  };

  localparam addr_t RecordBase = 64'h4_0000;

  // setup script: completion ring base, both rings of two entries, interrupts, enable, doorbell
  localparam int unsigned Steps = 6;
  localparam logic [Steps-1:0][11:0] ScriptAddr = {
    12'h02C, 12'h004, 12'h010, 12'h048, 12'h028, 12'h040
  };
  localparam logic [Steps-1:0][31:0] ScriptData = {
    32'd1, 32'd1, 32'h5, 32'd1, 32'd1, 32'(RecordBase)
  };

  // ABORT, CTRL, DRING_PROD, SLOT_READY, CRING_CONS
  localparam logic [4:0][11:0] FreeAddr = {12'h018, 12'h02C, 12'h004, 12'h014, 12'h050};

  // The clock-gate latches are transparent while the clock input is low. The single-clock
  // model holds it low, so each gate takes the enable of its own cycle.
`ifndef VERILATOR
  always_comb begin
    assume (!clk_i);
  end
`endif

  // reset for the first cycles, from the harness's own initial value
  logic [1:0] reset_count_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = reset_count_q == 2'd3;

  // descriptors the harness allows; the completion proof keeps the one taken in reset
  logic [DescBits-1:0] desc_held_q;
  logic [DescBits-1:0] desc_bits;
  desc_t desc;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      desc_held_q <= desc_i;
    end
  end

  // light job class: the fixed fields are constants rather than assumptions, so that the
  // model folds them, and the free fields are restricted below. The PT-RS group is fixed at
  // zero, so the light bound is not proven for a light job with PT-RS.
  function automatic desc_t light_fixed();
    desc_t job;
    job = '0;
    job.prb_count = prb_t'(1);
    job.mapping_type_b = 1'b1;
    job.symbol_count = symbol_t'(2);
    job.num_antennas = 3'd1;
    job.num_layers = 3'd1;
    job.layer[0].qm = 4'd2;
    job.slot_number = 5'd7;
    job.carrier_start = CrbWidth'(100);
    job.prb_start = prb_t'(102);
    job.symbol_start = symbol_t'(5);
    job.cdm_no_data = 2'd1;
    job.cov_group_log2 = 3'd1;
    job.layer[0].stream = 2'd1;
    job.grid_base[0] = addr_t'('h7fe4_4f37_7a40);
    job.symbol_stride = 32'h10ec;
    job.llr_base[1] = addr_t'('h3d7c_cbf0_c0c0);
    return job;
  endfunction

  function automatic desc_t light_free_mask();
    desc_t mask;
    mask = '0;
    if (LightPlaced) begin
      mask.tag = '1;
      mask.dmrs_scale = '1;
      mask.diag_load = '1;
      mask.layer[0].nid0 = '1;
      mask.layer[0].nid1 = '1;
      return mask;
    end
    mask.tag = '1;
    mask.slot_number = '1;
    mask.end_of_slot = 1'b1;
    mask.irq = 1'b1;
    mask.carrier_start = '1;
    mask.prb_start = '1;
    mask.symbol_start = '1;
    mask.cdm_no_data = '1;
    mask.cdm_scramble_en = 1'b1;
    mask.dmrs_scale = '1;
    mask.cov_group_log2 = '1;
    mask.fir_bank = 1'b1;
    mask.diag_load = '1;
    mask.layer[0].nid0 = '1;
    mask.layer[0].nid1 = '1;
    mask.layer[0].nscid = 1'b1;
    mask.layer[0].wt_neg = 1'b1;
    mask.layer[0].wf_neg = 1'b1;
    mask.layer[0].cdm_group = '1;
    mask.layer[0].delta = '1;
    mask.layer[0].stream = '1;
    mask.grid_base[0] = '1;
    mask.symbol_stride = '1;
    mask.llr_base = '1;
    return mask;
  endfunction

  localparam desc_t LightFixed = light_fixed();
  localparam desc_t LightFreeMask = light_free_mask();

  logic [DescBits-1:0] desc_light;

  assign desc_light = (desc_held_q & LightFreeMask) | (LightFixed & ~LightFreeMask);
  assign desc_bits = LightJob ? desc_light : Completion ? desc_held_q : desc_i;
  assign desc = desc_t'(desc_bits);

  // The descriptor is taken in reset, so it is restricted once reset ends. Before that the
  // held copy is still at its initial value, which is zero in the light model.
  always_comb begin
    if (rst_n) begin
      assume (!desc.dfts);
      assume (desc.slot_seq == '0);
      assume (desc.prb_count <= prb_t'(MaxPrbs));
      if (Completion) begin
        assume (desc.prb_count == prb_t'(1));
        assume (desc.num_antennas == 3'd1);
        assume (desc.num_layers == 3'd1);
      end
      if (LightJob) begin
        assume (desc.slot_number < 5'(SlotsPerFrame));
        assume (desc.carrier_start <= CrbWidth'(MaxCarrierStart));
        assume (desc.prb_start < prb_t'(CarrierPrbs));
        assume (desc.symbol_start <= symbol_t'(SymbolsPerSlot - 2));
        assume (desc.cdm_no_data == 2'd1 || desc.cdm_no_data == 2'd2);
        assume (2'(desc.layer[0].cdm_group) < desc.cdm_no_data);
        assume (desc.layer[0].delta == 3'(desc.layer[0].cdm_group));
        assume (desc.cov_group_log2 <= 3'd4);
        assume (desc.grid_base[0][1:0] == 2'd0);
        assume (desc.symbol_stride[1:0] == 2'd0);
        for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
          assume (desc.llr_base[stream][4:0] == 5'd0);
        end
      end
    end
  end

  // LLR arrays lie outside the completion ring, so a ring write is always a record
  localparam addr_t RingEnd = RecordBase + addr_t'(2 * RecordBytes);
  localparam int unsigned LlrSpan = 4096;

  always_comb begin
    if (rst_n && Completion) begin
      for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
        assume ((AxiAddrWidth + 1)'(desc.llr_base[stream]) + LlrSpan <=
                (AxiAddrWidth + 1)'(RecordBase) || desc.llr_base[stream] >= RingEnd);
      end
    end
  end

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  logic irq;
  logic doorbell;
  logic script_done;

  ckd_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .irq_o     (irq)
  );

  fv_axi_mem #(
      .MaxWait(MaxWait)
  ) u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .desc_i   (desc_bits),
      .data_i   (data_i),
      .stall_i  (stall_i)
  );

  fv_lite_script #(
      .Steps     (Steps),
      .Addr      (ScriptAddr),
      .Data      (ScriptData),
      .FreeWrites(!Completion),
      .FreeCount (5),
      .FreeAddr  (FreeAddr)
  ) u_lite (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .lite_req_o   (lite_req),
      .lite_rsp_i   (lite_rsp),
      .free_valid_i (free_valid_i),
      .free_select_i(free_select_i),
      .free_data_i  (free_data_i),
      .doorbell_o   (doorbell),
      .script_done_o(script_done)
  );

  // record written: the response of a write burst into the completion ring
  logic record_burst_q;
  logic record_written;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      record_burst_q <= 1'b0;
    end else if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      record_burst_q <= (axi_req.aw.addr >= RecordBase) && (axi_req.aw.addr < RingEnd);
    end
  end

  assign record_written = record_burst_q && axi_rsp.b_valid && axi_req.b_ready;

  // status of the record, from the first beat of its burst
  logic record_first_q;
  logic record_ok_q;
  record_t record_head;

  assign record_head = record_t'({(RecordBits - BeatBits)'(0), axi_req.w.data});

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      record_first_q <= 1'b0;
      record_ok_q    <= 1'b0;
    end else if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      record_first_q <= (axi_req.aw.addr >= RecordBase) && (axi_req.aw.addr < RingEnd);
    end else if (axi_req.w_valid && axi_rsp.w_ready && record_first_q) begin
      record_first_q <= 1'b0;
      record_ok_q    <= record_head.status == StatusOk;
    end
  end

  // cycles since the doorbell, held at Bound
  localparam int unsigned CountWidth = $clog2(Bound + 1);

  logic counting_q;
  logic record_seen_q;
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      counting_q    <= 1'b0;
      record_seen_q <= 1'b0;
      count_q       <= '0;
    end else begin
      if (doorbell) begin
        counting_q <= 1'b1;
        count_q    <= CountWidth'(1);
      end else if (counting_q && count_q != CountWidth'(Bound)) begin
        count_q <= count_q + 1'b1;
      end
      if (counting_q && record_written) begin
        record_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n && Completion && RecordCheck) begin
      record_in_bound :
      assert (!counting_q || count_q != CountWidth'(Bound) || record_seen_q || record_written);
      record_reached : cover (record_seen_q);
    end
    // fails on a trace whose OK record comes LateCount cycles or more after the doorbell,
    // which shows how close to the bound a light job can come
    if (rst_n && LightJob && LateCount != 0) begin
      record_before_late :
      assert (!(record_written && record_ok_q && count_q >= CountWidth'(LateCount)));
    end
  end

`ifdef VERILATOR
  if (Completion && RecordCheck) begin : g_record_sva
    record_in_bound_sva :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        counting_q && count_q == CountWidth'(Bound) |-> record_seen_q || record_written);
  end
`endif

endmodule
