// Assertions bound to the receiver write path of the host DMA.
module sal_dma_place_checker
  import sal_pkg::*;
#(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned PTR_W   = ENTRY_W + 1,
    localparam int unsigned COUNT_W = $clog2(BURSTS_PER_SEG) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic [  PTR_W-1:0]              tail,
    input logic [  PTR_W-1:0]              pay,
    input logic [  PTR_W-1:0]              record,
    input logic [  PTR_W-1:0]              head,
    input logic [ENTRIES-1:0][COUNT_W-1:0] entry_acked,
    input logic [ENTRIES-1:0][COUNT_W-1:0] entry_bursts,

    input logic               place_ready,
    input logic               record_push,
    input logic               pay_push,
    input logic               b_payload,
    input logic               b_record,
    input logic [ENTRY_W-1:0] track_entry,
    input logic               wdata_free_valid,
    input logic               zero_free,
    input logic               desc_valid,
    input logic               desc_ready,

    input logic   [GROUPS-1:0] grp_open,
    input logic   [GROUPS-1:0] grp_close,
    input logic                job_valid,
    input group_t              job_group,
    input logic                job_accept,
    input logic                setup_valid,
    input group_t              setup_group,
    input logic                drop_retire,
    input logic                done_valid,
    input logic                done_error
);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic checks_on = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] recorded;
  logic [PTR_W-1:0] paid;

  assign used = tail - head;
  assign recorded = record - head;
  assign paid = pay - head;

  // POINTERS
  // Retirement, record issue and payload issue never pass one another or the
  // allocation pointer.
  a_pointer_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      used <= PTR_W'(ENTRIES) && recorded <= paid && paid <= used);

  a_no_job_while_stopped :
  assert property (@(posedge clk) disable iff (!checks_on) place_ready |-> running);

  // WRITE ORDER
  a_one_address_per_cycle :
  assert property (@(posedge clk) disable iff (!checks_on) !(record_push && pay_push));

  a_descriptor_room :
  assert property (@(posedge clk) disable iff (!checks_on) desc_valid |-> desc_ready);

  a_record_after_payload :
  assert property (@(posedge clk) disable iff (!checks_on)
      record_push |-> entry_acked[ENTRY_W'(record)] == entry_bursts[ENTRY_W'(record)]);

  // RESPONSES
  a_record_response_in_order :
  assert property (@(posedge clk) disable iff (!checks_on) b_record |-> track_entry == ENTRY_W'(head));

  a_payload_response_owed :
  assert property (@(posedge clk) disable iff (!checks_on)
      b_payload |-> entry_acked[track_entry] < entry_bursts[track_entry]);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_acked_bounded :
    assert property (@(posedge clk) disable iff (!checks_on)
        (ENTRY_W'(entry) - ENTRY_W'(head)) < ENTRY_W'(used) || used == PTR_W'(ENTRIES)
        |-> entry_acked[entry] <= entry_bursts[entry]);
  end

  // BUFFER SLOTS
  a_one_free_per_cycle :
  assert property (@(posedge clk) disable iff (!checks_on) !(wdata_free_valid && zero_free));

  // Every payload burst reads inside the block that the segment's length
  // takes in the receive buffer. The fields are read by upward reference to
  // the bound unit.
  len_t                burst_seg_len;
  logic [        11:0] burst_last_beat;
  logic [        11:0] block_beats;
  logic [BUF_SLOT_W:0] block_slots;

  assign burst_seg_len = sal_dma_place.pay_job.len;
  assign burst_last_beat = 12'(sal_dma_place.pay_burst_q) * 12'(BURST_BEATS)
      + 12'(sal_dma_place.pay_len);

  // A block holds one slot for each started KiB of the segment, and one for
  // an empty segment.
  always_comb begin
    block_slots = (BUF_SLOT_W + 1)'(1);
    for (int count = 2; count <= BLOCK_SLOTS; count++) begin
      if (burst_seg_len > len_t'((count - 1) * BUF_SLOT_BYTES)) begin
        block_slots = (BUF_SLOT_W + 1)'(count);
      end
    end
    block_beats = 12'(block_slots) * 12'(BUF_SLOT_BEATS);
  end

  a_payload_read_in_block :
  assert property (@(posedge clk) disable iff (!checks_on)
      pay_push |-> burst_last_beat < block_beats);

  // CLOSED GROUPS
  // A job is old when its group is closed or opened after the job was
  // taken, when it is taken while the group is closed, or when it is the job
  // the tracker still offered at the open. An old job never gets its record,
  // so no PSN of a closed run is completed once software has closed it.
  logic   [ GROUPS-1:0] closed_q;
  logic   [ GROUPS-1:0] old_next_q;
  logic                 intake_old_q;
  logic   [ENTRIES-1:0] entry_old_q;
  group_t [ENTRIES-1:0] entry_group_q;
  logic   [ GROUPS-1:0] group_event;

  assign group_event = grp_open | grp_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q     <= '0;
      old_next_q   <= '0;
      intake_old_q <= 1'b0;
      entry_old_q  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (grp_close[g]) begin
          closed_q[g] <= 1'b1;
        end else if (grp_open[g]) begin
          closed_q[g] <= 1'b0;
        end
        if (grp_open[g] && job_valid && (job_group == group_t'(g)) && !job_accept) begin
          old_next_q[g] <= 1'b1;
        end else if (job_accept && (job_group == group_t'(g))) begin
          old_next_q[g] <= 1'b0;
        end
      end
      if (job_accept) begin
        intake_old_q <= closed_q[job_group] || old_next_q[job_group] || group_event[job_group];
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (setup_valid && (ENTRY_W'(tail) == ENTRY_W'(entry))) begin
          entry_old_q[entry] <= intake_old_q || group_event[setup_group];
        end else if (group_event[entry_group_q[entry]]) begin
          entry_old_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_valid) begin
      entry_group_q[ENTRY_W'(tail)] <= setup_group;
    end
  end

  a_no_record_of_old_job :
  assert property (@(posedge clk) disable iff (!checks_on)
      record_push |-> !entry_old_q[ENTRY_W'(record)] && !closed_q[entry_group_q[ENTRY_W'(record)]]);

  // ERROR STOP
  // These signals are read by upward reference to the bound unit, because
  // the bind names only the ports above.
  logic                 b_error_taken;
  logic                 b_error_q;
  logic                 stop_live;
  group_t               stop_group;
  logic   [ GROUPS-1:0] stopped_q;
  logic   [ENTRIES-1:0] entry_failed_q;
  group_t               pay_group;
  group_t               record_group;

  assign b_error_taken = sal_dma_place.mem_dma_bvalid && sal_dma_place.dma_mem_bready
      && sal_dma_place.mem_dma_bresp[1];
  assign stop_group = entry_group_q[track_entry];
  assign stop_live = b_error_q && (b_payload || b_record) && !entry_old_q[track_entry]
      && !stopped_q[stop_group] && !group_event[stop_group];
  assign pay_group = entry_group_q[ENTRY_W'(pay)];
  assign record_group = entry_group_q[ENTRY_W'(record)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_error_q      <= 1'b0;
      stopped_q      <= '0;
      entry_failed_q <= '0;
    end else begin
      b_error_q <= b_error_taken;
      for (int g = 0; g < GROUPS; g++) begin
        if (grp_open[g]) begin
          stopped_q[g] <= 1'b0;
        end else if (stop_live && (stop_group == group_t'(g))) begin
          stopped_q[g] <= 1'b1;
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (setup_valid && (ENTRY_W'(tail) == ENTRY_W'(entry))) begin
          entry_failed_q[entry] <= 1'b0;
        end else if (group_event[entry_group_q[entry]]) begin
          entry_failed_q[entry] <= 1'b0;
        end else if (stop_live && b_payload && (track_entry == ENTRY_W'(entry))) begin
          entry_failed_q[entry] <= 1'b1;
        end
      end
    end
  end

  // From the cycle after the error response is taken, no write of the group
  // is queued until the group is opened again.
  a_no_payload_after_stop :
  assert property (@(posedge clk) disable iff (!checks_on)
      pay_push |-> !stopped_q[pay_group] && !(stop_live && (stop_group == pay_group)));

  a_no_record_after_stop :
  assert property (@(posedge clk) disable iff (!checks_on)
      record_push |-> !stopped_q[record_group] && !(stop_live && (stop_group == record_group)));

  a_no_record_of_failed_job :
  assert property (@(posedge clk) disable iff (!checks_on)
      record_push |-> !entry_failed_q[ENTRY_W'(record)]);

  a_stop_reported :
  assert property (@(posedge clk) disable iff (!checks_on)
      stop_live |=> sal_dma_place.place_error_valid
      && sal_dma_place.place_error_group == $past(
      stop_group
  ));

  a_stop_only_on_error :
  assert property (@(posedge clk) disable iff (!checks_on)
      sal_dma_place.place_error_valid |-> $past(
      stop_live
  ));

  // Every write answered in error is counted once, two cycles after its response.
  a_error_counted :
  assert property (@(posedge clk) disable iff (!checks_on) sal_dma_place.place_error_count == $past(
      b_error_taken, 2
  ));

  // An old job retires without an error, so it never stops the reopened
  // group. A failed job of the current run retires with one.
  a_old_job_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
      drop_retire && !entry_failed_q[track_entry] |=> done_valid && !done_error);

  a_failed_job_reported :
  assert property (@(posedge clk) disable iff (!checks_on)
      drop_retire && entry_failed_q[track_entry] |=> done_valid && done_error);

endmodule
