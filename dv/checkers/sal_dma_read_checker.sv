// Assertions bound to the source read path of the host DMA.
module sal_dma_read_checker
  import sal_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(BURSTS_PER_SEG) + 1,
    localparam int unsigned READS_RESERVED = 4  // tags kept for groups that hold none
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic      [ TX_SLOTS-1:0]                slot_busy,
    input logic      [ TX_SLOTS-1:0]                slot_fetch,
    input logic      [ TX_SLOTS-1:0]                slot_issue_done,
    input logic      [ TX_SLOTS-1:0][  COUNT_W-1:0] slot_issued,
    input logic      [ TX_SLOTS-1:0][  COUNT_W-1:0] slot_returned,
    input logic      [ TX_SLOTS-1:0][  COUNT_W-1:0] slot_bursts,
    input logic      [ TX_SLOTS-1:0][TX_SIZE_W-1:0] slot_size,
    input logic      [ TX_SLOTS-1:0]                slot_used,
    input logic      [READS_MAX-1:0]                tag_valid,
    input inflight_t [   GROUPS-1:0]                inflight,

    input logic                      job_valid,
    input logic                      job_ready,
    input len_t                      job_seg_len,
    input logic     [ TX_SIZE_W-1:0] job_size,
    input logic                      job_accept,
    input tx_slot_t                  alloc_slot,
    input logic     [ TX_SIZE_W-1:0] alloc_size,
    input logic                      setup_valid,
    input tx_slot_t                  setup_slot,
    input logic                      issue_push,
    input logic                      issue_in_ready,
    input logic                      ready_push,
    input logic                      ready_in_ready,
    input logic                      beat_valid,
    input logic                      beat_hit,
    input logic                      beat_take,
    input tx_slot_t                  beat_slot,
    input logic                      buf_wr_en,
    input logic     [BUF_ADDR_W-1:0] buf_wr_addr,
    input logic                      seg_valid,
    input tx_seg_t                   seg,
    input logic                      seg_ready,
    input logic                      head_drop,
    input logic                      free_valid,
    input tx_slot_t                  free_slot,
    input logic                      error_valid,
    input group_t                    error_group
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

  // Reads in flight, counted once by tag and once by group
  int unsigned tags_open;
  int unsigned group_open;
  int unsigned slot_open;

  always_comb begin
    tags_open  = 0;
    group_open = 0;
    slot_open  = 0;
    for (int tag = 0; tag < READS_MAX; tag++) begin
      tags_open += int'(tag_valid[tag]);
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_open += int'(inflight[group]);
    end
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      slot_open += int'(slot_issued[slot]) - int'(slot_returned[slot]);
    end
  end

  // JOB INTAKE
  a_no_job_while_stopped :
  assert property (@(posedge clk) disable iff (!checks_on) job_ready |-> running);

  a_setup_slot_fetching :
  assert property (@(posedge clk) disable iff (!checks_on)
      setup_valid |-> slot_busy[setup_slot] && slot_fetch[setup_slot] && !slot_issue_done[setup_slot]);

  a_queues_never_full :
  assert property (@(posedge clk) disable iff (!checks_on)
      (issue_push |-> issue_in_ready) and (ready_push |-> ready_in_ready));

  // SLOT STATE
  for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_slot
    a_fetch_is_busy :
    assert property (@(posedge clk) disable iff (!checks_on) slot_fetch[slot] |-> slot_busy[slot]);

    // The burst count of a slot is written in the cycle after its job is taken
    a_counts_ordered :
    assert property (@(posedge clk) disable iff (!checks_on)
        slot_fetch[slot] && !(setup_valid && setup_slot == tx_slot_t'(slot)) |->
        slot_returned[slot] <= slot_issued[slot] && slot_issued[slot] <= slot_bursts[slot]);
  end

  // READ TAGS
  a_tags_match_groups :
  assert property (@(posedge clk) disable iff (!checks_on) tags_open == group_open);

  a_tags_match_slots :
  assert property (@(posedge clk) disable iff (!checks_on) tags_open == slot_open);

  a_tags_bounded :
  assert property (@(posedge clk) disable iff (!checks_on) tags_open <= READS_MAX);

  a_beat_has_tag :
  assert property (@(posedge clk) disable iff (!checks_on) beat_valid |-> beat_hit);

  // A group that holds a tag takes another only while more than
  // READS_RESERVED are free
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    a_group_tags_bounded :
    assert property (@(posedge clk) disable iff (!checks_on)
        int'(inflight[group]) <= READS_MAX - READS_RESERVED);

    a_group_tags_reserved :
    assert property (@(posedge clk) disable iff (!checks_on)
        inflight[group] != '0 && tags_open + READS_RESERVED >= READS_MAX |=>
        inflight[group] <= $past(
        inflight[group]
    ));
  end

  // BLOCKS
  // A block of 2^size slots starts at its first slot, which names its job.
  function automatic logic [TX_SLOT_W-1:0] block_mask(input logic [TX_SIZE_W-1:0] size);
    return ~((TX_SLOT_W'(1) << size) - 1'b1);
  endfunction

  function automatic logic [TX_SIZE_W-1:0] size_of(input len_t len);
    int unsigned bytes;
    bytes = (int'(len) > SEG_BYTES_MAX) ? SEG_BYTES_MAX : int'(len);
    if (bytes > 2 * TX_SLOT_BYTES) return TX_SIZE_W'(2);
    if (bytes > TX_SLOT_BYTES) return TX_SIZE_W'(1);
    return TX_SIZE_W'(0);
  endfunction

  function automatic bit block_free(input logic [TX_SLOTS-1:0] used,
                                    input logic [TX_SIZE_W-1:0] size);
    for (int first = 0; first < TX_SLOTS; first += (1 << size)) begin
      bit all_free;
      all_free = 1'b1;
      for (int slot = first; slot < first + (1 << size); slot++) begin
        all_free &= !used[slot];
      end
      if (all_free) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Live jobs that cover each slot, and the facts the assertions below check
  int unsigned slot_cover[TX_SLOTS];
  logic [TX_SLOTS-1:0] entry_aligned;
  logic ready_expected;
  logic take_fits;
  logic write_in_block;
  tx_slot_t write_entry;

  always_comb begin
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      slot_cover[slot] = 0;
      for (int entry = 0; entry < TX_SLOTS; entry++) begin
        logic [TX_SLOT_W-1:0] first;
        first = TX_SLOT_W'(slot) & block_mask(slot_size[entry]);
        slot_cover[slot] += int'(slot_busy[entry] && first == TX_SLOT_W'(entry));
      end
    end
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      entry_aligned[entry] = slot_size[entry] <= TX_SIZE_W'(2) &&
          (TX_SLOT_W'(entry) & ~block_mask(slot_size[entry])) == '0;
    end
    ready_expected = running && block_free(slot_used, job_valid ? job_size : '0);
    take_fits = alloc_size == job_size && alloc_size >= size_of(job_seg_len) &&
        (alloc_slot & ~block_mask(alloc_size)) == '0 &&
        (slot_used & (((TX_SLOTS'(1) << (1 << alloc_size)) - 1'b1) << alloc_slot)) == '0;
    write_in_block = slot_fetch[write_entry] &&
        (buf_wr_addr[BUF_ADDR_W-1-:TX_SLOT_W] & block_mask(slot_size[write_entry])) == write_entry;
  end

  for (genvar entry = 0; entry < TX_SLOTS; entry++) begin : g_block
    a_block_aligned :
    assert property (@(posedge clk) disable iff (!checks_on) slot_busy[entry] |-> entry_aligned[entry]);
  end

  for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_cover
    a_blocks_disjoint :
    assert property (@(posedge clk) disable iff (!checks_on) slot_cover[slot] == int'(slot_used[slot]));
  end

  // The DMA is ready exactly when a block of the head job's size is free, or
  // any slot with no job offered.
  a_ready_when_block_free :
  assert property (@(posedge clk) disable iff (!checks_on) job_ready == ready_expected);

  a_taken_job_fits :
  assert property (@(posedge clk) disable iff (!checks_on) job_accept |-> take_fits);

  // BUFFER AND SEGMENTS
  // A slot is written only while its job fetches, so a canceled job never
  // lends its block to a new one before its reads are back, and every write
  // stays in the block of the job whose tag it carries.
  always_ff @(posedge clk) begin
    if (beat_take) begin
      write_entry <= beat_slot;
    end
  end

  a_write_in_block :
  assert property (@(posedge clk) disable iff (!checks_on) buf_wr_en |-> write_in_block);

  a_segment_in_block :
  assert property (@(posedge clk) disable iff (!checks_on)
      seg_valid |-> int'(seg.len) <= TX_SLOT_BYTES << slot_size[seg.slot]);

  a_segment_held :
  assert property (@(posedge clk) disable iff (!checks_on) seg_valid && !seg_ready |=>
      (seg_valid && $stable(
      seg
  )) || head_drop);

  a_segment_slot_owned :
  assert property (@(posedge clk) disable iff (!checks_on)
      seg_valid |-> slot_busy[seg.slot] && !slot_fetch[seg.slot]);

  // ERROR REPORT
  a_error_reported_once :
  assert property (@(posedge clk) disable iff (!checks_on)
      error_valid |=> !(error_valid && error_group == $past(
      error_group
  )));

  a_no_segment_of_stopped_group :
  assert property (@(posedge clk) disable iff (!checks_on)
      error_valid && seg_valid |-> seg.group != error_group);

  // SEGMENT ORDER
  // Slots are numbered in the order they are set up, which is job order, and
  // each group's offers must follow that order. A segment of an old epoch is
  // never offered, so the order holds across epochs.
  longint unsigned setup_count;
  longint unsigned slot_order   [TX_SLOTS];
  longint unsigned group_offered[   GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_count <= 0;
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        slot_order[slot] <= 0;
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_offered[group] <= 0;
      end
    end else begin
      if (setup_valid) begin
        setup_count <= setup_count + 1;
        slot_order[setup_slot] <= setup_count + 1;
      end
      if (seg_valid) begin
        group_offered[seg.group] <= slot_order[seg.slot];
      end
    end
  end

  a_group_offers_in_job_order :
  assert property (@(posedge clk) disable iff (!checks_on)
      seg_valid |-> slot_order[seg.slot] >= group_offered[seg.group]);

  a_free_of_sent_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      free_valid |-> slot_busy[free_slot] && !slot_fetch[free_slot]);

endmodule
