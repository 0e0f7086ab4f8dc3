// Assertions bound to the source read path of the host DMA.
module sal_dma_read_checker
  import sal_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(BURSTS_PER_SEG) + 1,
    localparam int unsigned READS_CAP = 12,  // reads of a group that is active alone
    localparam int unsigned READS_RESERVE = 4  // free tags left to groups holding none
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic       [ TX_SLOTS-1:0]                slot_busy,
    input logic       [ TX_SLOTS-1:0]                slot_fetch,
    input logic       [ TX_SLOTS-1:0]                slot_issue_done,
    input logic       [ TX_SLOTS-1:0][  COUNT_W-1:0] slot_issued,
    input logic       [ TX_SLOTS-1:0][  COUNT_W-1:0] slot_returned,
    input logic       [ TX_SLOTS-1:0][  COUNT_W-1:0] slot_bursts,
    input logic       [ TX_SLOTS-1:0][TX_SIZE_W-1:0] slot_size,
    input slot_list_t [ TX_SLOTS-1:0]                slot_list,
    input logic       [ TX_SLOTS-1:0]                slot_used,
    input logic       [ TX_SLOTS-1:0]                slot_stale,
    input tx_job_t    [ TX_SLOTS-1:0]                slot_job,
    input logic       [READS_MAX-1:0]                tag_valid,
    input inflight_t  [   GROUPS-1:0]                inflight,
    input logic                                      reads_slow,
    input logic       [   GROUPS-1:0]                group_block,
    input logic       [   GROUPS-1:0]                group_fast,
    input logic       [   GROUPS-1:0]                owed,

    input logic                                  job_valid,
    input group_t                                job_group,
    input logic                                  job_ready,
    input len_t                                  job_seg_len,
    input logic        [TX_SIZE_W-1:0]           job_size,
    input logic                                  job_accept,
    input tx_slot_t                              alloc_slot,
    input logic        [TX_SIZE_W-1:0]           alloc_size,
    input logic        [   GROUPS-1:0][TX_SIZE_W-1:0] group_size,
    input logic        [   GROUPS-1:0]           room,
    input logic        [   GROUPS-1:0]           sched_active,
    input logic                                  setup_valid,
    input tx_slot_t                              setup_slot,
    input logic                                  issue_push,
    input logic                                  issue_in_ready,
    input logic                                  issue_valid,
    input logic                                  issue_cancel,
    input group_t                                issue_group,
    input logic                                  ar_push,
    input logic                                  ar_in_ready,
    input logic                                  ready_push,
    input logic                                  ready_in_ready,
    input logic                                  beat_valid,
    input logic                                  beat_hit,
    input logic                                  beat_take,
    input tx_slot_t                              beat_slot,
    input logic                                  buf_wr_en,
    input block_addr_t                           buf_wr_addr,
    input logic                                  seg_valid,
    input tx_seg_t                               seg,
    input logic                                  seg_ready,
    input logic                                  head_drop,
    input logic                                  free_valid,
    input tx_slot_t                              free_slot,
    input logic                                  error_valid,
    input group_t                                error_group
);

  localparam int unsigned PLACE_W = BLOCK_BEAT_W - TX_SLOT_BEAT_W;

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

    // The epoch wraps, so a job that turned stale must never look current again
    a_stale_until_freed :
    assert property (@(posedge clk) disable iff (!checks_on)
        slot_busy[slot] && slot_stale[slot] |=> !slot_busy[slot] || slot_stale[slot]);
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

  // SHARE OF THE TAGS
  // A group that holds reads takes another only below its cap, ceil(12 / n)
  // for n groups with a job that has not issued every read, and only while
  // more tags are free than the groups holding none that have such a job or
  // are active with room, plus four unless the group is fast. A group that
  // holds none takes a free tag at once.
  logic [GROUPS-1:0] group_exempt;
  logic [GROUPS-1:0] group_reading;
  int                reading_count;
  int                waiting_count;
  int                tags_free;
  int                read_cap;
  logic              holder_take;
  logic              idle_may_take;

  always_comb begin
    group_reading = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (slot_fetch[slot] && !slot_issue_done[slot]) begin
        group_reading[slot_job[slot].group] = 1'b1;
      end
    end
    group_exempt  = group_block;
    reading_count = 0;
    waiting_count = 0;
    for (int group = 0; group < GROUPS; group++) begin
      reading_count += int'(group_reading[group]);
      waiting_count += int'((group_reading[group] || (sched_active[group] && room[group]))
          && inflight[group] == '0);
    end
    tags_free = int'(READS_MAX) - int'(tags_open);
    read_cap = (reading_count <= 1) ? int'(READS_CAP) : (int'(READS_CAP) + reading_count - 1) / reading_count;
    holder_take = ar_push && inflight[issue_group] != '0;
    idle_may_take = issue_valid && !issue_cancel && inflight[issue_group] == '0 && tags_free != 0
        && ar_in_ready;
  end

  a_holder_under_cap :
  assert property (@(posedge clk) disable iff (!checks_on)
      holder_take |-> int'(inflight[issue_group]) < read_cap);

  a_holder_leaves_waiting_tags :
  assert property (@(posedge clk) disable iff (!checks_on)
      holder_take |-> tags_free - 1 >= waiting_count + (group_fast[issue_group] ? 0 : int'(READS_RESERVE)));

  a_idle_group_takes_free_tag :
  assert property (@(posedge clk) disable iff (!checks_on) idle_may_take |-> ar_push);

  // SLOW READS
  // The flag rises once a read has waited 513 to 770 cycles, and only then.
  localparam int unsigned SLOW_EARLIEST = 512;
  localparam int unsigned SLOW_LATEST = 770;

  int unsigned tag_age[READS_MAX];
  int unsigned oldest_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (tag_age[tag]) tag_age[tag] <= 0;
    end else begin
      foreach (tag_age[tag]) tag_age[tag] <= tag_valid[tag] ? tag_age[tag] + 1 : 0;
    end
  end

  always_comb begin
    oldest_read = 0;
    foreach (tag_age[tag]) begin
      if (tag_valid[tag] && tag_age[tag] > oldest_read) oldest_read = tag_age[tag];
    end
  end

  a_slow_after_budget :
  assert property (@(posedge clk) disable iff (!checks_on) reads_slow |-> $past(oldest_read) >= SLOW_EARLIEST);

  a_slow_when_late :
  assert property (@(posedge clk) disable iff (!checks_on) oldest_read >= SLOW_LATEST |-> reads_slow);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    a_group_tags_bounded :
    assert property (@(posedge clk) disable iff (!checks_on) int'(inflight[group]) <= READS_CAP);
  end

  // BLOCKS
  // A block is one to four slots, any free ones, listed in the entry of its
  // first slot. A length of 0 takes one slot.
  function automatic logic [TX_SIZE_W-1:0] size_of(input len_t len);
    int unsigned bytes;
    bytes = (int'(len) > SEG_BYTES_MAX) ? SEG_BYTES_MAX : int'(len);
    return (bytes == 0) ? '0 : TX_SIZE_W'((bytes + TX_SLOT_BYTES - 1) / TX_SLOT_BYTES - 1);
  endfunction

  // Live blocks that list each slot, and the facts the assertions below check
  int unsigned slot_cover[TX_SLOTS];
  int unsigned free_count;
  logic [TX_SLOTS-1:0] slot_settled;
  logic ready_expected;
  logic accept_last_q;
  int unsigned free_count_q;
  logic take_fits;
  logic write_in_block;
  tx_slot_t write_entry;
  tx_slot_t write_addr_entry;
  logic [PLACE_W-1:0] write_place;

  always_comb begin
    free_count = 0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      slot_cover[slot] = 0;
      free_count += int'(!slot_used[slot]);
    end
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      for (int place = 0; place < BLOCK_SLOTS; place++) begin
        if (slot_busy[entry] && place <= int'(slot_size[entry])) begin
          slot_cover[slot_list[entry][place]] += 1;
        end
      end
      slot_settled[entry] = slot_busy[entry] && (!slot_fetch[entry]
          || (slot_issue_done[entry] && slot_returned[entry] == slot_issued[entry]));
    end
    ready_expected = running && !accept_last_q && free_count_q > (job_valid ? int'(job_size) : 0);
    take_fits = alloc_size == job_size && alloc_size >= size_of(job_seg_len)
        && free_count > int'(alloc_size);
    {write_addr_entry, write_place} = buf_wr_addr[BLOCK_ADDR_W-1:TX_SLOT_BEAT_W];
    write_in_block = slot_fetch[write_entry] && write_addr_entry == write_entry
        && write_place <= PLACE_W'(slot_size[write_entry])
        && slot_used[slot_list[write_entry][write_place]];
  end

  for (genvar entry = 0; entry < TX_SLOTS; entry++) begin : g_block
    a_block_starts_at_entry :
    assert property (@(posedge clk) disable iff (!checks_on)
        slot_busy[entry] |-> slot_list[entry][0] == tx_slot_t'(entry));
  end

  for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_cover
    a_blocks_disjoint :
    assert property (@(posedge clk) disable iff (!checks_on) slot_cover[slot] == int'(slot_used[slot]));
  end

  // The DMA is ready exactly when the head job's count of slots was free in
  // the cycle before, or any slot with no job offered, but for the cycle
  // after a take, in which the allocator's room flags catch up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_last_q <= 1'b0;
      free_count_q  <= TX_SLOTS;
    end else begin
      accept_last_q <= job_accept;
      free_count_q  <= free_count;
    end
  end

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!checks_on) job_ready == ready_expected);

  a_taken_job_fits :
  assert property (@(posedge clk) disable iff (!checks_on) job_accept |-> take_fits);

  // ROOM FOR THE SCHEDULER
  // A group's bit follows the slots that are free or held by jobs whose reads
  // have all returned, less the slots taken, one cycle later. It is never set
  // for slots that a job still waiting on host memory holds. A group with a
  // job waiting on host data must also leave the block of each active group
  // that has none, and one full block beyond them. A group with none leaves
  // one full block too, unless the read share lets it take the last block,
  // and leaves the claimant's need while another group holds a claim.
  int                room_count;
  int                room_reserve;
  int                claim_need;
  logic              claim_valid;
  int                claim_group;
  logic              claim_keep;
  logic [GROUPS-1:0] room_expected;
  int                idle_extra  [GROUPS];  // reserve or claim need, a cycle late
  logic [GROUPS-1:0] group_fetching;
  logic [GROUPS-1:0] group_waiting;
  logic [TX_SLOTS-1:0] slot_room;

  always_comb begin
    slot_room = ~slot_used;
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      for (int place = 0; place < BLOCK_SLOTS; place++) begin
        if (slot_settled[entry] && place <= int'(slot_size[entry])) begin
          slot_room[slot_list[entry][place]] = 1'b1;
        end
      end
    end
    room_count = 0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      room_count += int'(slot_room[slot]);
    end
    group_fetching = '0;
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      if (slot_busy[entry] && !slot_settled[entry]) begin
        group_fetching[slot_job[entry].group] = 1'b1;
      end
    end
    group_waiting = group_fetching;
    if (job_accept) begin
      group_waiting[job_group] = 1'b1;
    end
    room_reserve = int'(BLOCK_SLOTS);
    for (int group = 0; group < GROUPS; group++) begin
      if (sched_active[group] && !group_waiting[group]) begin
        room_reserve += int'(group_size[group]) + 1;
      end
    end
  end

  // CLAIM
  // An owed group with no job waiting and no room claims, the lowest first,
  // and keeps the claim until it takes a job, waits on host data or is owed
  // no more, or for 2,047 cycles. While a read is slow only a group that may
  // take the last block claims. A lapsed claimant claims again only after a
  // take or once it has been owed no more.
  localparam int unsigned CLAIM_CYCLES = 2047;
  int unsigned claim_age;
  logic [GROUPS-1:0] claim_spent;
  logic [GROUPS-1:0] claim_spent_next;
  logic claim_lapse;

  assign claim_lapse = claim_valid && claim_age == CLAIM_CYCLES;
  assign claim_keep = claim_valid && owed[claim_group] && !group_fetching[claim_group]
      && !(job_accept && int'(job_group) == claim_group) && !claim_lapse;

  always_comb begin
    claim_spent_next = claim_spent & owed;
    if (job_accept) claim_spent_next[job_group] = 1'b0;
    if (claim_lapse) claim_spent_next[claim_group] = 1'b1;
  end
  assign claim_need = claim_valid
      ? int'(group_size[claim_group]) + 1 + (group_exempt[claim_group] ? 0 : int'(BLOCK_SLOTS)) : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid <= 1'b0;
      claim_group <= 0;
      claim_age   <= 0;
      claim_spent <= '0;
    end else begin
      claim_spent <= claim_spent_next;
      claim_age   <= claim_keep ? claim_age + 1 : 0;
      if (!claim_keep) begin
        claim_valid <= 1'b0;
        for (int group = GROUPS - 1; group >= 0; group--) begin
          if (owed[group] && !group_fetching[group] && !room[group] && !claim_spent_next[group]
              && (group_block[group] || !reads_slow) && !(job_accept && int'(job_group) == group)) begin
            claim_valid <= 1'b1;
            claim_group <= group;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_expected <= '1;
      foreach (idle_extra[group]) idle_extra[group] <= int'(BLOCK_SLOTS);
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        automatic int extra = group_exempt[group] ? 0 : int'(BLOCK_SLOTS);
        if (claim_valid && claim_group != group && claim_need > extra) extra = claim_need;
        idle_extra[group] <= extra;
        room_expected[group] <= room_count - (job_accept ? int'(alloc_size) + 1 : 0)
            > int'(group_size[group]) + (group_waiting[group] ? room_reserve : idle_extra[group]);
      end
    end
  end

  a_room_follows_slots :
  assert property (@(posedge clk) disable iff (!checks_on) room == room_expected);

  for (genvar group = 0; group < GROUPS; group++) begin : g_room
    a_room_not_held_by_reads :
    assert property (@(posedge clk) disable iff (!checks_on)
        room[group] && $stable(group_size[group]) |-> room_count > int'(group_size[group]));
  end

  // BUFFER AND SEGMENTS
  // A block is written only while its job fetches, so a canceled job never
  // lends its slots to a new one before its reads are back, and every write
  // stays in the slots of the job whose tag it carries.
  always_ff @(posedge clk) begin
    if (beat_take) begin
      write_entry <= beat_slot;
    end
  end

  a_write_in_block :
  assert property (@(posedge clk) disable iff (!checks_on) buf_wr_en |-> write_in_block);

  a_segment_in_block :
  assert property (@(posedge clk) disable iff (!checks_on)
      seg_valid |-> int'(seg.len) <= TX_SLOT_BYTES * (int'(slot_size[seg.slot]) + 1));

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
