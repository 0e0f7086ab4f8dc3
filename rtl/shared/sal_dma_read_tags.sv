// Tag table and beat stage of the host DMA source read path.
module sal_dma_read_tags
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // TAG ALLOCATION
    input  logic                                   issue_tags_valid,
    input  group_t                                 issue_tags_group,
    input  tx_slot_t                               issue_tags_slot,
    input  logic      [$clog2(BURSTS_PER_SEG)-1:0] issue_tags_burst,
    output logic                                   tags_issue_free,
    output logic      [             READS_MAX-1:0] tags_valid,
    output inflight_t [                GROUPS-1:0] tags_sched_inflight,

    // SHARE OF THE TAGS
    input  logic   [GROUPS-1:0] sched_tags_active,  // scheduler's active groups
    input  logic   [GROUPS-1:0] read_tags_room,  // groups the scheduler may pick
    input  logic   [GROUPS-1:0] read_tags_wanted,  // groups with a job in the table to issue
    input  logic                read_tags_take,  // a job is taken this cycle
    input  group_t              read_tags_take_group,
    output logic   [GROUPS-1:0] tags_issue_room,  // group may take a free tag now
    output logic                tags_slow,  // a read has waited past the memory budget
    output logic   [GROUPS-1:0] tags_group_fast,  // may take the last four tags
    output logic   [GROUPS-1:0] tags_group_block,  // may take the last transmit-buffer block

    // AXI READ DATA
    input  logic [AXI_ID_W-1:0] mem_dma_rid,
    input  logic [  DATA_W-1:0] mem_dma_rdata,
    input  logic [         1:0] mem_dma_rresp,
    input  logic                mem_dma_rlast,
    input  logic                mem_dma_rvalid,
    output logic                dma_mem_rready,

    // BEAT STAGE
    output logic     beat_valid,
    output logic     beat_hit,
    output logic     beat_take,
    output logic     beat_error,
    output logic     beat_error_first,  // first failed beat of its burst
    output logic     beat_burst_done,
    output group_t   beat_group,
    output tx_slot_t beat_slot,

    // TRANSMIT BUFFER
    output logic                  dma_buf_wr_en,
    output block_addr_t           dma_buf_wr_addr,
    output logic [    DATA_W-1:0] dma_buf_wr_data
);

  localparam int unsigned BURST_W = $clog2(BURSTS_PER_SEG);
  localparam int unsigned TAGS = READS_MAX;
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned SEQ_W = $clog2(READS_MAX);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned FREE_W = $clog2(TAGS + 1);
  localparam int unsigned READS_CAP = 12;  // reads of a group that is active alone
  localparam int unsigned READS_RESERVE = 4;  // free tags that holders leave to groups holding none
  localparam int unsigned CAP_W = $clog2(READS_CAP + 1);
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUPS + 1);
  localparam int unsigned SPARE_W = $clog2(GROUPS + READS_RESERVE + 2);
  localparam int unsigned AGE_TICK_W = 8;  // ticks of 256 cycles, 2.7 us
  localparam int unsigned AGE_W = 2;
  localparam int unsigned AGE_SLOW = 3;  // three ticks, 5.3 to 8 us after the AR

  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FREE_W-1:0] free_t;
  typedef logic [CAP_W-1:0] cap_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;
  typedef logic [AGE_W-1:0] age_t;

  // TAG TABLE
  logic      [    TAGS-1:0] tag_valid_q;
  logic      [    TAGS-1:0] tag_error_q;  // burst already counted in error
  group_t    [    TAGS-1:0] tag_group_q;
  seq_t      [    TAGS-1:0] tag_seq_q;
  tx_slot_t  [    TAGS-1:0] tag_slot_q;
  burst_t    [    TAGS-1:0] tag_burst_q;
  beat_t     [    TAGS-1:0] tag_beat_q;
  logic      [    TAGS-1:0] tag_next_q;
  logic                     alloc_next;
  logic      [    TAGS-1:0] tag_hit;
  logic                     tag_free_any;
  logic      [   TAG_W-1:0] tag_free;

  // GROUP COUNTERS
  seq_t      [  GROUPS-1:0] group_issue_seq_q;
  seq_t      [  GROUPS-1:0] group_return_seq_q;
  inflight_t [  GROUPS-1:0] group_inflight_q;

  // BEAT STAGE
  logic                     read_take;
  logic                     beat_valid_q;
  logic      [AXI_ID_W-1:0] beat_id_q;
  logic      [  DATA_W-1:0] beat_data_q;
  logic                     beat_error_q;
  logic                     beat_last_q;
  logic                     burst_done;
  tx_slot_t                 hit_slot;
  burst_t                   hit_burst;
  beat_t                    hit_beat;
  logic                     buf_wr_en_q;

  // FREE TAG
  always_comb begin
    tag_free_any = 1'b0;
    tag_free     = '0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      if (!tag_valid_q[tag]) begin
        tag_free_any = 1'b1;
        tag_free     = TAG_W'(tag);
      end
    end
  end

  assign tags_issue_free = tag_free_any;
  assign tags_valid = tag_valid_q;

  // SHARE OF THE TAGS
  // A group that holds no tag takes any free one. A group that holds tags
  // takes another only while it holds fewer than its cap, ceil(12 / n) for n
  // groups with reads still to issue, and while more tags are free than four
  // plus the groups holding none that have reads to issue or are active with
  // room for a job. The four are left to groups that turn active later,
  // which may find every other tag held by reads waiting on slow host
  // memory. Once a read is slow, a group that has had a read back within the
  // budget since then may take them as well. An active group without room
  // holds back no tag, because it cannot take a job before a frame leaves.
  logic         [GROUPS-1:0] group_idle;
  logic         [GROUPS-1:0] group_fast_q;  // a read back within the budget while one is slow
  logic         [GROUPS-1:0] group_ready;  // active with room for a job
  logic         [GROUPS-1:0] ready_q;
  logic         [GROUPS-1:0] group_held;  // to issue or ready, without the take
  logic                      ready_rise;
  logic                      take_reading;  // the take adds a group with reads to issue
  logic                      take_waiting;  // the take adds a waiting group
  group_count_t              reading_count;
  group_count_t              waiting_count;  // groups to issue or ready holding no tag, without the take
  free_t                     tags_free_q;
  logic         [       1:0] spare_held;  // reserve kept, reserve spent
  logic         [       1:0] spare_more;
  logic         [       1:0] spare_d;
  logic         [       1:0] spare_q;
  cap_t                      read_cap_held;
  cap_t                      read_cap_more;
  logic         [GROUPS-1:0] below_cap_held;
  logic         [GROUPS-1:0] below_cap_more;
  logic         [GROUPS-1:0] below_cap_d;
  logic         [GROUPS-1:0] below_cap_q;

  function automatic group_count_t count_of(input logic [GROUPS-1:0] groups);
    group_count_t count;
    count = '0;
    for (int group = 0; group < GROUPS; group++) begin
      count += group_count_t'(groups[group]);
    end
    return count;
  endfunction

  function automatic cap_t cap_of(input group_count_t active);
    cap_t cap;
    cap = cap_t'(READS_CAP);
    for (int count = 2; count <= GROUPS; count++) begin
      if (active == group_count_t'(count)) begin
        cap = cap_t'((READS_CAP + count - 1) / count);
      end
    end
    return cap;
  endfunction

  function automatic logic spare_of(input group_count_t waiting, input logic reserve,
                                    input logic issue, input free_t free);
    logic [SPARE_W-1:0] need;
    need = SPARE_W'(waiting) + (reserve ? SPARE_W'(READS_RESERVE) : '0);
    return issue ? (SPARE_W'(free) > need + 1'b1) : (SPARE_W'(free) > need);
  endfunction

  for (genvar group = 0; group < GROUPS; group++) begin : g_idle
    assign group_idle[group] = group_inflight_q[group] == '0;
  end

  sal_reg #(
      .WIDTH      (FREE_W),
      .RESET_VALUE(FREE_W'(TAGS))
  ) u_tags_free (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue_tags_valid ^ burst_done),
      .d    (issue_tags_valid ? tags_free_q - 1'b1 : tags_free_q + 1'b1),
      .q    (tags_free_q)
  );

  // The tests against the cap and of free tags against waiting groups are
  // registered from bounds on the next cycle, so the issue path reads only
  // flops. The bounds take this cycle's ready groups and every group with a
  // job still to issue or taken, each group's reads and the free tags after
  // this cycle's issue, and count no return. A return can add a waiting
  // group only by freeing a tag, and a group can turn ready unseen, so
  // holders take nothing in a cycle in which a group turns ready. A take by
  // a holder then never passes its cap, nor leaves fewer free tags than the
  // waiting groups, plus four unless it may take the last four. The cap
  // counts only groups with reads to issue, so a group whose active peers
  // are between jobs keeps its rate.
  // The job taken in the cycle arrives late, so the counts are taken
  // without it, the flags are worked out for both counts, and the take only
  // selects.
  assign group_ready   = sched_tags_active & read_tags_room;
  assign group_held    = group_ready | read_tags_wanted;
  assign reading_count = count_of(read_tags_wanted);
  assign waiting_count = count_of(group_held & group_idle);
  assign take_reading  = read_tags_take && !read_tags_wanted[read_tags_take_group];
  assign take_waiting  = read_tags_take && !group_held[read_tags_take_group]
      && group_idle[read_tags_take_group];

  for (genvar reserve = 0; reserve < 2; reserve++) begin : g_spare
    assign spare_held[reserve] = spare_of(waiting_count, reserve == 0, issue_tags_valid, tags_free_q);
    assign spare_more[reserve] = spare_of(waiting_count + 1'b1, reserve == 0, issue_tags_valid,
                                          tags_free_q);
  end

  assign spare_d       = take_waiting ? spare_more : spare_held;
  assign read_cap_held = cap_of(reading_count);
  assign read_cap_more = cap_of(reading_count + 1'b1);

  for (genvar group = 0; group < GROUPS; group++) begin : g_cap
    logic group_issue;

    assign group_issue = issue_tags_valid && (issue_tags_group == group_t'(group));
    assign below_cap_held[group] = group_issue
        ? group_inflight_q[group] + 1'b1 < INFLIGHT_W'(read_cap_held)
        : group_inflight_q[group] < INFLIGHT_W'(read_cap_held);
    assign below_cap_more[group] = group_issue
        ? group_inflight_q[group] + 1'b1 < INFLIGHT_W'(read_cap_more)
        : group_inflight_q[group] < INFLIGHT_W'(read_cap_more);
  end

  assign below_cap_d = take_reading ? below_cap_more : below_cap_held;

  sal_reg #(
      .WIDTH      (2 * GROUPS + 2),
      .RESET_VALUE({GROUPS'(0), GROUPS'('1), 2'b11})
  ) u_share (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ({group_ready, below_cap_d, spare_d} != {ready_q, below_cap_q, spare_q}),
      .d    ({group_ready, below_cap_d, spare_d}),
      .q    ({ready_q, below_cap_q, spare_q})
  );

  assign ready_rise = |(group_ready & ~ready_q);
  assign tags_issue_room = group_idle | (below_cap_q & {GROUPS{!ready_rise}}
      & ({GROUPS{spare_q[0]}} | ({GROUPS{spare_q[1]}} & group_fast_q)));

  // AGE OF THE READS
  // A read that has waited three ticks of 256 cycles is past the 2 us budget
  // of host memory even with the 256 beats of sixteen reads queued ahead of
  // its last beat. After two ticks it need not be.
  // The tick runs only while a group is active or a read is in flight, so an
  // idle block holds still.
  logic [AGE_TICK_W-1:0] age_tick_q;
  logic                  age_running;
  logic                  age_step;
  age_t [      TAGS-1:0] tag_age_q;
  logic [      TAGS-1:0] tag_old;

  sal_reg #(
      .WIDTH(AGE_TICK_W)
  ) u_age_tick (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (age_running),
      .d    (age_tick_q + 1'b1),
      .q    (age_tick_q)
  );

  assign age_running = (|tag_valid_q) || (|sched_tags_active);
  assign age_step = (&age_tick_q) && age_running;

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_age
    logic age_alloc;

    assign age_alloc = issue_tags_valid && (tag_free == TAG_W'(tag));
    assign tag_old[tag] = tag_valid_q[tag] && (tag_age_q[tag] >= age_t'(AGE_SLOW));

    sal_reg #(
        .WIDTH(AGE_W)
    ) u_age (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (age_alloc || (age_step && tag_valid_q[tag] && !(&tag_age_q[tag]))),
        .d    (age_alloc ? '0 : tag_age_q[tag] + 1'b1),
        .q    (tag_age_q[tag])
    );
  end

  sal_reg u_slow (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((|tag_old) != tags_slow),
      .d    (|tag_old),
      .q    (tags_slow)
  );

  // SLOW AND FAST GROUPS
  // A group is slow while it holds a slow read, and from the return of a
  // slow read until the return of one that was not. It is fast from the
  // return of a read that was not slow while another read is, until it holds
  // a slow read or no read is slow. Reads of a group return in order, so the
  // read that returns is its oldest.
  // While a read is slow, a group that is not slow may take the last block
  // if it is fast or has not stayed active since a slow read's AR. A group
  // active through the slowdown may have been refused room all along, and
  // its memory may be as slow as that of the groups around it.
  logic [  TAGS-1:0][GROUPS-1:0] tag_stayed_q;  // active at the AR and ever since
  logic [GROUPS-1:0] group_stayed;
  logic [GROUPS-1:0] group_stayed_q;
  logic [GROUPS-1:0] group_holds_old;
  logic [GROUPS-1:0] group_holds_old_q;
  logic [GROUPS-1:0] group_last_slow_d;
  logic [GROUPS-1:0] group_last_slow_q;
  logic [GROUPS-1:0] group_fast_d;
  logic              return_old;

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_stayed
    logic stayed_alloc;

    assign stayed_alloc = issue_tags_valid && (tag_free == TAG_W'(tag));

    sal_reg #(
        .WIDTH(GROUPS)
    ) u_stayed (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (stayed_alloc || ((tag_stayed_q[tag] & ~sched_tags_active) != '0)),
        .d    (stayed_alloc ? sched_tags_active : (tag_stayed_q[tag] & sched_tags_active)),
        .q    (tag_stayed_q[tag])
    );
  end

  always_comb begin
    group_holds_old = '0;
    group_stayed = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (tag_old[tag]) begin
        group_holds_old[tag_group_q[tag]] = 1'b1;
        group_stayed |= tag_stayed_q[tag];
      end
    end
  end

  assign return_old = |(tag_hit & tag_old);

  for (genvar group = 0; group < GROUPS; group++) begin : g_speed
    logic group_return;

    assign group_return = burst_done && (beat_group == group_t'(group));
    assign group_last_slow_d[group] = group_return ? return_old : group_last_slow_q[group];
    assign group_fast_d[group] = tags_slow && !group_holds_old[group]
        && (group_return ? !return_old : group_fast_q[group]);
  end

  sal_reg #(
      .WIDTH(4 * GROUPS)
  ) u_group_speed (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ({group_holds_old, group_last_slow_d, group_fast_d, group_stayed}
             != {group_holds_old_q, group_last_slow_q, group_fast_q, group_stayed_q}),
      .d    ({group_holds_old, group_last_slow_d, group_fast_d, group_stayed}),
      .q    ({group_holds_old_q, group_last_slow_q, group_fast_q, group_stayed_q})
  );

  assign tags_group_fast  = group_fast_q;
  assign tags_group_block = {GROUPS{tags_slow}} & ~group_holds_old_q & ~group_last_slow_q
      & (group_fast_q | ~group_stayed_q);

  // READ DATA CAPTURE
  assign dma_mem_rready = running && (|tag_valid_q);
  assign read_take = mem_dma_rvalid && dma_mem_rready;

  sal_reg u_beat_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (read_take || beat_valid_q),
      .d    (read_take),
      .q    (beat_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(AXI_ID_W + DATA_W + 2)
  ) u_beat (
      .clk(clk),
      .en (read_take),
      .d  ({mem_dma_rid, mem_dma_rdata, mem_dma_rresp[1], mem_dma_rlast}),
      .q  ({beat_id_q, beat_data_q, beat_error_q, beat_last_q})
  );

  // TAG LOOKUP
  // Bursts of one ID return in order, so the beat belongs to the tag whose
  // sequence number is the group's next to return. Every tag keeps that
  // compare in a flop, which leaves only the group compare on the path from
  // the beat register to the error report.
  assign beat_group = group_t'(beat_id_q);

  always_comb begin
    hit_slot  = '0;
    hit_burst = '0;
    hit_beat  = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_hit[tag] = tag_valid_q[tag] && tag_next_q[tag] && (tag_group_q[tag] == beat_group);
      hit_slot |= tag_hit[tag] ? tag_slot_q[tag] : '0;
      hit_burst |= tag_hit[tag] ? tag_burst_q[tag] : '0;
      hit_beat |= tag_hit[tag] ? tag_beat_q[tag] : '0;
    end
  end

  assign beat_hit = |tag_hit;
  assign beat_take = beat_valid_q && beat_hit;
  assign burst_done = beat_take && beat_last_q;

  assign beat_valid = beat_valid_q;
  assign beat_error = beat_error_q;
  assign beat_error_first = beat_take && beat_error_q && !(|(tag_hit & tag_error_q));
  assign beat_burst_done = burst_done;
  assign beat_slot = hit_slot;

  // BUFFER WRITE
  block_addr_t buf_beat_addr;

  assign buf_beat_addr = {hit_slot, hit_burst, hit_beat};

  sal_reg u_buf_wr_en (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (beat_take || buf_wr_en_q),
      .d    (beat_take),
      .q    (buf_wr_en_q)
  );

  sal_reg_nr #(
      .WIDTH(BLOCK_ADDR_W + DATA_W)
  ) u_buf_wr (
      .clk(clk),
      .en (beat_take),
      .d  ({buf_beat_addr, beat_data_q}),
      .q  ({dma_buf_wr_addr, dma_buf_wr_data})
  );

  assign dma_buf_wr_en = buf_wr_en_q;

  // TAGS
  // A new tag is next when its group has returned every earlier burst,
  // counting a burst that ends in the allocation cycle.
  assign alloc_next = group_issue_seq_q[issue_tags_group]
      == group_return_seq_q[issue_tags_group]
      + seq_t'(burst_done && (beat_group == issue_tags_group));

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    logic tag_alloc;
    logic tag_beat_step;
    logic tag_group_step;
    logic tag_step_next;

    assign tag_alloc = issue_tags_valid && (tag_free == TAG_W'(tag));
    assign tag_beat_step = beat_take && tag_hit[tag];
    assign tag_group_step = burst_done && (beat_group == tag_group_q[tag]);

    assign tag_step_next = tag_seq_q[tag] == group_return_seq_q[tag_group_q[tag]] + 1'b1;

    sal_reg u_next (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || tag_group_step),
        .d    (tag_alloc ? alloc_next : tag_step_next),
        .q    (tag_next_q[tag])
    );

    sal_reg u_valid (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || (burst_done && tag_hit[tag])),
        .d    (tag_alloc),
        .q    (tag_valid_q[tag])
    );

    sal_reg_nr #(
        .WIDTH(GROUP_W + SEQ_W + TX_SLOT_W + BURST_W)
    ) u_fields (
        .clk(clk),
        .en(tag_alloc),
        .d({
          issue_tags_group, group_issue_seq_q[issue_tags_group], issue_tags_slot, issue_tags_burst
        }),
        .q({tag_group_q[tag], tag_seq_q[tag], tag_slot_q[tag], tag_burst_q[tag]})
    );

    sal_reg #(
        .WIDTH(BEAT_W)
    ) u_beat_count (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || tag_beat_step),
        .d    (tag_alloc ? '0 : tag_beat_q[tag] + 1'b1),
        .q    (tag_beat_q[tag])
    );

    sal_reg u_error (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || (tag_beat_step && beat_error_q)),
        .d    (!tag_alloc),
        .q    (tag_error_q[tag])
    );
  end

  // GROUPS
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic group_issue;
    logic group_return;

    assign group_issue  = issue_tags_valid && (issue_tags_group == group_t'(group));
    assign group_return = burst_done && (beat_group == group_t'(group));

    sal_reg #(
        .WIDTH(SEQ_W)
    ) u_issue_seq (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_issue),
        .d    (group_issue_seq_q[group] + 1'b1),
        .q    (group_issue_seq_q[group])
    );

    sal_reg #(
        .WIDTH(SEQ_W)
    ) u_return_seq (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_return),
        .d    (group_return_seq_q[group] + 1'b1),
        .q    (group_return_seq_q[group])
    );

    sal_reg #(
        .WIDTH(INFLIGHT_W)
    ) u_inflight (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_issue ^ group_return),
        .d    (group_issue ? group_inflight_q[group] + 1'b1 : group_inflight_q[group] - 1'b1),
        .q    (group_inflight_q[group])
    );
  end

  assign tags_sched_inflight = group_inflight_q;

  // OKAY and EXOKAY differ only in bit 0
  logic unused_rresp;
  assign unused_rresp = mem_dma_rresp[0];

endmodule
