module ckd_cmd_ring
  import ckd_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned TimeWidth = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 enable_i,
    input  logic                 fatal_i,
    output logic                 discard_o,
    output logic [TimeWidth-1:0] time_o,

    input  addr_t       dring_base_i,
    input  ring_index_t dring_mask_i,
    input  ring_index_t dring_prod_i,
    input  logic        dring_reset_i,
    output ring_index_t dring_cons_o,
    input  addr_t       cring_base_i,
    input  ring_index_t cring_mask_i,
    input  ring_index_t cring_cons_i,
    input  logic        cring_reset_i,
    output ring_index_t cring_prod_o,
    output logic        cring_room_o,
    output addr_t       record_addr_o,

    input  logic        abort_valid_i,
    input  ring_index_t abort_index_i,
    output logic        abort_run_o,
    output logic        abort_miss_o,
    output logic        abort_late_o,

    output logic      desc_req_valid_o,
    input  logic      desc_req_ready_i,
    output desc_req_t desc_req_o,

    input  logic       desc_beat_valid_i,
    output logic       desc_beat_ready_o,
    input  desc_beat_t desc_beat_i,
    output logic       desc_error_o,

    output logic                        head_valid_o,
    output ring_index_t                 head_index_o,
    output logic                        head_abort_o,
    output logic        [TimeWidth-1:0] head_issue_time_o,
    output logic                        head_blocked_o,
    input  logic                        head_read_i,
    input  logic        [          2:0] head_beat_i,
    output logic        [ BeatBits-1:0] head_data_o,

    input logic job_active_i,
    input logic job_abortable_i,
    input logic job_late_i,
    input logic pop_i,
    input logic record_error_i,

    output logic [StatusQueueWidth-1:0] queue_count_o,
    output logic                        fetch_busy_o,
    output logic                        idle_o
);

  localparam int unsigned Depth = Cfg.QueueDepth;
  localparam int unsigned EntryBits = $clog2(Depth);
  localparam int unsigned PointerWidth = EntryBits + 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BeatIndexBits = $clog2(DescBeats);
  localparam int unsigned RamWords = Depth * DescBeats;
  localparam int unsigned DescShift = $clog2(DescBytes);
  localparam int unsigned RecordShift = $clog2(RecordBytes);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [CountWidth-1:0] count_t;

  // time base for job_cycles
  logic [TimeWidth-1:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  assign time_o = time_q;

  // queue pointers: head..fill complete, fill..alloc in flight
  pointer_t head_q;
  pointer_t fill_q;
  pointer_t alloc_q;
  count_t outstanding_q;
  logic [BeatIndexBits-1:0] beat_q;
  ring_index_t cons_q;
  ring_index_t cring_prod_q;

  ring_index_t [Depth-1:0] entry_index_q;
  logic [Depth-1:0] entry_abort_q;
  logic [Depth-1:0][TimeWidth-1:0] entry_time_q;

  entry_t head_entry;
  pointer_t used;
  pointer_t kept_fetches;
  logic dropping;
  logic discard;

  assign head_entry = head_q[EntryBits-1:0];
  assign used = alloc_q - head_q;
  assign kept_fetches = alloc_q - fill_q;
  assign dropping = (PointerWidth'(outstanding_q) != kept_fetches);
  assign discard = !enable_i || fatal_i;
  assign discard_o = discard;

  // fetch issue
  logic desc_req_valid_q;
  desc_req_t desc_req_q;
  logic ring_empty;
  pointer_t occupied;
  logic queue_room;
  logic issue;

  // A dropped fetch keeps its place until its beats are back, so the fetch count never passes
  // the queue depth, however many fetches ckd_dma takes at once.
  assign ring_empty = (dring_prod_i == cons_q);
  assign occupied = (fill_q - head_q) + PointerWidth'(outstanding_q);
  assign queue_room = (occupied < PointerWidth'(Depth));
  assign issue = !discard && !ring_empty && queue_room && (!desc_req_valid_q || desc_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_req_valid_q <= 1'b0;
    end else if (issue) begin
      desc_req_valid_q <= 1'b1;
    end else if (desc_req_ready_i) begin
      desc_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      desc_req_q.addr <= dring_base_i + (addr_t'(cons_q) << DescShift);
    end
  end

  assign desc_req_valid_o = desc_req_valid_q;
  assign desc_req_o = desc_req_q;

  // beat receive
  logic beat_fire;
  logic beat_last;
  logic beat_write;

  // beats win the single ram port, because ckd_dma has no room to hold them back
  assign desc_beat_ready_o = 1'b1;
  assign beat_fire = desc_beat_valid_i;
  assign beat_last = beat_fire && desc_beat_i.last;
  assign beat_write = beat_fire && !dropping;
  assign desc_error_o = beat_fire && desc_beat_i.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (beat_last) begin
        beat_q <= '0;
      end else if (beat_fire) begin
        beat_q <= beat_q + 1'b1;
      end
      outstanding_q <= outstanding_q + count_t'(issue) - count_t'(beat_last);
    end
  end

  // discard keeps the started head job only. a job drained by a fatal error writes no record,
  // so its entry goes too once the job ends, and the rewind then lands on its own index.
  pointer_t keep_pointer;

  assign keep_pointer = head_q + pointer_t'(job_active_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      fill_q  <= '0;
      alloc_q <= '0;
      cons_q  <= '0;
    end else begin
      if (pop_i && (head_q != alloc_q)) begin
        head_q <= head_q + 1'b1;
      end
      if (discard) begin
        alloc_q <= keep_pointer;
        fill_q  <= keep_pointer;
      end else begin
        if (issue) begin
          alloc_q <= alloc_q + 1'b1;
        end
        if (beat_last && !dropping) begin
          fill_q <= fill_q + 1'b1;
        end
      end
      if (dring_reset_i) begin
        cons_q <= '0;
      end else if (record_error_i) begin
        cons_q <= entry_index_q[head_entry];
      end else if (discard) begin
        if (keep_pointer != alloc_q) begin
          cons_q <= entry_index_q[keep_pointer[EntryBits-1:0]];
        end
      end else if (issue) begin
        cons_q <= (cons_q + 1'b1) & dring_mask_i;
      end
    end
  end

  // abort lookup over the queued entries and the running one
  logic [Depth-1:0] entry_valid;
  logic [Depth-1:0] queued_match;
  logic running_match;
  logic head_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      pointer_t offset;
      offset = pointer_t'(entry) - pointer_t'(head_entry);
      offset[EntryBits] = 1'b0;
      entry_valid[entry] = (offset < used);
      queued_match[entry] = abort_valid_i && entry_valid[entry] &&
          !(job_active_i && (entry_t'(entry) == head_entry)) &&
          (entry_index_q[entry] == abort_index_i);
    end
  end

  assign head_match = (entry_index_q[head_entry] == abort_index_i) && (used != '0);
  assign running_match = abort_valid_i && job_active_i && head_match;
  assign abort_run_o = running_match && job_abortable_i;
  assign abort_late_o = running_match && job_late_i;
  assign abort_miss_o = abort_valid_i && !running_match && (queued_match == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_abort_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (issue && (alloc_q[EntryBits-1:0] == entry_t'(entry))) begin
          entry_abort_q[entry] <= 1'b0;
        end else if (queued_match[entry]) begin
          entry_abort_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      entry_index_q[alloc_q[EntryBits-1:0]] <= cons_q;
      entry_time_q[alloc_q[EntryBits-1:0]]  <= time_q;
    end
  end

  // queue ram, one descriptor beat per word
  localparam int unsigned RamAddrBits = $clog2(RamWords);

  logic ram_request;
  logic [RamAddrBits-1:0] ram_addr;
  logic write_q;
  logic [RamAddrBits-1:0] write_addr_q;
  logic [BeatBits-1:0] write_data_q;

  // Beats are written a cycle after they arrive, so the ram data pins are driven from flops of
  // this unit and not straight from the port. The last beat of an entry is still being written
  // in the first cycle that the entry shows at the head, and head_blocked_o covers that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= beat_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_write) begin
      write_addr_q <= {fill_q[EntryBits-1:0], beat_q};
      write_data_q <= desc_beat_i.data;
    end
  end

  assign head_blocked_o = write_q;
  assign ram_request = head_read_i || write_q;
  assign ram_addr = head_read_i ? {head_entry, head_beat_i} : write_addr_q;

  ckd_ram_sp #(
      .Words(RamWords),
      .Width(BeatBits)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .req_i  (ram_request),
      .we_i   (!head_read_i),
      .addr_i (ram_addr),
      .wdata_i(write_data_q),
      .rdata_o(head_data_o)
  );

  assign head_valid_o = (head_q != fill_q) && !discard;
  assign head_index_o = entry_index_q[head_entry];
  assign head_abort_o = entry_abort_q[head_entry] || (abort_valid_i && head_match);
  assign head_issue_time_o = entry_time_q[head_entry];

  // completion ring
  ring_index_t cring_next;
  addr_t record_addr_q;

  assign cring_next = (cring_prod_q + 1'b1) & cring_mask_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cring_prod_q <= '0;
    end else if (cring_reset_i) begin
      cring_prod_q <= '0;
    end else if (pop_i) begin
      cring_prod_q <= cring_next;
    end
  end

  always_ff @(posedge clk_i) begin
    record_addr_q <= cring_base_i + (addr_t'(cring_prod_q) << RecordShift);
  end

  assign cring_prod_o = cring_prod_q;
  assign cring_room_o = (cring_next != cring_cons_i);
  assign record_addr_o = record_addr_q;
  assign dring_cons_o = cons_q;

  assign queue_count_o = StatusQueueWidth'(used);
  assign fetch_busy_o = desc_req_valid_q || (outstanding_q != '0);
  assign idle_o = (used == '0) && !fetch_busy_o;

`ifndef SYNTHESIS
  queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= pointer_t'(Depth))
  else $error("ckd_cmd_ring: queue overflow");

  occupancy_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied <= pointer_t'(Depth))
  else $error("ckd_cmd_ring: queue and dropped fetches above the queue depth");

  fill_inside_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_q - head_q) <= used)
  else $error("ckd_cmd_ring: fill pointer outside the queue");

  outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (outstanding_q <= count_t'(Depth)) && (PointerWidth'(outstanding_q) >= kept_fetches))
  else $error("ckd_cmd_ring: fetch count out of range");

  no_beat_without_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> (outstanding_q != '0))
  else $error("ckd_cmd_ring: descriptor beat with no fetch outstanding");

  beat_last_on_eighth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_fire |-> (desc_beat_i.last == (beat_q == BeatIndexBits'(DescBeats - 1))))
  else $error("ckd_cmd_ring: descriptor burst length is not eight beats");

  desc_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_o
  ))
  else $error("ckd_cmd_ring: descriptor request dropped");

  cons_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cons_q & ~dring_mask_i) == '0)
  else $error("ckd_cmd_ring: consumer index above ring size");

  port_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(head_read_i && write_q))
  else $error("ckd_cmd_ring: head read in the cycle of a beat write");

  queue_in_ring_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !discard && (used != '0) |->
        (cons_q == ((entry_index_q[head_entry] + ring_index_t'(used)) & dring_mask_i)))
  else $error("ckd_cmd_ring: queued indices do not end at DRING_CONS");

  pop_needs_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> (used != '0))
  else $error("ckd_cmd_ring: pop of an empty queue");
`endif

endmodule
