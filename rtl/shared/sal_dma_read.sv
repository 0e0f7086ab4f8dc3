// Source read path of the host DMA: segment jobs, ring reads and the segment queue.
module sal_dma_read
  import sal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  running,
    input grp_cfg_t [GROUPS-1:0] regs_dma_grp_cfg,

    // JOBS
    input  logic                     sched_dma_job_valid,
    input  tx_job_t                  sched_dma_job,
    output logic                     dma_sched_job_ready,
    input  epoch_t    [  GROUPS-1:0] sched_dma_epoch,
    output inflight_t [  GROUPS-1:0] dma_sched_inflight,
    output logic                     dma_sched_done_valid,
    output group_t                   dma_sched_done_group,
    output psn_hold_t [TX_SLOTS-1:0] dma_repair_busy,
    input  logic      [  GROUPS-1:0] sched_dma_active,
    input  logic      [  GROUPS-1:0] sched_dma_owed,
    output logic      [  GROUPS-1:0] dma_sched_room,

    // ERROR EVENTS
    output logic   read_error_valid,
    output group_t read_error_group,
    output logic   read_error_count,

    // TRANSMIT BUFFER AND FRAME ENGINE
    output logic                      dma_buf_wr_en,
    output block_addr_t               dma_buf_wr_addr,
    output slot_list_t [TX_SLOTS-1:0] dma_buf_entry_list,
    output logic     [    DATA_W-1:0] dma_buf_wr_data,
    output logic                      dma_tx_seg_valid,
    output tx_seg_t                   dma_tx_seg,
    input  logic                      tx_dma_seg_ready,
    input  logic                      tx_dma_free_valid,
    input  tx_slot_t                  tx_dma_free_slot,

    // AXI READ
    output logic [ AXI_ID_W-1:0] dma_mem_arid,
    output logic [   ADDR_W-1:0] dma_mem_araddr,
    output logic [AXI_LEN_W-1:0] dma_mem_arlen,
    output logic                 dma_mem_arvalid,
    input  logic                 mem_dma_arready,
    input  logic [ AXI_ID_W-1:0] mem_dma_rid,
    input  logic [   DATA_W-1:0] mem_dma_rdata,
    input  logic [          1:0] mem_dma_rresp,
    input  logic                 mem_dma_rlast,
    input  logic                 mem_dma_rvalid,
    output logic                 dma_mem_rready
);

  localparam int unsigned BURST_W = $clog2(BURSTS_PER_SEG);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned COUNT_W = BURST_W + 1;
  localparam int unsigned PAGE_W = ADDR_W - SLOT_SHIFT;
  localparam int unsigned PAGE_HIGH_W = PAGE_W - PSN_W;
  localparam int unsigned AR_W = AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam int unsigned QUEUE_COUNT_W = $clog2(TX_SLOTS + 1);
  localparam len_t SEG_LEN_LIMIT = len_t'(SEG_BYTES_MAX);

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Ring page as the high bits of the base and the two halves of base plus
  // index, each with its own carry
  typedef struct packed {
    logic [PAGE_HIGH_W-1:0] high;
    psn_halves_t            halves;
  } page_sum_t;

  // SLOT TABLE
  // A job sits in the entry of the first slot of its block.
  logic      [ TX_SLOTS-1:0] slot_busy_q;
  logic      [ TX_SLOTS-1:0] slot_fetch_q;
  logic      [ TX_SLOTS-1:0] slot_issue_done_q;
  logic      [ TX_SLOTS-1:0] slot_error_q;
  count_t    [ TX_SLOTS-1:0] slot_issued_q;
  count_t    [ TX_SLOTS-1:0] slot_returned_q;
  tx_job_t   [ TX_SLOTS-1:0] slot_job_q;
  len_t      [ TX_SLOTS-1:0] slot_len_q;
  page_sum_t [ TX_SLOTS-1:0] slot_page_q;
  page_t     [ TX_SLOTS-1:0] slot_page;
  count_t    [ TX_SLOTS-1:0] slot_bursts_q;
  beat_t     [ TX_SLOTS-1:0] slot_tail_arlen_q;

  logic      [ TX_SLOTS-1:0] slot_accept;
  logic      [ TX_SLOTS-1:0] slot_setup;
  logic      [ TX_SLOTS-1:0] slot_issue_step;
  logic      [ TX_SLOTS-1:0] slot_issue_end;
  logic      [ TX_SLOTS-1:0] slot_return_step;
  logic      [ TX_SLOTS-1:0] slot_return_error;
  logic      [ TX_SLOTS-1:0] slot_retire;
  logic      [ TX_SLOTS-1:0] slot_free_q;
  logic      [ TX_SLOTS-1:0] slot_complete;
  logic      [ TX_SLOTS-1:0] slot_settled;
  logic      [ TX_SLOTS-1:0] slot_stale;
  logic      [ TX_SLOTS-1:0] slot_stale_q;
  logic      [ TX_SLOTS-1:0] slot_epoch_moved;
  logic      [ TX_SLOTS-1:0] slot_retire_block;
  logic      [ TX_SLOTS-1:0] slot_retire_ready;

  // TAGS
  // The tag valids are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [READS_MAX-1:0] tag_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  inflight_t [   GROUPS-1:0] group_inflight_q;

  // JOB INTAKE
  logic                      job_fits;
  tx_slot_t                  alloc_slot;
  logic      [TX_SIZE_W-1:0] alloc_size;
  logic                      job_accept;
  logic                      setup_valid_q;
  tx_slot_t                  setup_slot_q;
  logic      [TX_SIZE_W-1:0] setup_size_q;
  // Whole records are selected here and only some of their fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  grp_cfg_t                  intake_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  psn_t                      intake_psn_mask;
  psn_t                      intake_index;
  page_t                     setup_ring_base_q;
  psn_t                      setup_index_q;
  len_t                      setup_seg_len_q;
  len_t                      setup_len_raw;
  len_t                      setup_block_len;
  len_t                      setup_len;
  count_t                    setup_bursts;
  beat_t                     setup_tail_arlen;
  page_sum_t                 setup_page;
  logic                      setup_no_read;

  // Ring page
  // The halves of base plus index are added at setup, and each slot resolves
  // the carries from its own flops ahead of the issue select. A 24-bit carry
  // chain and the increment above it did not fit in the setup cycle.
  function automatic page_sum_t page_sum(input page_t base, input psn_t index);
    page_sum_t sum;
    sum.high   = base[PAGE_W-1:PSN_W];
    sum.halves = psn_halves(base[PSN_W-1:0], index);
    return sum;
  endfunction

  function automatic page_t page_join(input page_sum_t sum);
    logic [PSN_W:0] joined;
    joined = psn_halves_join(sum.halves);
    return {sum.high + PAGE_HIGH_W'(joined[PSN_W]), joined[PSN_W-1:0]};
  endfunction

  // BLOCK ALLOCATION
  // The offered job is taken once its group's count of slots is free. The
  // scheduler offers a group only while its block fits in slots that no host
  // read holds, so the offer waits only for frames on their way to the MAC.
  // The slots in use, the block and group sizes and the fast groups are read
  // only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TX_SLOTS-1:0]                slot_used;
  logic [TX_SLOTS-1:0][TX_SIZE_W-1:0] slot_size;
  logic [  GROUPS-1:0][TX_SIZE_W-1:0] group_size;
  logic [  GROUPS-1:0]                group_fast;  // may take the last four tags
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               reads_slow;  // a read has waited past the memory budget
  logic [  GROUPS-1:0]                group_fetching;  // a job still waiting on host data
  logic [  GROUPS-1:0]                group_block;  // may take the last block


  sal_dma_read_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_dma_grp_cfg(regs_dma_grp_cfg),
      .job_valid       (sched_dma_job_valid),
      .job_group       (sched_dma_job.group),
      .alloc_fits      (job_fits),
      .alloc_take      (job_accept),
      .alloc_slot      (alloc_slot),
      .alloc_size      (alloc_size),
      .entry_free      (slot_free_q),
      .entry_list      (dma_buf_entry_list),
      .entry_size      (slot_size),
      .slot_used       (slot_used),
      .entry_settled   (slot_settled),
      .group_active    (sched_dma_active),
      .group_fetching  (group_fetching),
      .reads_slow      (reads_slow),
      .group_block     (group_block),
      .group_owed      (sched_dma_owed),
      .group_room      (dma_sched_room),
      .group_size      (group_size)
  );

  assign dma_sched_job_ready = running && job_fits;
  assign job_accept = sched_dma_job_valid && dma_sched_job_ready;

  sal_reg u_setup_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_accept || setup_valid_q),
      .d    (job_accept),
      .q    (setup_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(TX_SLOT_W + TX_SIZE_W)
  ) u_setup_slot (
      .clk(clk),
      .en (job_accept),
      .d  ({alloc_slot, alloc_size}),
      .q  ({setup_slot_q, setup_size_q})
  );

  // The group's ring base, segment length and masked ring index are taken
  // with the job, so that the configuration select and the page add fall in
  // different cycles. A later configuration write never changes a fetch.
  assign intake_cfg = regs_dma_grp_cfg[sched_dma_job.group];

  always_comb begin
    for (int bit_index = 0; bit_index < PSN_W; bit_index++) begin
      intake_psn_mask[bit_index] = intake_cfg.ring_log2 > RING_LOG2_W'(bit_index);
    end
  end

  assign intake_index = sched_dma_job.psn & intake_psn_mask;

  sal_reg_nr #(
      .WIDTH(PAGE_W + PSN_W + LEN_W)
  ) u_setup_cfg (
      .clk(clk),
      .en (job_accept),
      .d  ({intake_cfg.ring_base, intake_index, intake_cfg.seg_len}),
      .q  ({setup_ring_base_q, setup_index_q, setup_seg_len_q})
  );

  // Segment length and ring page of the slot
  // The length is cut to the block, so a SEG_LEN written while a job of a
  // disabled group waits for its block never lets that job write past it.
  assign setup_len_raw = setup_seg_len_q[LEN_W-1] ? SEG_LEN_LIMIT : setup_seg_len_q;
  assign setup_block_len = len_t'(TX_SLOT_BYTES) * (len_t'(setup_size_q) + 1'b1);
  assign setup_len = (setup_len_raw > setup_block_len) ? setup_block_len : setup_len_raw;
  assign setup_bursts = count_t'(setup_len[LEN_W-1:8]) + count_t'(|setup_len[7:0]);
  assign setup_no_read = setup_bursts == '0;

  always_comb begin
    logic [BEAT_W:0] tail_beats;
    tail_beats = (BEAT_W + 1)'(setup_len[7:4]) + (BEAT_W + 1)'(|setup_len[3:0]);
    if (setup_len[7:0] == '0) begin
      setup_tail_arlen = '1;
    end else begin
      setup_tail_arlen = beat_t'(tail_beats - 1'b1);
    end
  end

  assign setup_page = page_sum(setup_ring_base_q, setup_index_q);

  // ISSUE ORDER
  logic     [TX_SLOTS-1:0][TX_SLOTS-1:0] slot_older_q;  // slots taken before this one
  logic                                  issue_valid;
  tx_slot_t                              issue_slot;
  logic                                  issue_pop;
  logic                                  issue_push;
  logic                                  issue_in_ready;
  logic                                  issue_stale;
  logic                                  issue_cancel;
  logic                                  issue_final;
  burst_t                                issue_burst;
  logic                                  tags_free;
  logic     [  GROUPS-1:0]               group_tag_room;
  logic     [  GROUPS-1:0]               group_wanted;  // a job in the table still to issue
  logic                                  tag_free_any;
  logic     [TX_SLOTS-1:0]               slot_issue_wait;
  logic     [TX_SLOTS-1:0]               slot_cancel;
  logic     [TX_SLOTS-1:0]               slot_tag_room;
  logic     [TX_SLOTS-1:0]               slot_issue_ready;
  logic     [TX_SLOTS-1:0]               slot_final;
  logic     [TX_SLOTS-1:0][  GROUPS-1:0] slot_group_hot_q;  // the job's group, one-hot
  logic     [TX_SLOTS-1:0]               issue_choice;
  logic     [TX_SLOTS-1:0]               issue_select;
  tx_slot_t                              choice_slot;
  group_t                                choice_group;
  logic     [TX_SLOTS-1:0]               pick_q;  // slot chosen in the cycle before, one-hot
  group_t                                pick_group_q;
  logic                                  ar_push;
  logic                                  ar_in_ready;
  logic     [    AR_W-1:0]               ar_in_data;
  logic     [    AR_W-1:0]               ar_out_data;

  // A slot waits to issue from the cycle after its setup until its last
  // burst issues or it is canceled. The bound checker sees the setup as a
  // push, which finds its slot fresh.
  assign issue_push = setup_valid_q && !setup_no_read;
  assign issue_in_ready = slot_fetch_q[setup_slot_q] && !slot_issue_done_q[setup_slot_q];

  // Slots that may issue now: a canceled job needs no tag, and any other job
  // needs room for its group in the tag table. The oldest of them goes first,
  // so a group whose reads are slow never holds back a younger slot of
  // another group.
  // Each slot keeps its group one-hot, so the room test is an AND-OR of flops
  // rather than a select by group ahead of the age choice.
  for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_issue
    assign slot_issue_wait[slot] = slot_fetch_q[slot] && !slot_issue_done_q[slot] && !slot_setup[slot];
    assign slot_cancel[slot] = slot_stale[slot] || slot_error_q[slot];
    assign slot_tag_room[slot] = |(slot_group_hot_q[slot] & group_tag_room);
    assign slot_issue_ready[slot] = slot_issue_wait[slot] && (slot_cancel[slot] || slot_tag_room[slot]);
    assign slot_final[slot] = slot_issued_q[slot] + 1'b1 == slot_bursts_q[slot];
  end

  assign issue_choice = (|slot_issue_ready) ? slot_issue_ready : slot_issue_wait;

  always_comb begin
    choice_slot  = '0;
    choice_group = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      issue_select[slot] = issue_choice[slot] && !(|(slot_older_q[slot] & issue_choice));
      choice_slot |= issue_select[slot] ? tx_slot_t'(slot) : '0;
      choice_group |= issue_select[slot] ? slot_job_q[slot].group : '0;
    end
  end

  // The age choice is registered, and the issue cycle checks the chosen slot
  // again against the state of its own cycle. With the choice and the tag
  // table update in one cycle, the path missed 96 MHz in the netlist as
  // written. A slot whose last burst issues in the choice cycle is chosen
  // again and then waits a cycle, which costs nothing at one burst of 16
  // beats per read.
  sal_reg #(
      .WIDTH(TX_SLOTS)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((issue_select != '0) || (pick_q != '0)),
      .d    (issue_select),
      .q    (pick_q)
  );

  sal_reg_nr #(
      .WIDTH(TX_SLOT_W + GROUP_W)
  ) u_pick_slot (
      .clk(clk),
      .en (issue_select != '0),
      .d  ({choice_slot, choice_group}),
      .q  ({issue_slot, pick_group_q})
  );

  assign issue_valid = |(pick_q & slot_issue_wait);
  assign issue_stale = |(pick_q & slot_stale);
  assign issue_burst = burst_t'(slot_issued_q[issue_slot]);
  assign issue_final = |(pick_q & slot_final);

  // A job of an old epoch or with a failed burst stops reading. Its slot stays
  // held until the bursts already issued have returned.
  assign issue_cancel = |(pick_q & slot_issue_wait & slot_cancel);

  // The issue slot has a tag it may take
  assign tag_free_any = tags_free && |(pick_q & slot_tag_room);

  assign ar_push = issue_valid && !issue_cancel && tag_free_any && ar_in_ready;
  assign issue_pop = issue_cancel || (ar_push && issue_final);

  assign ar_in_data = {
    AXI_ID_W'(pick_group_q),
    slot_page[issue_slot],
    issue_burst,
    8'h00,
    AXI_LEN_W'(issue_final ? slot_tail_arlen_q[issue_slot] : beat_t'(BURST_BEATS - 1))
  };

  sal_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (ar_in_ready),
      .in_data  (ar_in_data),
      .out_valid(dma_mem_arvalid),
      .out_ready(mem_dma_arready),
      .out_data (ar_out_data)
  );

  assign {dma_mem_arid, dma_mem_araddr, dma_mem_arlen} = ar_out_data;

  // Groups that may have a job still to issue in the next cycle, for the
  // share of the tags: the jobs in the table that have not issued every read,
  // a canceled one too until it leaves the issue order. The share adds the
  // job taken itself.
  always_comb begin
    group_wanted = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (slot_fetch_q[slot] && !slot_issue_done_q[slot]) begin
        group_wanted |= slot_group_hot_q[slot];
      end
    end
  end

  // Groups with a job still waiting on host data, for the room of the
  // scheduler's picks
  always_comb begin
    group_fetching = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (slot_busy_q[slot] && !slot_settled[slot]) begin
        group_fetching |= slot_group_hot_q[slot];
      end
    end
  end

  // TAGS AND BEAT STAGE
  // The beat valid and hit are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     beat_valid_q;
  logic     beat_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     beat_take;
  logic     beat_error_q;
  logic     error_burst_first;
  logic     burst_done;
  group_t   beat_group;
  tx_slot_t hit_slot;

  sal_dma_read_tags u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .running            (running),
      .issue_tags_valid   (ar_push),
      .issue_tags_group   (pick_group_q),
      .issue_tags_slot    (issue_slot),
      .issue_tags_burst   (issue_burst),
      .tags_issue_free    (tags_free),
      .tags_valid         (tag_valid_q),
      .tags_sched_inflight(group_inflight_q),
      .sched_tags_active  (sched_dma_active),
      .read_tags_room     (dma_sched_room),
      .read_tags_wanted   (group_wanted),
      .read_tags_take     (job_accept),
      .read_tags_take_group(sched_dma_job.group),
      .tags_issue_room    (group_tag_room),
      .tags_slow          (reads_slow),
      .tags_group_fast    (group_fast),
      .tags_group_block   (group_block),
      .mem_dma_rid        (mem_dma_rid),
      .mem_dma_rdata      (mem_dma_rdata),
      .mem_dma_rresp      (mem_dma_rresp),
      .mem_dma_rlast      (mem_dma_rlast),
      .mem_dma_rvalid     (mem_dma_rvalid),
      .dma_mem_rready     (dma_mem_rready),
      .beat_valid         (beat_valid_q),
      .beat_hit           (beat_hit),
      .beat_take          (beat_take),
      .beat_error         (beat_error_q),
      .beat_error_first   (error_burst_first),
      .beat_burst_done    (burst_done),
      .beat_group         (beat_group),
      .beat_slot          (hit_slot),
      .dma_buf_wr_en      (dma_buf_wr_en),
      .dma_buf_wr_addr    (dma_buf_wr_addr),
      .dma_buf_wr_data    (dma_buf_wr_data)
  );

  assign dma_sched_inflight = group_inflight_q;

  // ERROR REPORT
  // The first failed beat of a burst is counted, and the first of a current
  // job is reported from the beat stage, so the group stops while the job's
  // other bursts are still out. The job keeps its slot and tags until they
  // return.
  logic   beat_error;
  logic   error_job_first;
  logic   error_current;
  logic   error_repeat;
  logic   error_report;
  logic   error_valid_q;
  logic   error_count_q;
  group_t error_group_q;

  assign beat_error = beat_take && beat_error_q;
  assign error_job_first = beat_error && !slot_error_q[hit_slot];
  assign error_current = !slot_stale[hit_slot];

  // The epoch steps only at the edge after the report, so a failed beat of
  // another job of the group in the report cycle is caught by the group compare.
  assign error_repeat = error_valid_q && (error_group_q == beat_group);
  assign error_report = error_job_first && error_current && !error_repeat;

  sal_reg #(
      .WIDTH(2)
  ) u_error_event (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (error_burst_first || error_count_q),
      .d    ({error_report, error_burst_first}),
      .q    ({error_valid_q, error_count_q})
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W)
  ) u_error_group (
      .clk(clk),
      .en (error_burst_first),
      .d  (beat_group),
      .q  (error_group_q)
  );

  assign read_error_valid = error_valid_q;
  assign read_error_group = error_group_q;
  assign read_error_count = error_count_q;

  // RETIREMENT
  logic     [TX_SLOTS-1:0][TX_SLOTS-1:0] slot_group_older_q;  // older slots of the same group
  logic     [TX_SLOTS-1:0]               job_same_group;  // slots holding the offered job's group
  logic     [TX_SLOTS-1:0]               retire_select;  // one-hot
  logic                                  retire_any;
  tx_slot_t                              retire_slot;
  group_t                                retire_group;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  retire_current;  // read only by the cover
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  retire_keep;
  logic                                  done_valid_q;

  // A complete slot waits while an older current slot of its group has not
  // retired, so each group's segments enter the queue in job order. Slots of
  // other groups, and slots of an old epoch, do not hold it back.
  // The group compare is made once, when a job is taken, and kept beside the
  // age matrix, so the retirement choice starts from flops and the stale
  // flags. With sixteen by sixteen group compares ahead of it, the choice and
  // the queue push missed 96 MHz in the netlist as written.
  for (genvar other = 0; other < TX_SLOTS; other++) begin : g_same_group
    assign job_same_group[other] = slot_job_q[other].group == sched_dma_job.group;
  end

  for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_retire
    assign slot_retire_block[slot] = |(slot_group_older_q[slot] & slot_fetch_q & ~slot_stale);
    assign slot_retire_ready[slot] = slot_complete[slot] && !slot_retire_block[slot];
  end

  // The lowest ready slot retires. Each slot tests the slots below it on its
  // own, because a priority chain over sixteen slots missed 96 MHz in the
  // netlist as written. The one-hot result selects the group and the frees,
  // and only the queue entry takes the index.
  always_comb begin
    retire_slot = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      retire_select[slot] = slot_retire_ready[slot]
          && !(|(slot_retire_ready & ((TX_SLOTS'(1) << slot) - 1'b1)));
      retire_slot |= retire_select[slot] ? tx_slot_t'(slot) : '0;
    end
  end

  always_comb begin
    retire_group = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      retire_group |= retire_select[slot] ? slot_job_q[slot].group : '0;
    end
  end

  assign retire_current = |(retire_select & ~slot_stale);

  // The queue push is found apart from the one-hot choice, by halving the
  // ready slots down to the lowest, so that it does not wait for the choice.
  always_comb begin
    logic [TX_SLOT_W:0][TX_SLOTS-1:0] level_ready;
    logic [TX_SLOT_W:0][TX_SLOTS-1:0] level_keep;
    level_ready    = '0;
    level_keep     = '0;
    level_ready[0] = slot_retire_ready;
    level_keep[0]  = slot_retire_ready & ~slot_stale & ~slot_error_q;
    for (int level = 1; level <= TX_SLOT_W; level++) begin
      for (int node = 0; node < (TX_SLOTS >> level); node++) begin
        level_keep[level][node] = level_ready[level-1][2*node]
            ? level_keep[level-1][2*node] : level_keep[level-1][2*node+1];
        level_ready[level][node] = level_ready[level-1][2*node] || level_ready[level-1][2*node+1];
      end
    end
    retire_any  = level_ready[TX_SLOT_W][0];
    retire_keep = level_keep[TX_SLOT_W][0];
  end

  sal_reg u_done_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (retire_any || done_valid_q),
      .d    (retire_any),
      .q    (done_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W)
  ) u_done_group (
      .clk(clk),
      .en (retire_any),
      .d  (retire_group),
      .q  (dma_sched_done_group)
  );

  assign dma_sched_done_valid = done_valid_q;

  // SEGMENT QUEUE
  logic                         ready_push;
  logic                         ready_in_ready;
  logic                         head_valid;
  tx_slot_t                     head_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  tx_job_t                      head_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         head_stale;
  logic                         head_drop;
  logic     [QUEUE_COUNT_W-1:0] ready_count;

  assign ready_push = retire_keep;

  sal_fifo #(
      .WIDTH(TX_SLOT_W),
      .DEPTH(TX_SLOTS)
  ) u_ready_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ready_push),
      .in_ready (ready_in_ready),
      .in_data  (retire_slot),
      .out_valid(head_valid),
      .out_ready(tx_dma_seg_ready || head_stale),
      .out_data (head_slot),
      .count    (ready_count)
  );

  // A segment whose group changed epoch while it waited is freed here rather
  // than sent, so its valid can fall without a handshake. A group being
  // reported in error counts as changed already, one cycle before its epoch.
  assign head_job = slot_job_q[head_slot];
  assign head_stale = slot_stale[head_slot] || (error_valid_q && (error_group_q == head_job.group));
  assign head_drop = head_valid && head_stale;

  assign dma_tx_seg_valid = head_valid && !head_stale;
  assign dma_tx_seg = '{
          group: head_job.group,
          psn: head_job.psn,
          repair: head_job.repair,
          last: head_job.last,
          len: slot_len_q[head_slot],
          slot: head_slot
      };

  // FREES
  // Frees are registered before they reach the slot table and the
  // allocation. The retirement choice over sixteen jobs, and a disable write
  // that reaches the frame transmitter's free within its cycle, would
  // otherwise run on into the flags of free blocks.
  logic [TX_SLOTS-1:0] slot_release;

  sal_reg #(
      .WIDTH(TX_SLOTS)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((slot_release != '0) || (slot_free_q != '0)),
      .d    (slot_release),
      .q    (slot_free_q)
  );

  // SLOTS
  for (genvar slot = 0; slot < TX_SLOTS; slot++) begin : g_slot
    assign slot_accept[slot] = job_accept && (alloc_slot == tx_slot_t'(slot));
    assign slot_setup[slot] = setup_valid_q && (setup_slot_q == tx_slot_t'(slot));
    assign slot_issue_step[slot] = ar_push && pick_q[slot];
    assign slot_issue_end[slot] = (issue_pop && pick_q[slot])
        || (slot_setup[slot] && setup_no_read);
    assign slot_return_step[slot] = burst_done && (hit_slot == tx_slot_t'(slot));
    assign slot_return_error[slot] = beat_take && beat_error_q && (hit_slot == tx_slot_t'(slot));
    assign slot_retire[slot] = retire_select[slot];
    assign slot_release[slot] = (slot_retire[slot] && !retire_keep)
        || (head_drop && (head_slot == tx_slot_t'(slot)))
        || (tx_dma_free_valid && (tx_dma_free_slot == tx_slot_t'(slot)));
    assign slot_complete[slot] = slot_fetch_q[slot] && slot_issue_done_q[slot]
        && (slot_returned_q[slot] == slot_issued_q[slot]);
    assign slot_settled[slot] = slot_busy_q[slot] && (!slot_fetch_q[slot] || slot_complete[slot]);

    // STALE FLAG
    // Each slot compares its own epoch with every group's and keeps the
    // result of its own group, so issue, retirement, the queue head and the
    // error report only select a flag. The flag holds from the first cycle
    // the epoch differs until the slot is taken again, because the epoch
    // wraps and a job that waits through sixteen steps would match again.
    logic [GROUPS-1:0] epoch_differs;

    for (genvar group = 0; group < GROUPS; group++) begin : g_epoch
      assign epoch_differs[group] = slot_job_q[slot].epoch != sched_dma_epoch[group];
    end

    assign slot_epoch_moved[slot] = |(slot_group_hot_q[slot] & epoch_differs);
    assign slot_stale[slot] = slot_stale_q[slot] || slot_epoch_moved[slot];

    sal_reg u_stale (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || (slot_busy_q[slot] && slot_epoch_moved[slot])),
        .d    (!slot_accept[slot]),
        .q    (slot_stale_q[slot])
    );

    sal_reg_nr #(
        .WIDTH(GROUPS)
    ) u_group_hot (
        .clk(clk),
        .en (slot_accept[slot]),
        .d  (GROUPS'(1) << sched_dma_job.group),
        .q  (slot_group_hot_q[slot])
    );

    sal_reg u_busy (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || slot_free_q[slot]),
        .d    (slot_accept[slot]),
        .q    (slot_busy_q[slot])
    );

    // AGE
    // Every busy slot is older than the one taken, and the taken slot becomes
    // younger than every other.
    sal_reg #(
        .WIDTH(TX_SLOTS)
    ) u_older (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (job_accept),
        .d    (slot_accept[slot] ? slot_busy_q : slot_older_q[slot] & ~slot_accept),
        .q    (slot_older_q[slot])
    );

    // The slot's own bit follows the age matrix, because the group compare
    // reads the job being replaced there.
    logic [TX_SLOTS-1:0] group_older_taken;

    assign group_older_taken = slot_busy_q & (job_same_group | (TX_SLOTS'(1) << slot));

    sal_reg #(
        .WIDTH(TX_SLOTS)
    ) u_group_older (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (job_accept),
        .d    (slot_accept[slot] ? group_older_taken : slot_group_older_q[slot] & ~slot_accept),
        .q    (slot_group_older_q[slot])
    );

    sal_reg u_fetch (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || slot_retire[slot]),
        .d    (slot_accept[slot]),
        .q    (slot_fetch_q[slot])
    );

    sal_reg u_issue_done (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || slot_issue_end[slot]),
        .d    (!slot_accept[slot]),
        .q    (slot_issue_done_q[slot])
    );

    sal_reg u_error (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || slot_return_error[slot]),
        .d    (!slot_accept[slot]),
        .q    (slot_error_q[slot])
    );

    sal_reg #(
        .WIDTH(COUNT_W)
    ) u_issued (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || slot_issue_step[slot]),
        .d    (slot_accept[slot] ? '0 : slot_issued_q[slot] + 1'b1),
        .q    (slot_issued_q[slot])
    );

    sal_reg #(
        .WIDTH(COUNT_W)
    ) u_returned (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (slot_accept[slot] || slot_return_step[slot]),
        .d    (slot_accept[slot] ? '0 : slot_returned_q[slot] + 1'b1),
        .q    (slot_returned_q[slot])
    );

    sal_reg_nr #(
        .WIDTH($bits(tx_job_t))
    ) u_job (
        .clk(clk),
        .en (slot_accept[slot]),
        .d  (sched_dma_job),
        .q  (slot_job_q[slot])
    );

    sal_reg_nr #(
        .WIDTH(LEN_W + $bits(page_sum_t) + COUNT_W + BEAT_W)
    ) u_setup (
        .clk(clk),
        .en (slot_setup[slot]),
        .d  ({setup_len, setup_page, setup_bursts, setup_tail_arlen}),
        .q  ({slot_len_q[slot], slot_page_q[slot], slot_bursts_q[slot], slot_tail_arlen_q[slot]})
    );

    assign slot_page[slot] = page_join(slot_page_q[slot]);

    assign dma_repair_busy[slot] = '{
            valid: slot_busy_q[slot] && slot_job_q[slot].repair,
            group: slot_job_q[slot].group,
            psn: slot_job_q[slot].psn
        };
  end

  // The segment queue holds at most one entry per slot, so its input is never
  // refused. The issue push and the stale flag of the issue slot are read only
  // by the bound checker and cover.
  logic unused_queue_state;
  assign unused_queue_state = ^{issue_push, issue_in_ready, issue_stale, ready_in_ready, ready_count};

endmodule
