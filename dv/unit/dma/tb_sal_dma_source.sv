// Unit test of the host DMA in the source build.
module tb_sal_dma_source;
  import sal_pkg::*;

  parameter int unsigned SEED = 7;
  localparam int unsigned DRAIN_LIMIT = 200000;
  localparam int unsigned ERRORS_SHOWN = 50;
  localparam int unsigned ERRORS_FATAL = 500;  // the run stops at this many failed checks
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;  // over twice the longest passing run
  localparam int unsigned WORD_W = ADDR_W - 4;
  localparam int unsigned RECENT_PSNS = 16;
  localparam group_t STALE_GROUP = group_t'(3);
  localparam group_t OTHER_GROUP = group_t'(13);  // 4,080-byte segments, four slots each
  localparam int unsigned FOUR_SLOT_BLOCKS = TX_SLOTS / 4;
  localparam int unsigned STALE_SEGMENTS = FOUR_SLOT_BLOCKS - 1;
  localparam group_t STOP_GROUP = group_t'(0);  // 4,096-byte segments, 16 bursts
  localparam int unsigned STOP_HOLD_CYCLES = 600;
  localparam longint unsigned STOP_BOUND_CYCLES = 2;  // error beat to the group's stop
  localparam int unsigned READS_CAP = 12;  // reads of a group that is active alone
  localparam int unsigned READS_RESERVE = 4;  // free reads that holders leave to groups holding none
  localparam group_t SLOW_GROUP = group_t'(3);  // 4,096-byte segments, 16 bursts
  localparam group_t FAST_GROUP = group_t'(7);  // 256-byte segments, one burst
  localparam longint unsigned SLOW_READ_CYCLES = 30_000;
  localparam int unsigned SLOW_PARK_LIMIT = 2;
  localparam int unsigned SLOW_WINDOW_CYCLES = 20_000;
  localparam int unsigned FAST_SEGMENT_CYCLES = 200;  // one fast read at a time, with margin
  localparam group_t ORDER_GROUP = group_t'(8);  // 16-byte segments, one beat
  localparam group_t EMPTY_GROUP = group_t'(2);  // zero-length segments, no read
  localparam int unsigned ORDER_JOBS_STEP = 1000;
  localparam int unsigned ORDER_JOBS_MAX = 12000;
  localparam int unsigned ORDER_PAIRS_MIN = 5;
  localparam group_t SMALL_GROUP = group_t'(8);  // 16-byte segments, one slot
  localparam group_t SMALL_OTHER_GROUP = group_t'(5);  // 17-byte segments, one slot
  localparam group_t PAIR_GROUP = group_t'(12);  // 2,048-byte segments, two slots
  localparam group_t QUAD_GROUP = group_t'(0);  // 4,096-byte segments, four slots
  localparam group_t SCATTER_GROUP = group_t'(10);  // 255-byte segments, one slot, one burst
  localparam longint unsigned SCATTER_TAKE_CYCLES = 50;
  localparam int unsigned SHARE_SLOW_GROUPS[4] = '{3, 6, 13, 11};  // 16, 16, 16 and 4 bursts
  localparam group_t SHARE_FAST_GROUP = group_t'(7);
  localparam int unsigned SHARE_FAST_JOBS = 40;
  localparam int unsigned SHARE_WINDOW_CYCLES = 4000;
  localparam group_t WRAP_GROUP = group_t'(10);
  localparam int unsigned WRAP_STEPS = 1 << EPOCH_W;
  localparam int unsigned LATE_SINGLE_GROUPS[4] = '{7, 8, 5, 14};  // 256, 16, 17, 33 bytes
  localparam longint unsigned LATE_BOUND_CYCLES = 800;  // from the slow flag, 16 reads one at a time
  localparam group_t EARLY_GROUP = group_t'(6);  // 4,095-byte segments, four slots
  localparam group_t IDLE_GROUP = group_t'(9);  // 15-byte segments, one slot
  localparam group_t MIDWAY_GROUP = group_t'(4);  // 257-byte segments, one slot, two bursts
  localparam int unsigned SLOW_EARLIEST = 513;  // AR to the rise of the slow flag
  localparam int unsigned SLOW_LATEST = 770;
  localparam int unsigned DEPTH_LATENCY = 192;  // 2 us at 96 MHz
  localparam int unsigned WAIT_CYCLES = 2000;

  // Segment lengths per group, chosen around beat and burst edges
  localparam int unsigned SEG_LENS[GROUPS] = '{
      4096,
      1,
      0,
      4096,
      257,
      17,
      4095,
      256,
      16,
      15,
      255,
      1000,
      2048,
      4080,
      33,
      3000
  };

  class read_job;
    int unsigned                  id;
    group_t                       group;
    psn_t                         psn;
    logic                         repair;
    logic                         last;
    epoch_t                       epoch;
    int unsigned                  generation;
    int unsigned                  len;
    logic            [ADDR_W-1:0] page;
    int unsigned                  bursts;
    int unsigned                  issued;
    int unsigned                  returned;
    bit                           accepted;
    int unsigned                  accept_order;
    bit                           error;
    longint unsigned              error_cycle;
    bit                           reported;
    bit                           delivered;
    tx_slot_t                     sent_slot;
    slot_list_t                   sent_list;
  endclass

  typedef struct {
    read_job         job;
    tx_slot_t        slot;
    slot_list_t      list;
    longint unsigned free_cycle;
  } held_t;

  typedef struct packed {
    group_t group;
    psn_t   psn;
  } release_t;

  typedef struct {
    longint unsigned ar;
    longint unsigned done;
  } read_span_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  // The testbench also samples the reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  grp_cfg_t    [    GROUPS-1:0] regs_cfg;
  logic                         job_valid;
  tx_job_t                      job;
  logic                         job_ready;
  epoch_t      [    GROUPS-1:0] epoch;
  inflight_t   [    GROUPS-1:0] inflight;
  logic                         done_valid;
  group_t                       done_group;
  logic                         error_valid;
  group_t                       error_group;
  psn_hold_t   [  TX_SLOTS-1:0] repair_busy;
  logic                         buf_wr_en;
  block_addr_t                  buf_wr_addr;
  slot_list_t  [  TX_SLOTS-1:0] entry_list;
  logic        [    GROUPS-1:0] sched_active;
  logic        [    GROUPS-1:0] room;
  logic        [    GROUPS-1:0] owed;
  logic        [    DATA_W-1:0] buf_wr_data;
  logic                         seg_valid;
  tx_seg_t                      seg;
  logic                         seg_ready;
  logic                         free_valid;
  tx_slot_t                     free_slot;
  logic                         release_valid;
  group_psn_t                   release_request;
  logic                         release_ready;
  logic        [    GROUPS-1:0] release_busy;
  logic                         place_ready;
  logic                         track_done_valid;
  place_done_t                  track_done;
  logic                         buf_rd_en;
  block_addr_t                  buf_rd_addr;
  logic                         rx_free_valid;
  buf_slot_t                    rx_free_slot;
  logic        [     STATS-1:0] stat;
  logic        [IRQ_CAUSES-1:0] irq;

  logic        [  AXI_ID_W-1:0] awid;
  logic        [    ADDR_W-1:0] awaddr;
  logic        [ AXI_LEN_W-1:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic                         awvalid;
  logic                         awready;
  logic        [    DATA_W-1:0] wdata;
  logic        [    KEEP_W-1:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         wready;
  logic        [  AXI_ID_W-1:0] bid;
  logic        [           1:0] bresp;
  logic                         bvalid;
  logic                         bready;
  logic        [  AXI_ID_W-1:0] arid;
  logic        [    ADDR_W-1:0] araddr;
  logic        [ AXI_LEN_W-1:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic                         arvalid;
  logic                         arready;
  logic        [  AXI_ID_W-1:0] rid;
  logic        [    DATA_W-1:0] rdata;
  logic        [           1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic                         rready;

  // DUT
  sal_host_dma #(
      .BUILD(BUILD_SOURCE)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dma_grp_cfg        (regs_cfg),
      .regs_dma_grp_open       ('0),
      .regs_dma_grp_close      ('0),
      .sched_dma_job_valid     (job_valid),
      .sched_dma_job           (job),
      .dma_sched_job_ready     (job_ready),
      .sched_dma_epoch         (epoch),
      .dma_sched_inflight      (inflight),
      .dma_sched_done_valid    (done_valid),
      .dma_sched_done_group    (done_group),
      .dma_unit_error_valid    (error_valid),
      .dma_unit_error_group    (error_group),
      .dma_repair_busy         (repair_busy),
      .sched_dma_active        (sched_active),
      .dma_sched_room          (room),
      .sched_dma_owed          (owed),
      .dma_buf_wr_en           (buf_wr_en),
      .dma_buf_wr_addr         (buf_wr_addr),
      .dma_buf_wr_data         (buf_wr_data),
      .dma_buf_entry_list      (entry_list),
      .dma_tx_seg_valid        (seg_valid),
      .dma_tx_seg              (seg),
      .tx_dma_seg_ready        (seg_ready),
      .tx_dma_free_valid       (free_valid),
      .tx_dma_free_slot        (free_slot),
      .repair_dma_release_valid(release_valid),
      .repair_dma_release      (release_request),
      .dma_repair_release_ready(release_ready),
      .dma_sched_release_busy  (release_busy),
      .track_dma_place_valid   (1'b0),
      .track_dma_place         ('0),
      .dma_track_place_ready   (place_ready),
      .dma_track_done_valid    (track_done_valid),
      .dma_track_done          (track_done),
      .dma_buf_rd_en           (buf_rd_en),
      .dma_buf_rd_addr         (buf_rd_addr),
      .buf_dma_rd_data         ('0),
      .dma_rx_free_valid       (rx_free_valid),
      .dma_rx_free_slot        (rx_free_slot),
      .dma_mem_awid            (awid),
      .dma_mem_awaddr          (awaddr),
      .dma_mem_awlen           (awlen),
      .dma_mem_awsize          (awsize),
      .dma_mem_awburst         (awburst),
      .dma_mem_awvalid         (awvalid),
      .mem_dma_awready         (awready),
      .dma_mem_wdata           (wdata),
      .dma_mem_wstrb           (wstrb),
      .dma_mem_wlast           (wlast),
      .dma_mem_wvalid          (wvalid),
      .mem_dma_wready          (wready),
      .mem_dma_bid             (bid),
      .mem_dma_bresp           (bresp),
      .mem_dma_bvalid          (bvalid),
      .dma_mem_bready          (bready),
      .dma_mem_arid            (arid),
      .dma_mem_araddr          (araddr),
      .dma_mem_arlen           (arlen),
      .dma_mem_arsize          (arsize),
      .dma_mem_arburst         (arburst),
      .dma_mem_arvalid         (arvalid),
      .mem_dma_arready         (arready),
      .mem_dma_rid             (rid),
      .mem_dma_rdata           (rdata),
      .mem_dma_rresp           (rresp),
      .mem_dma_rlast           (rlast),
      .mem_dma_rvalid          (rvalid),
      .dma_mem_rready          (rready),
      .dma_regs_stat           (stat),
      .dma_regs_irq            (irq)
  );

  tb_dma_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // Drive values, applied at the end of the testbench process
  logic                     job_valid_next;
  tx_job_t                  job_next;
  logic                     free_valid_next;
  tx_slot_t                 free_slot_next;
  logic                     seg_ready_next;
  logic                     release_valid_next;
  group_psn_t               release_request_next;
  epoch_t      [GROUPS-1:0] epoch_next;
  logic        [GROUPS-1:0] sched_active_next;
  logic        [GROUPS-1:0] owed_next;

  // SCOREBOARD STATE
  int unsigned              passed = 0;
  int unsigned              failed = 0;

  read_job                  open_jobs                [   GROUPS] [$];
  read_job                  burst_jobs               [   GROUPS] [$];
  longint unsigned          burst_ar                 [   GROUPS] [$];  // cycle of each open read's AR
  read_span_t               closed_reads             [        $];  // reads closed in the last two cycles
  psn_t                     next_psn                 [   GROUPS];
  psn_t                     recent_psns              [   GROUPS] [$];
  int unsigned              accepted_count           [   GROUPS];
  int unsigned              done_count               [   GROUPS];
  int unsigned              ar_count                 [   GROUPS];
  int unsigned              rlast_count              [   GROUPS];
  held_t                    held                     [        $];
  bit                       slot_held                [ TX_SLOTS];
  logic        [DATA_W-1:0] tx_buffer                [BUF_WORDS];
  release_t                 release_aw               [        $];
  release_t                 release_w                [        $];
  release_t                 release_b                [        $];
  read_job                  pending_busy             [        $];
  int unsigned              error_bursts = 0;
  bit                       burst_failed             [   GROUPS];
  int unsigned              axi_error_pulses = 0;
  int unsigned              release_error_count = 0;
  int unsigned              jobs_made = 0;
  int unsigned              delivered_count = 0;
  int unsigned              dropped_count = 0;
  int unsigned              dropped_repairs = 0;
  int unsigned              releases_written = 0;
  int unsigned              r_beats = 0;
  int unsigned              accept_count = 0;
  int unsigned              order_errors = 0;
  int unsigned              error_reports            [   GROUPS] = '{default: 0};

  // Segments in the order sent
  read_job                  sent_jobs                [        $];

  // Epochs wrap, so the scoreboard compares an unbounded count of closes
  int unsigned              generation               [   GROUPS];
  int unsigned              generation_seen          [   GROUPS];

  // KNOBS
  bit                       sched_on = 1'b0;
  int unsigned              job_pct = 60;
  int unsigned              repair_pct = 15;
  int unsigned              seg_ready_pct = 70;
  int unsigned              hold_max = 40;
  int unsigned              release_pct = 0;
  bit                       error_stops_group = 1'b1;
  logic        [GROUPS-1:0] active_groups = '1;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= ERRORS_SHOWN) begin
        $error("%0d: %s", cycle, message);
      end else if (failed == ERRORS_SHOWN + 1) begin
        $display("%0d: further failed checks are counted but not shown", cycle);
      end
      if (failed >= ERRORS_FATAL) begin
        $display("ERROR stopped after %0d failed checks (%0d passed)", failed, passed);
        $fatal(1, "TEST FAILED");
      end
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [ADDR_W-1:0] page_of(group_t group, psn_t psn);
    psn_t mask;
    mask = psn_t'((64'd1 << regs_cfg[group].ring_log2) - 1);
    return {regs_cfg[group].ring_base + (ADDR_W - SLOT_SHIFT)'(psn & mask), 12'h000};
  endfunction

  function automatic bit page_open(group_t group, logic [ADDR_W-1:0] page);
    for (int index = 0; index < open_jobs[group].size(); index++) begin
      if (open_jobs[group][index].page == page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CONFIGURATION
  function automatic void configure();
    for (int group = 0; group < GROUPS; group++) begin
      regs_cfg[group] = '0;
      regs_cfg[group].ring_base = (ADDR_W - SLOT_SHIFT)'(64'(group + 1) << 24);
      regs_cfg[group].ring_log2 = (group == 0) ? 5'd9 : (group == 1) ? 5'd24 : (group == 2) ? 5'd10 : (group == 3 || group == 11) ? 5'd16 : 5'd12;
      regs_cfg[group].record_base = (ADDR_W - RECORD_SHIFT)'((48'hF00_0000_0000 + 48'(group) * 48'h100) >> 4);
      regs_cfg[group].seg_len = len_t'(SEG_LENS[group]);
      next_psn[group] = (group == 1) ? 24'hFF_FFF0 : (group == 0) ? 24'h00_01F0 : psn_t'(group * 100);
    end
  endfunction

  // JOB SOURCE
  function automatic read_job make_job();
    read_job made;
    group_t  group;
    psn_t    psn;
    bit      repair;
    int      tries;

    tries = 0;
    do begin
      group = group_t'($urandom_range(GROUPS - 1));
      tries++;
    end while (!active_groups[group] && tries < 64);
    if (!active_groups[group]) begin
      return null;
    end

    repair = recent_psns[group].size() != 0 && chance(repair_pct);
    psn = repair ? recent_psns[group][$urandom_range(recent_psns[group].size()-1)] :
        next_psn[group];
    if (page_open(group, page_of(group, psn))) begin
      return null;
    end
    if (!repair) begin
      next_psn[group]++;
    end

    return new_job(group, psn, repair, chance(30));
  endfunction

  read_job     presented;
  read_job     directed_jobs       [     $];
  bit          first_access = 1'b0;
  int unsigned close_request       [GROUPS];
  typedef struct {
    int              slot;
    longint unsigned at;
  } freed_t;
  freed_t freed[$];
  typedef struct {
    group_t          group;
    longint unsigned at;
    longint unsigned delay;
  } release_error_t;
  release_error_t release_errors_at[$];

  function automatic void present_job(read_job made);
    job_valid_next = 1'b1;
    job_next = '{
        group: made.group,
        psn: made.psn,
        repair: made.repair,
        last: made.last,
        epoch: made.epoch
    };
  endfunction

  // Jobs of a directed case go ahead of the random source
  function automatic read_job directed_job(group_t group, psn_t psn, bit repair);
    return new_job(group, psn, repair, 1'b0);
  endfunction

  function automatic read_job new_job(group_t group, psn_t psn, bit repair, bit last);
    read_job made;
    made = new();
    made.id = jobs_made++;
    made.group = group;
    made.psn = psn;
    made.repair = repair;
    made.last = last;
    made.generation = generation[group];
    made.epoch = epoch_t'(generation[group]);
    made.len = SEG_LENS[group];
    made.page = page_of(group, psn);
    made.bursts = (made.len + BURST_BYTES - 1) / BURST_BYTES;
    open_jobs[group].push_back(made);
    return made;
  endfunction

  // JOB DRIVER
  function automatic void drive_jobs();
    if (job_valid && job_ready) begin
      presented.accepted = 1'b1;
      presented.accept_order = accept_count++;
      accepted_count[presented.group]++;
      if (presented.repair) begin
        pending_busy.push_back(presented);
      end
      job_valid_next = 1'b0;
      presented = null;
    end
    if (presented == null && directed_jobs.size() != 0) begin
      presented = directed_jobs.pop_front();
      present_job(presented);
    end else if (presented == null && sched_on && chance(job_pct)) begin
      presented = make_job();
      if (presented != null) begin
        present_job(presented);
      end
    end
  endfunction

  // READ MONITOR
  function automatic void monitor_reads();
    if (arvalid && arready) begin
      read_job owner;
      group_t  group;
      group = group_t'(arid);
      owner = null;
      for (int index = 0; index < open_jobs[group].size(); index++) begin
        read_job candidate;
        candidate = open_jobs[group][index];
        if (owner == null && candidate.accepted && candidate.page == {araddr[ADDR_W-1:12], 12'h000}
            && candidate.issued < candidate.bursts) begin
          owner = candidate;
        end
      end
      check(owner != null, $sformatf("read of group %0d at %h matches no job", group, araddr));
      if (owner != null) begin
        int unsigned remaining;
        remaining = owner.len - owner.issued * BURST_BYTES;
        if (remaining > BURST_BYTES) begin
          remaining = BURST_BYTES;
        end
        check(araddr[11:0] == 12'(owner.issued * BURST_BYTES), $sformatf(
              "job %0d burst %0d read at %h", owner.id, owner.issued, araddr));
        check(int'(arlen) + 1 == (remaining + KEEP_W - 1) / KEEP_W, $sformatf(
              "job %0d burst %0d arlen %0d for %0d bytes", owner.id, owner.issued, arlen, remaining
              ));
        owner.issued++;
        burst_jobs[group].push_back(owner);
        burst_ar[group].push_back(cycle);
        ar_count[group]++;
      end
    end

    if (rvalid && rready) begin
      read_job owner;
      r_beats++;
      owner = burst_jobs[rid].size() != 0 ? burst_jobs[rid][0] : null;
      check(owner != null, $sformatf("read data for ID %0d with no burst", rid));
      if (owner != null) begin
        if (rresp[1] && !owner.error) begin
          owner.error = 1'b1;
          owner.error_cycle = cycle;
        end
        if (rresp[1] && !burst_failed[rid]) begin
          burst_failed[rid] = 1'b1;
          error_bursts++;
        end
        if (rlast) begin
          burst_failed[rid] = 1'b0;
          void'(burst_jobs[rid].pop_front());
          return_age[rid] = cycle - burst_ar[rid][0];
          closed_reads.push_back('{ar: burst_ar[rid].pop_front(), done: cycle});
          owner.returned++;
          rlast_count[rid]++;
        end
      end
    end
  endfunction

  // TRANSMIT BUFFER
  // A block address names the block's entry, the place in its list and the
  // beat, and the buffer maps it through the entry's list as the top does.
  function automatic tx_slot_t listed_slot(slot_list_t list, int unsigned word);
    return list[word/TX_SLOT_BEATS];
  endfunction

  function automatic int unsigned buffer_word(slot_list_t list, int unsigned word);
    return int'(listed_slot(list, word)) * TX_SLOT_BEATS + word % TX_SLOT_BEATS;
  endfunction

  function automatic void monitor_buffer();
    if (buf_wr_en) begin
      tx_slot_t    entry;
      int unsigned word;
      entry = buf_wr_addr[BLOCK_ADDR_W-1-:TX_SLOT_W];
      word  = int'(buf_wr_addr[BLOCK_BEAT_W-1:0]);
      check(!slot_held[listed_slot(entry_list[entry], word)], $sformatf(
            "buffer write to slot %0d of block %0d while the frame engine holds it",
            listed_slot(entry_list[entry], word),
            entry
            ));
      tx_buffer[buffer_word(entry_list[entry], word)] = buf_wr_data;
    end
  endfunction

  function automatic void check_payload(read_job owner, slot_list_t list, string when);
    int unsigned words;
    int unsigned bad;
    logic [WORD_W-1:0] first;
    words = (owner.len + KEEP_W - 1) / KEEP_W;
    first = owner.page[ADDR_W-1:4];
    bad   = 0;
    for (int unsigned word = 0; word < words; word++) begin
      if (tx_buffer[buffer_word(list, word)] !== u_mem.read_word(first + WORD_W'(word))) begin
        bad++;
      end
    end
    check(bad == 0, $sformatf(
          "job %0d (group %0d PSN %h) has %0d wrong words of %0d %s",
          owner.id,
          owner.group,
          owner.psn,
          bad,
          words,
          when
          ));
  endfunction

  // A group's segments leave in the order its jobs were taken. Jobs of an
  // earlier epoch are never sent and do not count.
  function automatic void check_job_order(read_job owner);
    foreach (open_jobs[owner.group][index]) begin
      read_job earlier;
      earlier = open_jobs[owner.group][index];
      if (earlier != owner && earlier.accepted && earlier.generation == owner.generation
          && earlier.accept_order < owner.accept_order) begin
        order_errors++;
        check(1'b0, $sformatf(
              "job %0d (group %0d PSN %h) sent ahead of job %0d (PSN %h) taken before it",
              owner.id,
              owner.group,
              owner.psn,
              earlier.id,
              earlier.psn
              ));
      end
    end
  endfunction

  // A segment takes one slot of 1 KiB for each started KiB of its length,
  // and one for a length of 0, any free ones (specification, "Budgets and
  // default timing")
  function automatic int unsigned block_slots(int unsigned len);
    return (len == 0) ? 1 : (len + TX_SLOT_BYTES - 1) / TX_SLOT_BYTES;
  endfunction

  function automatic void hold_block(slot_list_t list, int unsigned len, bit held_now);
    for (int place = 0; place < int'(block_slots(len)); place++) begin
      slot_held[list[place]] = held_now;
    end
  endfunction

  function automatic string list_text(slot_list_t list);
    return $sformatf("%0d, %0d, %0d, %0d", list[0], list[1], list[2], list[3]);
  endfunction

  function automatic bit list_distinct(slot_list_t list, int unsigned len);
    for (int place = 0; place < int'(block_slots(len)); place++) begin
      for (int other = 0; other < place; other++) begin
        if (list[place] == list[other]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit list_held(slot_list_t list, int unsigned len);
    for (int place = 0; place < int'(block_slots(len)); place++) begin
      if (slot_held[list[place]]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // FRAME ENGINE
  // Segments of keep_group stay held while keep_on is set, and so do
  // segments whose block starts at a slot of keep_slots.
  bit                    keep_on = 1'b0;
  group_t                keep_group;
  logic   [TX_SLOTS-1:0] keep_slots = '0;

  function automatic void frame_engine();
    free_valid_next = 1'b0;
    if (seg_valid && seg_ready) begin
      read_job owner;
      int      position;
      held_t   entry;
      owner = null;
      position = -1;
      for (int index = 0; index < open_jobs[seg.group].size(); index++) begin
        read_job candidate;
        candidate = open_jobs[seg.group][index];
        if (owner == null && candidate.accepted && candidate.psn == seg.psn && candidate.repair == seg.repair) begin
          owner = candidate;
          position = index;
        end
      end
      check(owner != null, $sformatf(
            "segment group %0d PSN %h matches no open job", seg.group, seg.psn));
      check(!list_held(entry_list[seg.slot], int'(seg.len)), $sformatf(
            "segment in block %0d whose slots are still held", seg.slot));
      check(entry_list[seg.slot][0] == seg.slot && list_distinct(entry_list[seg.slot], int'(seg.len)),
            $sformatf("segment of %0d bytes in block %0d listing slots %s", seg.len, seg.slot,
                      list_text(entry_list[seg.slot])));
      if (owner != null) begin
        check(owner.generation == generation[owner.group] && owner.epoch == epoch[owner.group],
              $sformatf(
              "job %0d of epoch %0d sent in epoch %0d", owner.id, owner.epoch, epoch[owner.group]));
        check(!owner.error, $sformatf("job %0d sent after a read error", owner.id));
        check(owner.issued == owner.bursts && owner.returned == owner.bursts, $sformatf(
              "job %0d sent with %0d of %0d bursts back", owner.id, owner.returned, owner.bursts));
        check(seg.len == len_t'(owner.len) && seg.last == owner.last, $sformatf(
              "job %0d segment length %0d last %0d", owner.id, seg.len, seg.last));
        check_payload(owner, entry_list[seg.slot], "when sent");
        check_job_order(owner);
        owner.delivered = 1'b1;
        owner.sent_slot = seg.slot;
        owner.sent_list = entry_list[seg.slot];
        delivered_count++;
        sent_jobs.push_back(owner);
        open_jobs[seg.group].delete(position);
        if (!owner.repair) begin
          recent_psns[owner.group].push_back(owner.psn);
          if (recent_psns[owner.group].size() > RECENT_PSNS) begin
            void'(recent_psns[owner.group].pop_front());
          end
        end
        entry.job = owner;
        entry.slot = seg.slot;
        entry.list = entry_list[seg.slot];
        entry.free_cycle = cycle + longint'($urandom_range(hold_max));
        held.push_back(entry);
        hold_block(entry.list, owner.len, 1'b1);
      end
    end
    seg_ready_next = chance(seg_ready_pct);

    for (int index = 0; index < held.size(); index++) begin
      if (held[index].free_cycle <= cycle && !(keep_on && held[index].job.group == keep_group)
          && !keep_slots[held[index].slot]) begin
        freed_t done_entry;
        check(entry_list[held[index].slot] == held[index].list, $sformatf(
              "block %0d lists slots %s when freed, %s when sent",
              held[index].slot,
              list_text(entry_list[held[index].slot]),
              list_text(held[index].list)
              ));
        check_payload(held[index].job, held[index].list, "when freed");
        free_valid_next = 1'b1;
        free_slot_next  = held[index].slot;
        hold_block(held[index].list, held[index].job.len, 1'b0);
        done_entry.slot = int'(held[index].slot);
        done_entry.at   = cycle;
        freed.push_back(done_entry);
        held.delete(index);
        break;
      end
    end
  endfunction

  // SCHEDULER FEEDBACK
  function automatic void monitor_events();
    if (done_valid) begin
      done_count[done_group]++;
      check(done_count[done_group] <= accepted_count[done_group], $sformatf(
            "group %0d has %0d jobs done of %0d taken",
            done_group,
            done_count[done_group],
            accepted_count[done_group]
            ));
    end

    // A record error surfaces two cycles after its response, one more for
    // each cycle in which a read error or an older record error pulses
    // instead. A read error surfaces
    // two cycles after the first failed beat of its job, while the job's epoch
    // is still current.
    if (error_valid) begin
      bit matched;
      matched = 1'b0;
      error_reports[error_group]++;
      foreach (release_errors_at[index]) begin
        if (!matched && release_errors_at[index].group == error_group
            && release_errors_at[index].at + 2 + release_errors_at[index].delay == cycle) begin
          release_errors_at.delete(index);
          matched = 1'b1;
        end
      end
      foreach (release_errors_at[index]) begin
        if (release_errors_at[index].at + 2 + release_errors_at[index].delay == cycle) begin
          release_errors_at[index].delay++;
        end
      end
      for (int index = 0; index < open_jobs[error_group].size(); index++) begin
        read_job candidate;
        candidate = open_jobs[error_group][index];
        if (!matched && candidate.error && !candidate.reported
            && candidate.generation == generation_seen[error_group]
            && candidate.error_cycle + STOP_BOUND_CYCLES == cycle) begin
          candidate.reported = 1'b1;
          matched = 1'b1;
        end
      end
      check(matched, $sformatf("error for group %0d matches no failed read or record", error_group
            ));
      if (error_stops_group) begin
        close_request[error_group]++;
      end
    end else if (stat[ST_AXI_ERROR]) begin
      foreach (release_errors_at[index]) begin
        if (release_errors_at[index].at + 2 + release_errors_at[index].delay == cycle) begin
          release_errors_at[index].delay++;
        end
      end
    end

    check(irq[IRQ_ERROR] == error_valid && !irq[IRQ_COMPLETION] && !irq[IRQ_CHILD_DROP], $sformatf(
          "interrupts %b with error %b", irq, error_valid));
    check((stat & ~(STATS'(1) << ST_AXI_ERROR)) == '0, "statistics pulse other than AXI_ERROR");
    if (stat[ST_AXI_ERROR]) begin
      axi_error_pulses++;
    end
  endfunction

  // READ COUNTS AND BUSY SLOTS
  function automatic void check_counts();
    int unsigned total;
    total = 0;
    for (int group = 0; group < GROUPS; group++) begin
      int unsigned expected;
      expected = ar_count[group] - rlast_count[group];
      total += expected;
      check(int'(inflight[group]) >= expected && int'(inflight[group]) <= expected + 4, $sformatf(
            "group %0d reports %0d reads in flight, bus shows %0d", group, inflight[group], expected
            ));
    end
    check(total <= READS_MAX, $sformatf("%0d reads in flight", total));

    foreach (pending_busy[index]) begin
      bit found;
      found = 1'b0;
      for (int slot = 0; slot < TX_SLOTS; slot++) begin
        if (repair_busy[slot].valid && repair_busy[slot].group == pending_busy[index].group
            && repair_busy[slot].psn == pending_busy[index].psn) begin
          found = 1'b1;
        end
      end
      check(found, $sformatf("repair job %0d not shown busy", pending_busy[index].id));
    end
    pending_busy.delete();

    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (repair_busy[slot].valid) begin
        bit found;
        found = 1'b0;
        for (int index = 0; index < open_jobs[repair_busy[slot].group].size(); index++) begin
          read_job candidate;
          candidate = open_jobs[repair_busy[slot].group][index];
          if (candidate.repair && candidate.accepted && candidate.psn == repair_busy[slot].psn) begin
            found = 1'b1;
          end
        end
        foreach (held[index]) begin
          if (held[index].slot == tx_slot_t'(slot) && held[index].job.repair
              && held[index].job.group == repair_busy[slot].group
              && held[index].job.psn == repair_busy[slot].psn) begin
            found = 1'b1;
          end
        end
        foreach (freed[index]) begin
          if (freed[index].slot == slot) begin
            found = 1'b1;
          end
        end
        check(found, $sformatf(
              "slot %0d shows repair %0d/%h that is not held",
              slot,
              repair_busy[slot].group,
              repair_busy[slot].psn
              ));
      end
    end

    // A free decided at one edge reaches the block at the next, which registers
    // it, and shows two edges after that
    while (freed.size() != 0 && freed[0].at + 3 <= cycle) begin
      check(!repair_busy[freed[0].slot].valid, $sformatf(
            "slot %0d still busy after its free", freed[0].slot));
      void'(freed.pop_front());
    end
  endfunction

  // RELEASE RECORDS
  function automatic void drive_releases();
    if (release_valid && release_ready) begin
      release_aw.push_back(release_request);
      release_w.push_back(release_request);
      release_valid_next = 1'b0;
    end
    if ((!release_valid || release_ready) && chance(release_pct)) begin
      group_t group;
      group = group_t'($urandom_range(GROUPS - 1));
      release_valid_next = 1'b1;
      release_request_next = '{group: group, psn: psn_t'($urandom)};
    end

    if (awvalid && awready) begin
      release_t expected;
      check(release_aw.size() != 0, "write address with no release request");
      if (release_aw.size() != 0) begin
        expected = release_aw.pop_front();
        check(awaddr == {regs_cfg[expected.group].record_base, 4'h0} && awlen == 0 && awid == 0,
              $sformatf(
              "release record of group %0d written at %h length %0d", expected.group, awaddr, awlen
              ));
      end
    end

    if (wvalid && wready) begin
      release_t expected;
      check(release_w.size() != 0, "write data with no release request");
      if (release_w.size() != 0) begin
        expected = release_w.pop_front();
        check(
            wdata == DATA_W'({8'(expected.group), 24'h0, 8'd3, expected.psn}) && wstrb == '1 && wlast,
            $sformatf("release record data %h strobes %h", wdata, wstrb));
        release_b.push_back(expected);
      end
    end

    if (bvalid && bready) begin
      release_t expected;
      check(release_b.size() != 0, "write response with no release record");
      if (release_b.size() != 0) begin
        expected = release_b.pop_front();
        releases_written++;
        if (bresp[1]) begin
          release_error_t failure;
          failure.group = expected.group;
          failure.at = cycle;
          release_errors_at.push_back(failure);
          release_error_count++;
        end
      end
    end
  endfunction

  // RELEASE QUEUE MODEL
  // Records wait in a queue of four until their write responses return. Its
  // ready follows its own count, so a record is refused at full even in the
  // cycle a response frees an entry, and taken in the next one. The model
  // holds only while no response fails.
  localparam int unsigned RELEASE_QUEUE = 4;

  bit          release_case_on = 1'b0;
  int unsigned release_queued;
  bit          release_pop_next;
  bit          release_idle_before;
  int unsigned release_full_pops;
  int unsigned release_full_refills;
  int unsigned release_empty_takes;
  int unsigned release_pairs;
  bit          release_taken_before;
  bit          release_popped_full;

  function automatic void clear_release_case();
    release_queued = 0;
    release_pop_next = 1'b0;
    release_idle_before = 1'b0;
    release_full_pops = 0;
    release_full_refills = 0;
    release_empty_takes = 0;
    release_pairs = 0;
    release_taken_before = 1'b0;
    release_popped_full = 1'b0;
  endfunction

  function automatic void monitor_release_queue();
    bit take;
    bit pop;
    if (!release_case_on) return;
    take = release_valid && release_ready;
    pop  = release_pop_next;
    check(!release_ready || release_queued < RELEASE_QUEUE, $sformatf(
          "release queue: ready with %0d records queued", release_queued));
    if (release_idle_before && release_queued < RELEASE_QUEUE) begin
      check(release_ready, $sformatf(
            "release queue: not ready with %0d records queued and both skids empty", release_queued
            ));
    end
    if (release_popped_full && take) begin
      release_full_refills++;
    end
    release_popped_full = release_queued == RELEASE_QUEUE && pop;
    if (release_queued == RELEASE_QUEUE && pop) begin
      release_full_pops++;
    end
    if (release_queued == 0 && take) begin
      release_empty_takes++;
    end
    if (take && release_taken_before) begin
      release_pairs++;
    end
    release_taken_before = take;
    release_idle_before = !awvalid && !wvalid && !take;
    release_queued = release_queued + int'(take) - int'(pop);
    release_pop_next = bvalid && bready;
  endfunction

  // EPOCHS
  function automatic void drive_epochs();
    for (int group = 0; group < GROUPS; group++) begin
      generation_seen[group] = generation[group];
      if (close_request[group] != 0) begin
        generation[group]++;
        epoch_next[group] = epoch_t'(generation[group]);
        close_request[group]--;
      end
    end
  endfunction

  // READ ERROR STOP OBSERVER
  bit              stop_case_on = 1'b0;
  longint unsigned stop_beat_cycle;
  longint unsigned stop_report_cycle;
  longint unsigned stop_last_burst_cycle;
  longint unsigned stop_done_cycle;
  int unsigned     stop_reports;
  int unsigned     stop_late_segments;
  int unsigned     stop_done_count;

  function automatic void clear_stop_case();
    stop_beat_cycle = 0;
    stop_report_cycle = 0;
    stop_last_burst_cycle = 0;
    stop_done_cycle = 0;
    stop_reports = 0;
    stop_late_segments = 0;
    stop_done_count = 0;
  endfunction

  // The frame transmitter is released at the error beat, so a segment of the
  // group that waits at the head would be taken at once if the stop missed it.
  function automatic void monitor_stop_case();
    if (!stop_case_on) return;
    if (rvalid && rready && rid == STOP_GROUP) begin
      if (rresp[1] && stop_beat_cycle == 0) begin
        stop_beat_cycle = cycle;
        seg_ready_pct   = 100;
      end
      if (rlast) begin
        stop_last_burst_cycle = cycle;
      end
    end
    if (error_valid && error_group == STOP_GROUP) begin
      stop_reports++;
      if (stop_report_cycle == 0) begin
        stop_report_cycle = cycle;
      end
    end
    if (seg_valid && seg_ready && seg.group == STOP_GROUP && stop_report_cycle != 0) begin
      stop_late_segments++;
    end
    if (done_valid && done_group == STOP_GROUP && stop_beat_cycle != 0) begin
      stop_done_count++;
      stop_done_cycle = cycle;
    end
  endfunction

  // SLOW GROUPS
  // Every read of a group in slow_groups is answered SLOW_READ_CYCLES after
  // its address, while the other IDs keep their own pace.
  logic [GROUPS-1:0] slow_groups = '0;

  function automatic void hold_slow_reads();
    for (int group = 0; group < GROUPS; group++) begin
      if (slow_groups[group]) begin
        u_mem.r_hold_until[group] = u_mem.cycle + SLOW_READ_CYCLES;
      end
    end
  endfunction

  function automatic void release_slow_reads();
    for (int group = 0; group < GROUPS; group++) begin
      if (slow_groups[group]) begin
        u_mem.r_hold_until[group] = '0;
        foreach (u_mem.read_queue[group][index]) begin
          u_mem.read_queue[group][index].ready_cycle = u_mem.cycle;
        end
      end
    end
    slow_groups = '0;
  endfunction

  // SCHEDULER'S ACTIVE GROUPS
  // A case names the groups that the scheduler reports active. In random
  // traffic a group of active_groups also turns active or idle now and then.
  logic [GROUPS-1:0] active_set = '0;
  int unsigned       active_flip_pct = 0;

  // Groups that the scheduler reports owed, set by a case
  logic [GROUPS-1:0] owed_set = '0;

  function automatic void drive_active();
    if (chance(active_flip_pct)) begin
      group_t group;
      group = group_t'($urandom_range(GROUPS - 1));
      active_set[group] = active_groups[group] && !active_set[group];
    end
    sched_active_next = active_set;
  endfunction

  // ORDER OBSERVER
  // Counts the cycles in which two complete slots of the order group wait
  // together, which is when retirement could swap them.
  bit          order_case_on = 1'b0;
  int unsigned order_pairs;

  function automatic void monitor_order_case();
    int unsigned complete;
    if (!order_case_on) return;
    complete = 0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (u_dut.g_source.u_read.slot_complete[slot]
          && u_dut.g_source.u_read.slot_job_q[slot].group == ORDER_GROUP) begin
        complete++;
      end
    end
    if (complete >= 2) begin
      order_pairs++;
    end
  endfunction

  // SLOW READS
  // The DUT's flag is set while a read is in flight 513 to 770 cycles past
  // its AR. The bench follows the flag and checks it against the AR and last
  // beat of every read. The tag is taken a cycle before the AR only while
  // ARs are taken at once, so a case turns the check on only then.
  // Each group's flag is set while the group has such a read in flight, and
  // from the last beat of a read that was slow until the last beat of one
  // that was not. It is checked once the bench's view has held for a few
  // cycles, because the flag trails the last beat.
  localparam int unsigned GROUP_SLOW_SETTLE = 4;

  bit                slow_watch_on = 1'b0;
  logic              reads_slow_seen = 1'b0;
  longint            slow_rise_age = -1;  // oldest read past its AR when the flag rose
  longint unsigned   return_age[GROUPS];  // AR to last beat of the group's last returned read
  int unsigned       slow_sure_run[GROUPS];  // cycles for which the group is surely slow
  int unsigned       fast_sure_run[GROUPS];  // cycles for which it surely is not

  function automatic logic reads_slow_now();
    return u_dut.g_source.u_read.reads_slow;
  endfunction

  function automatic logic [GROUPS-1:0] group_slow_now();
    return u_dut.g_source.u_read.u_tags.group_holds_old_q
        | u_dut.g_source.u_read.u_tags.group_last_slow_q;
  endfunction

  // Groups that may take the last block while a read is slow
  function automatic logic [GROUPS-1:0] group_block_now();
    return u_dut.g_source.u_read.group_block;
  endfunction

  function automatic void clear_slow_model();
    reads_slow_seen = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      return_age[group] = 0;
      slow_sure_run[group] = 0;
      fast_sure_run[group] = 0;
    end
  endfunction

  // Cycles since the AR of the oldest read whose tag was held a cycle ago,
  // counting a read whose last beat came up to two cycles ago, or -1
  function automatic longint oldest_read_age();
    longint age;
    age = -1;
    while (closed_reads.size() != 0 && closed_reads[0].done + 2 < cycle) begin
      void'(closed_reads.pop_front());
    end
    foreach (closed_reads[index]) begin
      if (longint'(cycle - 1 - closed_reads[index].ar) > age) begin
        age = longint'(cycle - 1 - closed_reads[index].ar);
      end
    end
    foreach (burst_ar[group]) begin
      if (burst_ar[group].size() != 0 && longint'(cycle - 1 - burst_ar[group][0]) > age) begin
        age = longint'(cycle - 1 - burst_ar[group][0]);
      end
    end
    return age;
  endfunction

  function automatic void monitor_slow();
    logic              slow;
    logic [GROUPS-1:0] group_slow;
    longint            age;
    slow = reads_slow_now();
    group_slow = group_slow_now();
    age  = oldest_read_age();
    if (slow_watch_on) begin
      if (slow) begin
        check(age >= longint'(SLOW_EARLIEST), $sformatf(
              "reads slow with the oldest read %0d cycles past its AR", age));
      end else begin
        check(age < longint'(SLOW_LATEST), $sformatf(
              "reads not slow with a read %0d cycles past its AR", age));
      end
    end
    if (slow && !reads_slow_seen) begin
      slow_rise_age = age;
    end
    reads_slow_seen = slow;

    for (int group = 0; group < GROUPS; group++) begin
      longint unsigned oldest;
      oldest = (burst_ar[group].size() != 0) ? cycle - burst_ar[group][0] : 0;
      if (oldest >= 64'(SLOW_LATEST) || return_age[group] >= 64'(SLOW_LATEST)) begin
        slow_sure_run[group]++;
      end else begin
        slow_sure_run[group] = 0;
      end
      if (oldest + 2 < 64'(SLOW_EARLIEST) && return_age[group] + 2 < 64'(SLOW_EARLIEST)) begin
        fast_sure_run[group]++;
      end else begin
        fast_sure_run[group] = 0;
      end
      if (slow_watch_on && slow_sure_run[group] >= GROUP_SLOW_SETTLE) begin
        check(group_slow[group], $sformatf(
              "group %0d not slow with a read %0d cycles past its AR, the last returned after %0d",
              group, oldest, return_age[group]));
      end
      if (slow_watch_on && fast_sure_run[group] >= GROUP_SLOW_SETTLE) begin
        check(!group_slow[group], $sformatf(
              "group %0d slow with its reads %0d cycles past their AR, the last returned after %0d",
              group, oldest, return_age[group]));
      end
    end
  endfunction

  // The age ticks run every 256 cycles while a group is active or a read is
  // in flight. A case that needs the reads of several groups to turn slow
  // together issues them early in one interval.
  task automatic wait_age_interval_start();
    int unsigned waited;
    waited = 0;
    while (u_dut.g_source.u_read.u_tags.age_tick_q != 8'd1 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(u_dut.g_source.u_read.u_tags.age_tick_q == 8'd1, "the age ticks do not run");
  endtask

  // TESTBENCH PROCESS
  always @(posedge clk) begin
    job_valid_next = job_valid;
    job_next = job;
    free_valid_next = free_valid;
    free_slot_next = free_slot;
    seg_ready_next = seg_ready;
    release_valid_next = release_valid;
    release_request_next = release_request;
    epoch_next = epoch;
    sched_active_next = sched_active;
    owed_next = owed_set;
    if (!rst_n) begin
      check(
          !job_ready && !release_ready && !arvalid && !awvalid && !wvalid && !rready && !bready
            && !seg_valid && !done_valid && !error_valid && !buf_wr_en,
          "port active in reset");
      seg_ready_next = 1'b0;
      free_valid_next = 1'b0;
      release_valid_next = 1'b0;
      job_valid_next = 1'b0;
      sched_active_next = '0;
      owed_next = '0;
      clear_slow_model();
      for (int group = 0; group < GROUPS; group++) begin
        epoch_next[group] = '0;
        generation[group] = 0;
        generation_seen[group] = 0;
        close_request[group] = 0;
      end

      // Offer a job and a record in reset, so they meet the first cycle after it
      if (first_access) begin
        if (presented == null) begin
          presented = make_job();
        end
        if (presented != null) begin
          present_job(presented);
        end
        release_valid_next   = 1'b1;
        release_request_next = '{group: group_t'(4), psn: 24'h12_3456};
      end
    end else begin
      first_access = 1'b0;
      check_counts();
      monitor_slow();
      monitor_reads();
      monitor_stop_case();
      monitor_order_case();
      hold_slow_reads();
      monitor_buffer();
      monitor_events();
      frame_engine();
      monitor_release_queue();
      drive_releases();
      drive_jobs();
      drive_epochs();
      drive_active();
    end

    job_valid <= job_valid_next;
    job <= job_next;
    free_valid <= free_valid_next;
    free_slot <= free_slot_next;
    seg_ready <= seg_ready_next;
    release_valid <= release_valid_next;
    release_request <= release_request_next;
    epoch <= epoch_next;
    sched_active <= sched_active_next;
    owed <= owed_next;
  end

  task automatic clear_scoreboard();
    for (int group = 0; group < GROUPS; group++) begin
      open_jobs[group].delete();
      burst_jobs[group].delete();
      burst_ar[group].delete();
      recent_psns[group].delete();
      accepted_count[group] = 0;
      done_count[group] = 0;
      ar_count[group] = 0;
      rlast_count[group] = 0;
    end
    closed_reads.delete();
    held.delete();
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      slot_held[slot] = 1'b0;
    end
    release_aw.delete();
    release_w.delete();
    release_b.delete();
    release_errors_at.delete();
    pending_busy.delete();
    freed.delete();
    error_bursts = 0;
    axi_error_pulses = 0;
    release_error_count = 0;
    for (int group = 0; group < GROUPS; group++) begin
      burst_failed[group] = 1'b0;
    end
    presented = null;
  endtask

  // DRAIN AND COMPLETENESS
  task automatic drain(string phase);
    int unsigned waited;
    bit          quiet;
    sched_on = 1'b0;
    release_pct = 0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      quiet = presented == null && !release_valid && held.size() == 0 && !seg_valid
          && u_mem.reads_open == 0 && u_mem.writes_open == 0 && release_b.size() == 0;
      for (int group = 0; group < GROUPS; group++) begin
        quiet &= done_count[group] == accepted_count[group];
      end
    end while (!quiet && waited < DRAIN_LIMIT);
    repeat (20) @(posedge clk);
    check(quiet, $sformatf("%s: no drain after %0d cycles", phase, waited));

    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < open_jobs[group].size(); index++) begin
        read_job left;
        left = open_jobs[group][index];
        check(!left.accepted || left.error || left.generation != generation[group], $sformatf(
              "%s: job %0d (group %0d PSN %h epoch %0d) never sent",
              phase,
              left.id,
              group,
              left.psn,
              left.epoch
              ));
        if (left.accepted) begin
          dropped_count++;
          if (left.repair) begin
            dropped_repairs++;
          end
        end
      end
      open_jobs[group].delete();
      check(inflight[group] == '0, $sformatf("%s: group %0d reads left in flight", phase, group));
    end
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      check(!repair_busy[slot].valid, $sformatf("%s: slot %0d still busy", phase, slot));
    end
    check(axi_error_pulses == error_bursts + release_error_count, $sformatf(
          "%s: %0d AXI_ERROR pulses for %0d failed bursts and %0d failed records",
          phase,
          axi_error_pulses,
          error_bursts,
          release_error_count
          ));
    check(release_errors_at.size() == 0, $sformatf(
          "%s: %0d record errors never reported", phase, release_errors_at.size()));
    check(u_mem.protocol_errors == 0, $sformatf(
          "%s: %0d AXI protocol errors", phase, u_mem.protocol_errors));
    axi_error_pulses = 0;
    error_bursts = 0;
    release_error_count = 0;
    $display("%0d: %s done, %0d sent, %0d dropped, %0d release records", cycle, phase,
             delivered_count, dropped_count, releases_written);
  endtask

  task automatic run_jobs(int unsigned count);
    int unsigned target;
    target   = jobs_made + count;
    sched_on = 1'b1;
    while (jobs_made < target) begin
      @(posedge clk);
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_scoreboard();
    first_access = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Waits until a group has retired the given count of jobs since the reset
  task automatic wait_done(group_t group, int unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (done_count[group] < count && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(done_count[group] >= count, $sformatf("%s: no retire after %0d cycles", what, waited));
  endtask

  function automatic bit repair_shown(group_t group);
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      if (repair_busy[slot].valid && repair_busy[slot].group == group) return 1'b1;
    end
    return 1'b0;
  endfunction

  // STALE SEGMENT AT THE QUEUE HEAD
  // The closed group fills three four-slot blocks with complete segments, the
  // last one a REPAIR, and the other group takes the last four slots, all
  // while the frame transmitter is held back.
  task automatic stale_segment_case();
    read_job     stale_jobs[$];
    read_job     other_job;
    read_job     fresh_jobs[$];
    read_job     expected  [$];
    psn_t        base;
    int unsigned sent_mark;
    int unsigned done_mark;
    int unsigned waited;

    seg_ready_pct = 0;
    hold_max = 0;
    repeat (4) @(posedge clk);
    check(!seg_ready, "stale segment: the frame transmitter is held back");
    sent_mark = sent_jobs.size();

    // Fill the ready queue
    base = next_psn[STALE_GROUP];
    next_psn[STALE_GROUP] = base + psn_t'(STALE_SEGMENTS);
    done_mark = done_count[STALE_GROUP];
    for (int index = 0; index < STALE_SEGMENTS; index++) begin
      if (index == STALE_SEGMENTS - 1) begin
        stale_jobs.push_back(directed_job(STALE_GROUP, base - 24'd8, 1'b1));
      end else begin
        stale_jobs.push_back(directed_job(STALE_GROUP, base + psn_t'(index), 1'b0));
      end
      directed_jobs.push_back(stale_jobs[index]);
    end
    wait_done(STALE_GROUP, done_mark + STALE_SEGMENTS, "stale segment");
    check(seg_valid && seg.group == STALE_GROUP && seg.psn == base, $sformatf(
          "stale segment: group %0d PSN %h waits at the head", STALE_GROUP, base));
    other_job = directed_job(OTHER_GROUP, next_psn[OTHER_GROUP], 1'b0);
    next_psn[OTHER_GROUP]++;
    directed_jobs.push_back(other_job);
    wait_done(OTHER_GROUP, done_count[OTHER_GROUP] + 1, "stale segment");
    repeat (4) @(posedge clk);
    check(presented == null && !job_ready, "stale segment: every slot holds a complete segment");
    check(inflight[STALE_GROUP] == '0, "stale segment: no read of the closed group in flight");
    check(repair_shown(STALE_GROUP), "stale segment: the waiting REPAIR shows busy");

    // Close the group
    close_request[STALE_GROUP]++;
    waited = 0;
    while (!(seg_valid && seg.group == OTHER_GROUP) && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    check(seg_valid && seg.group == OTHER_GROUP && seg.psn == other_job.psn, $sformatf(
          "stale segment: the other group reaches the head %0d cycles after the close", waited));
    repeat (2) @(posedge clk);
    check(!repair_shown(STALE_GROUP), "stale segment: the dropped REPAIR no longer shows busy");
    check(inflight[STALE_GROUP] == '0, "stale segment: the drop started no read");

    // Every dropped slot comes back once: with the other group's segment
    // still held, exactly the dropped slots take new jobs.
    base = next_psn[STALE_GROUP];
    next_psn[STALE_GROUP] = base + psn_t'(FOUR_SLOT_BLOCKS);
    done_mark = done_count[STALE_GROUP];
    for (int index = 0; index < FOUR_SLOT_BLOCKS; index++) begin
      fresh_jobs.push_back(directed_job(STALE_GROUP, base + psn_t'(index), 1'b0));
      directed_jobs.push_back(fresh_jobs[index]);
    end
    wait_done(STALE_GROUP, done_mark + STALE_SEGMENTS, "stale segment after the close");
    repeat (200) @(posedge clk);
    check(seg_valid && seg.group == OTHER_GROUP, "stale segment: the other group still waits");
    for (int index = 0; index < FOUR_SLOT_BLOCKS; index++) begin
      check(fresh_jobs[index].accepted == (index < STALE_SEGMENTS), $sformatf(
            "stale segment: new job %0d taken %0d with %0d slots freed",
            index,
            fresh_jobs[index].accepted,
            STALE_SEGMENTS
            ));
    end

    // Release the frame transmitter
    seg_ready_pct = 100;
    drain("stale segment");
    expected.push_back(other_job);
    foreach (fresh_jobs[index]) expected.push_back(fresh_jobs[index]);
    check(sent_jobs.size() == sent_mark + expected.size(), $sformatf(
          "stale segment: %0d segments sent, expected %0d",
          sent_jobs.size() - sent_mark,
          expected.size()
          ));
    for (int index = 0; index < expected.size(); index++) begin
      if (sent_mark + index < sent_jobs.size()) begin
        check(sent_jobs[sent_mark+index] == expected[index], $sformatf(
              "stale segment: segment %0d sent was group %0d PSN %h, expected group %0d PSN %h",
              index,
              sent_jobs[sent_mark+index].group,
              sent_jobs[sent_mark+index].psn,
              expected[index].group,
              expected[index].psn
              ));
      end
    end
    foreach (stale_jobs[index]) begin
      check(!stale_jobs[index].delivered, $sformatf(
            "stale segment: dropped job %0d was sent", stale_jobs[index].id));
    end
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  // READ ERROR STOP
  // The first burst of a 16-burst REPAIR fails while the job's other bursts
  // are held for hundreds of cycles. Two complete segments of the group wait
  // for the frame transmitter, which is held back until the error beat.
  task automatic read_error_stop_case();
    read_job         waiting         [$];
    read_job         fresh_jobs      [$];
    read_job         failing;
    psn_t            base;
    int unsigned     done_mark;
    int unsigned     taken;
    longint unsigned stop_wait_start;

    u_mem.latency_min = 4;
    u_mem.latency_max = 12;
    u_mem.ar_ready_pct = 100;
    u_mem.r_gap_pct = 0;
    seg_ready_pct = 0;
    hold_max = 0;
    repeat (4) @(posedge clk);

    // Segments waiting at the head
    base = next_psn[STOP_GROUP];
    next_psn[STOP_GROUP] = base + 24'd2;
    done_mark = done_count[STOP_GROUP];
    for (int index = 0; index < 2; index++) begin
      waiting.push_back(directed_job(STOP_GROUP, base + psn_t'(index), 1'b0));
      directed_jobs.push_back(waiting[index]);
    end
    wait_done(STOP_GROUP, done_mark + 2, "read error stop");
    check(seg_valid && seg.group == STOP_GROUP && seg.psn == base, $sformatf(
          "read error stop: group %0d PSN %h waits at the head", STOP_GROUP, base));

    // Failing job
    failing = directed_job(STOP_GROUP, base - 24'd1, 1'b1);
    check(failing.bursts == BURSTS_PER_SEG, $sformatf(
          "read error stop: the failing job has %0d bursts", failing.bursts));
    u_mem.r_fail_addr  = failing.page;
    u_mem.r_fail_hold  = STOP_HOLD_CYCLES;
    u_mem.r_fail_armed = 1'b1;
    clear_stop_case();
    stop_case_on = 1'b1;
    stop_wait_start = cycle;
    directed_jobs.push_back(failing);

    while (stop_report_cycle == 0 && stop_done_count == 0 && cycle < stop_wait_start + 64'(DRAIN_LIMIT)) begin
      @(posedge clk);
    end
    repeat (STOP_HOLD_CYCLES / 2) @(posedge clk);
    check(failing.returned < failing.issued, $sformatf(
          "read error stop: %0d of %0d bursts back half way through the hold",
          failing.returned,
          failing.issued
          ));
    check(repair_shown(STOP_GROUP) && inflight[STOP_GROUP] != '0,
          "read error stop: the failing job holds its slot and tags while its bursts are out");
    check(stop_done_count == 0, "read error stop: the failing job retired with bursts out");
    wait_done(STOP_GROUP, done_mark + 3, "read error stop");
    repeat (20) @(posedge clk);
    stop_case_on = 1'b0;

    check(stop_beat_cycle != 0 && stop_report_cycle != 0, $sformatf(
          "read error stop: error beat at %0d, report at %0d", stop_beat_cycle, stop_report_cycle));
    check(stop_report_cycle <= stop_beat_cycle + STOP_BOUND_CYCLES, $sformatf(
          "read error stop: the group stops %0d cycles after the error beat",
          stop_report_cycle - stop_beat_cycle
          ));
    check(stop_last_burst_cycle >= stop_beat_cycle + 64'(STOP_HOLD_CYCLES), $sformatf(
          "read error stop: the last burst returns %0d cycles after the error beat",
          stop_last_burst_cycle - stop_beat_cycle
          ));
    check(stop_reports == 1, $sformatf("read error stop: %0d error reports", stop_reports));
    check(stop_late_segments == 0, $sformatf(
          "read error stop: %0d segments handed on after the stop", stop_late_segments));
    check(stop_done_count == 1 && stop_done_cycle > stop_last_burst_cycle, $sformatf(
          "read error stop: %0d retirements, the last at %0d, last burst at %0d",
          stop_done_count,
          stop_done_cycle,
          stop_last_burst_cycle
          ));
    check(!waiting[1].delivered, "read error stop: the second waiting segment was sent");
    check(!repair_shown(STOP_GROUP) && inflight[STOP_GROUP] == '0,
          "read error stop: slot and tags free after the last burst");
    $display("read error stop: report %0d cycles after the error beat, last burst %0d cycles after",
             stop_report_cycle - stop_beat_cycle, stop_last_burst_cycle - stop_beat_cycle);
    drain("read error stop");

    // Every slot comes back once
    seg_ready_pct = 0;
    base = next_psn[STOP_GROUP];
    next_psn[STOP_GROUP] = base + psn_t'(FOUR_SLOT_BLOCKS + 1);
    done_mark = done_count[STOP_GROUP];
    for (int index = 0; index <= FOUR_SLOT_BLOCKS; index++) begin
      fresh_jobs.push_back(directed_job(STOP_GROUP, base + psn_t'(index), 1'b0));
      directed_jobs.push_back(fresh_jobs[index]);
    end
    wait_done(STOP_GROUP, done_mark + FOUR_SLOT_BLOCKS, "read error stop, slots back");
    repeat (200) @(posedge clk);
    taken = 0;
    foreach (fresh_jobs[index]) taken += int'(fresh_jobs[index].accepted);
    check(taken == FOUR_SLOT_BLOCKS, $sformatf(
          "read error stop: %0d jobs of four slots taken, expected %0d", taken, FOUR_SLOT_BLOCKS));
    seg_ready_pct = 100;
    drain("read error stop, slots back");

    memory_default();
  endtask

  // A group that holds reads takes another only below ceil(12 / n) for n
  // active groups
  function automatic int unsigned read_cap(int unsigned active_count);
    return (active_count <= 1) ? READS_CAP : (READS_CAP + active_count - 1) / active_count;
  endfunction

  // MEMORY SETTINGS
  // The random timing most cases run with
  task automatic memory_default();
    u_mem.latency_min = 2;
    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  // Host memory that answers within 20 cycles and never stalls a handshake
  task automatic memory_quick(int unsigned seg_pct, int unsigned hold);
    u_mem.latency_min = 2;
    u_mem.latency_max = 20;
    u_mem.ar_ready_pct = 100;
    u_mem.r_gap_pct = 0;
    seg_ready_pct = seg_pct;
    hold_max = hold;
    repeat (4) @(posedge clk);
  endtask

  // SLOW GROUP BESIDE A FAST ONE
  // The slow group's reads take SLOW_READ_CYCLES. As the scheduler parks it,
  // the bench offers at most SLOW_PARK_LIMIT of its jobs and fills the other
  // slots with the fast group. Both groups are active, so the slow group
  // holds up to half of READS_CAP tags and the fast group keeps sending.
  task automatic slow_group_case();
    longint unsigned start_cycle;
    int unsigned     sent_mark;
    int unsigned     slow_done_mark;
    int unsigned     slow_offered;
    int unsigned     slow_peak;
    int unsigned     fast_sent;
    int unsigned     fast_expected;

    seg_ready_pct = 100;
    hold_max = 4;
    slow_offered = 0;
    slow_peak = 0;
    sent_mark = sent_jobs.size();
    slow_done_mark = done_count[SLOW_GROUP];
    slow_groups = GROUPS'(1) << SLOW_GROUP;
    active_set = (GROUPS'(1) << SLOW_GROUP) | (GROUPS'(1) << FAST_GROUP);
    start_cycle = cycle;
    while (cycle < start_cycle + 64'(SLOW_WINDOW_CYCLES)) begin
      @(posedge clk);
      if (presented == null && directed_jobs.size() == 0) begin
        group_t group;
        group = (slow_offered < SLOW_PARK_LIMIT) ? SLOW_GROUP : FAST_GROUP;
        slow_offered += int'(group == SLOW_GROUP);
        directed_jobs.push_back(directed_job(group, next_psn[group], 1'b0));
        next_psn[group]++;
      end
      if (int'(inflight[SLOW_GROUP]) > slow_peak) begin
        slow_peak = int'(inflight[SLOW_GROUP]);
      end
    end

    fast_sent = 0;
    for (int index = sent_mark; index < sent_jobs.size(); index++) begin
      fast_sent += int'(sent_jobs[index].group == FAST_GROUP);
    end
    fast_expected = SLOW_WINDOW_CYCLES / FAST_SEGMENT_CYCLES;
    check(done_count[SLOW_GROUP] == slow_done_mark, "slow group: a slow job retired in the window");
    check(slow_peak == read_cap(2), $sformatf(
          "slow group: held at most %0d tags, expected %0d", slow_peak, read_cap(2)));
    check(fast_sent >= fast_expected, $sformatf(
          "slow group: the fast group sent %0d segments in %0d cycles, expected at least %0d",
          fast_sent,
          SLOW_WINDOW_CYCLES,
          fast_expected
          ));
    $display("slow group: %0d tags held by the slow group, %0d fast segments in %0d cycles",
             slow_peak, fast_sent, SLOW_WINDOW_CYCLES);

    release_slow_reads();
    active_set = '0;
    drain("slow group");
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  // ORDER OF A GROUP'S SEGMENTS
  // Short reads of one group beside zero-length jobs of another, which
  // complete at setup and, from a lower slot, can hold a complete slot back a
  // cycle while a younger slot of its group completes.
  task automatic ordered_retire_case();
    int unsigned order_mark;
    int unsigned order_jobs;
    u_mem.latency_min = 2;
    u_mem.latency_max = 100;
    u_mem.ar_ready_pct = 100;
    u_mem.r_gap_pct = 0;
    seg_ready_pct = 100;
    hold_max = 2;
    job_pct = 100;
    repair_pct = 0;
    release_pct = 0;
    active_groups = (GROUPS'(1) << ORDER_GROUP) | (GROUPS'(1) << EMPTY_GROUP);
    order_mark = order_errors;
    order_pairs = 0;
    order_case_on = 1'b1;
    order_jobs = 0;
    while (order_pairs < ORDER_PAIRS_MIN && order_jobs < ORDER_JOBS_MAX) begin
      run_jobs(ORDER_JOBS_STEP);
      order_jobs += ORDER_JOBS_STEP;
    end
    drain("ordered retire");
    order_case_on = 1'b0;
    check(order_pairs >= ORDER_PAIRS_MIN, $sformatf(
          "ordered retire: two complete slots of group %0d together in only %0d cycles",
          ORDER_GROUP,
          order_pairs
          ));
    $display(
        "ordered retire: %0d jobs, %0d cycles with two complete slots of a group, %0d out of order",
        order_jobs, order_pairs, order_errors - order_mark);
    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
    seg_ready_pct = 70;
    hold_max = 40;
    job_pct = 60;
    repair_pct = 15;
  endtask

  // Offers the jobs in order and waits until each is taken or the wait ends
  task automatic offer_all(read_job jobs[$], int unsigned limit, string what);
    int unsigned waited;
    foreach (jobs[index]) directed_jobs.push_back(jobs[index]);
    waited = 0;
    while ((presented != null || directed_jobs.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  function automatic int unsigned taken_count(read_job jobs[$]);
    int unsigned taken;
    taken = 0;
    foreach (jobs[index]) taken += int'(jobs[index].accepted);
    return taken;
  endfunction

  // SIXTEEN ONE-SLOT JOBS OF ONE GROUP
  // Every read is answered after 2 us. The buffer takes sixteen segments of
  // 256 bytes, and the group, active alone, keeps READS_CAP reads in flight.
  // A seventeenth job waits until a block is freed. Zero-length jobs also take
  // one slot each and read nothing.
  task automatic read_depth_case();
    read_job         jobs        [$];
    read_job         extra;
    int unsigned     peak;
    int unsigned     done_mark;
    int unsigned     sent_mark;
    longint unsigned start_cycle;

    u_mem.latency_min = DEPTH_LATENCY;
    u_mem.latency_max = DEPTH_LATENCY;
    u_mem.ar_ready_pct = 100;
    u_mem.r_gap_pct = 0;
    seg_ready_pct = 0;
    hold_max = 0;
    repeat (4) @(posedge clk);

    done_mark = done_count[FAST_GROUP];
    sent_mark = sent_jobs.size();
    for (int index = 0; index < TX_SLOTS; index++) begin
      jobs.push_back(directed_job(FAST_GROUP, next_psn[FAST_GROUP], 1'b0));
      next_psn[FAST_GROUP]++;
    end
    extra = directed_job(FAST_GROUP, next_psn[FAST_GROUP], 1'b0);
    next_psn[FAST_GROUP]++;
    jobs.push_back(extra);
    foreach (jobs[index]) directed_jobs.push_back(jobs[index]);
    peak = 0;
    start_cycle = cycle;
    while (done_count[FAST_GROUP] < done_mark + TX_SLOTS && cycle < start_cycle + 64'(DRAIN_LIMIT)) begin
      @(posedge clk);
      if (int'(inflight[FAST_GROUP]) > peak) peak = int'(inflight[FAST_GROUP]);
    end
    repeat (200) @(posedge clk);
    check(taken_count(jobs) == TX_SLOTS && !extra.accepted, $sformatf(
          "read depth: %0d of %0d one-slot jobs taken with the buffer held",
          taken_count(
              jobs
          ),
          jobs.size()
          ));
    check(peak == READS_CAP, $sformatf(
          "read depth: %0d reads of the group in flight, expected %0d", peak, READS_CAP));
    $display("read depth: %0d jobs taken, %0d reads of one group in flight", taken_count(jobs),
             peak);
    seg_ready_pct = 100;
    drain("read depth");
    check(extra.delivered && sent_jobs.size() == sent_mark + TX_SLOTS + 1, $sformatf(
          "read depth: %0d segments sent, the seventeenth %0d",
          sent_jobs.size() - sent_mark,
          extra.delivered
          ));

    // Zero-length jobs
    seg_ready_pct = 0;
    repeat (4) @(posedge clk);
    jobs = {};
    for (int index = 0; index <= TX_SLOTS; index++) begin
      jobs.push_back(directed_job(EMPTY_GROUP, next_psn[EMPTY_GROUP], 1'b0));
      next_psn[EMPTY_GROUP]++;
    end
    offer_all(jobs, WAIT_CYCLES, "zero-length jobs");
    check(taken_count(jobs) == TX_SLOTS && !jobs[TX_SLOTS].accepted, $sformatf(
          "zero-length jobs: %0d of %0d taken with the buffer held", taken_count(jobs), jobs.size()
          ));
    check(inflight[EMPTY_GROUP] == '0 && u_mem.reads_open == 0,
          "zero-length jobs: a read was issued");
    seg_ready_pct = 100;
    drain("zero-length jobs");

    memory_default();
  endtask

  // BLOCK PACKING
  // Thirteen one-slot jobs of two groups take the lowest slots in order. A
  // 4 KiB job then waits at the head with three slots free, and the one-slot
  // job behind it waits too. Once the first segment leaves, the 4 KiB job
  // takes its slot and the three at the top, and goes ahead of the job
  // behind it. Blocks of one and two slots then take the lowest free slots in
  // order, and a four-slot block passes over a slot that a kept segment holds.
  task automatic block_packing_case();
    read_job     small_jobs  [$];
    read_job     quad_job;
    read_job     behind_job;
    read_job     order       [$];
    read_job     first_one;
    read_job     first_pair;
    read_job     second_pair;
    read_job     second_one;
    read_job     kept_one;
    int unsigned waited;
    int unsigned held_cycles;
    int unsigned sent_mark;
    slot_list_t  quad_expected;

    memory_quick(0, 0);

    for (int index = 0; index < TX_SLOTS - 3; index++) begin
      group_t group;
      group = (index % 2 == 0) ? SMALL_GROUP : SMALL_OTHER_GROUP;
      small_jobs.push_back(directed_job(group, next_psn[group], 1'b0));
      next_psn[group]++;
    end
    offer_all(small_jobs, WAIT_CYCLES, "block packing");
    check(taken_count(small_jobs) == TX_SLOTS - 3, $sformatf(
          "block packing: %0d of %0d one-slot jobs taken", taken_count(small_jobs), TX_SLOTS - 3));

    quad_job = directed_job(QUAD_GROUP, next_psn[QUAD_GROUP], 1'b0);
    next_psn[QUAD_GROUP]++;
    behind_job = directed_job(SMALL_OTHER_GROUP, next_psn[SMALL_OTHER_GROUP], 1'b0);
    next_psn[SMALL_OTHER_GROUP]++;
    directed_jobs.push_back(quad_job);
    directed_jobs.push_back(behind_job);
    held_cycles = 0;
    repeat (300) begin
      @(posedge clk);
      if (job_valid && job.group == QUAD_GROUP && !job_ready) held_cycles++;
    end
    check(!quad_job.accepted && !behind_job.accepted && held_cycles >= 290, $sformatf(
          "block packing: 4 KiB job taken %0d, job behind it taken %0d, held %0d cycles",
          quad_job.accepted,
          behind_job.accepted,
          held_cycles
          ));

    sent_mark = sent_jobs.size();
    seg_ready_pct = 100;
    waited = 0;
    while (!behind_job.accepted && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(
        quad_job.accepted && behind_job.accepted && quad_job.accept_order < behind_job.accept_order,
        $sformatf(
        "block packing: 4 KiB job taken %0d (order %0d), job behind it %0d (order %0d)",
        quad_job.accepted,
        quad_job.accept_order,
        behind_job.accepted,
        behind_job.accept_order
        ));
    drain("block packing, 4 KiB job behind one-slot jobs");
    for (int index = 0; index < TX_SLOTS - 3; index++) begin
      check(small_jobs[index].delivered && small_jobs[index].sent_slot == tx_slot_t'(index),
            $sformatf(
            "block packing: one-slot job %0d sent from slot %0d", index, small_jobs[index].sent_slot
            ));
    end
    quad_expected = {4'd15, 4'd14, 4'd13, sent_jobs[sent_mark].sent_slot};
    check(quad_job.delivered && quad_job.sent_list == quad_expected, $sformatf(
          "block packing: 4 KiB job sent from slots %s, expected %s",
          list_text(quad_job.sent_list),
          list_text(quad_expected)
          ));

    // Blocks of one and two slots into an empty buffer, every segment held
    seg_ready_pct = 0;
    repeat (4) @(posedge clk);
    first_one = directed_job(SMALL_GROUP, next_psn[SMALL_GROUP], 1'b0);
    next_psn[SMALL_GROUP]++;
    first_pair = directed_job(PAIR_GROUP, next_psn[PAIR_GROUP], 1'b0);
    next_psn[PAIR_GROUP]++;
    second_pair = directed_job(PAIR_GROUP, next_psn[PAIR_GROUP], 1'b0);
    next_psn[PAIR_GROUP]++;
    second_one = directed_job(SMALL_OTHER_GROUP, next_psn[SMALL_OTHER_GROUP], 1'b0);
    next_psn[SMALL_OTHER_GROUP]++;
    order = {first_one, first_pair, second_pair, second_one};
    offer_all(order, WAIT_CYCLES, "block packing, two-slot blocks");
    check(taken_count(order) == order.size(), "block packing: two-slot and one-slot jobs not taken");
    seg_ready_pct = 100;
    drain("block packing, two-slot blocks");
    check(
        first_one.sent_slot == 4'd0 && first_pair.sent_slot == 4'd1
          && second_pair.sent_slot == 4'd3 && second_one.sent_slot == 4'd5
          && first_pair.sent_list[1] == 4'd2 && second_pair.sent_list[1] == 4'd4,
        $sformatf(
        "block packing: blocks at %0d, %0d (%s), %0d (%s), %0d, expected 0, 1 (1, 2), 3 (3, 4), 5",
        first_one.sent_slot,
        first_pair.sent_slot,
        list_text(first_pair.sent_list),
        second_pair.sent_slot,
        list_text(second_pair.sent_list),
        second_one.sent_slot
        ));

    // A one-slot segment stays in slot 1 while the segment in slot 0 leaves.
    // A four-slot block then takes slots 0, 2, 3 and 4, and the next
    // one-slot job takes slot 5.
    seg_ready_pct = 100;
    keep_group = SMALL_OTHER_GROUP;
    keep_on = 1'b1;
    first_one = directed_job(SMALL_GROUP, next_psn[SMALL_GROUP], 1'b0);
    next_psn[SMALL_GROUP]++;
    kept_one = directed_job(SMALL_OTHER_GROUP, next_psn[SMALL_OTHER_GROUP], 1'b0);
    next_psn[SMALL_OTHER_GROUP]++;
    order = {first_one, kept_one};
    offer_all(order, WAIT_CYCLES, "block packing, kept slot");
    waited = 0;
    while (!(first_one.delivered && kept_one.delivered && held.size() == 1) && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    quad_job = directed_job(QUAD_GROUP, next_psn[QUAD_GROUP], 1'b0);
    next_psn[QUAD_GROUP]++;
    second_one = directed_job(SMALL_GROUP, next_psn[SMALL_GROUP], 1'b0);
    next_psn[SMALL_GROUP]++;
    order = {quad_job, second_one};
    seg_ready_pct = 0;
    offer_all(order, WAIT_CYCLES, "block packing, kept slot");
    keep_on = 1'b0;
    seg_ready_pct = 100;
    drain("block packing, kept slot");
    check(
        first_one.sent_slot == 4'd0 && kept_one.sent_slot == 4'd1
          && quad_job.sent_list == {4'd4, 4'd3, 4'd2, 4'd0} && second_one.sent_slot == 4'd5,
        $sformatf(
        "block packing: one-slot blocks at %0d and %0d, four slots %s, then %0d, expected 0, 1, (0, 2, 3, 4), 5",
        first_one.sent_slot,
        kept_one.sent_slot,
        list_text(quad_job.sent_list),
        second_one.sent_slot
        ));
    $display("block packing: 4 KiB job held %0d cycles behind one-slot jobs, then sent from slots %s",
             held_cycles, list_text(quad_job.sent_list));

    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  function automatic bit slots_are(logic [TX_SLOTS-1:0] used);
    return u_dut.g_source.u_read.slot_used == used;
  endfunction

  function automatic int unsigned slots_used();
    return $countones(u_dut.g_source.u_read.slot_used);
  endfunction

  // ROOM RULE
  // Open slots are free or held by taken jobs whose reads have all returned
  // and whose segments are not sent yet. A group with a job waiting on host
  // data needs its block, four slots and the block of every active group
  // that has none. A group with none needs its block and four slots, or only
  // its block while it may take the last block. While another
  // group holds the claim, it needs its block and the claimant's block and
  // reserve if that is more.
  function automatic int unsigned group_block(int unsigned group);
    return block_slots(SEG_LENS[group]);
  endfunction

  function automatic logic [GROUPS-1:0] groups_waiting();
    logic [GROUPS-1:0] waiting;
    waiting = '0;
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < open_jobs[group].size(); index++) begin
        read_job taken;
        taken = open_jobs[group][index];
        if (taken.accepted && taken.returned < taken.bursts) waiting[group] = 1'b1;
      end
    end
    return waiting;
  endfunction

  function automatic int unsigned open_slots();
    int unsigned open;
    open = TX_SLOTS - slots_used();
    for (int group = 0; group < GROUPS; group++) begin
      for (int index = 0; index < open_jobs[group].size(); index++) begin
        read_job taken;
        taken = open_jobs[group][index];
        if (taken.accepted && taken.returned == taken.bursts && !taken.delivered) begin
          open += group_block(group);
        end
      end
    end
    return open;
  endfunction

  function automatic int unsigned idle_reserve(int unsigned group, logic [GROUPS-1:0] exempt);
    return exempt[group] ? 0 : BLOCK_SLOTS;
  endfunction

  function automatic logic [GROUPS-1:0] room_rule(int unsigned open, logic [GROUPS-1:0] waiting,
                                                  logic [GROUPS-1:0] active,
                                                  logic [GROUPS-1:0] exempt, int claimant);
    logic [GROUPS-1:0] rule;
    int unsigned       reserve;
    int unsigned       claim_need;
    int unsigned       need;
    reserve = BLOCK_SLOTS;
    for (int group = 0; group < GROUPS; group++) begin
      if (active[group] && !waiting[group]) reserve += group_block(group);
    end
    claim_need = (claimant < 0) ? 0
        : group_block(claimant) + idle_reserve(claimant, exempt);
    for (int group = 0; group < GROUPS; group++) begin
      need = idle_reserve(group, exempt);
      if (claimant >= 0 && claimant != group && claim_need > need) need = claim_need;
      if (waiting[group]) need = reserve;
      rule[group] = open >= group_block(group) + need;
    end
    return rule;
  endfunction

  // The claim of the DUT, or -1
  function automatic int claim_now();
    return u_dut.g_source.u_read.u_alloc.claim_valid_q
        ? int'(u_dut.g_source.u_read.u_alloc.claim_group_q) : -1;
  endfunction

  // Checks the claim and the room bits against the case's expectation, and
  // that against the rule for the present slots, jobs, active groups, claim
  // and slow flags
  function automatic void check_room(string what, logic [GROUPS-1:0] expected, int claimant = -1);
    logic [GROUPS-1:0] rule;
    check(claim_now() == claimant, $sformatf(
          "%s: claim by group %0d, expected %0d", what, claim_now(), claimant));
    rule = room_rule(open_slots(), groups_waiting(), sched_active, group_block_now(), claimant);
    check(rule == expected, $sformatf(
          "%s: the case expects room %b, the rule gives %b with %0d slots open, reads slow %0d",
          what, expected, rule, open_slots(), reads_slow_seen));
    check(room == rule, $sformatf(
          "%s: room %b with %0d slots open, reads slow %0d, expected %b",
          what, room, open_slots(), reads_slow_seen, rule));
  endfunction

  // Waits until the slow flag is set, at most SLOW_LATEST cycles past the
  // oldest AR with margin, and a few cycles more for the room bits
  task automatic wait_reads_slow(string what);
    int unsigned waited;
    waited = 0;
    while (!reads_slow_seen && waited < 2 * SLOW_LATEST) begin
      @(posedge clk);
      waited++;
    end
    check(reads_slow_seen, $sformatf("%s: reads not slow after %0d cycles", what, waited));
    $display("%s: reads slow %0d cycles after the oldest AR in flight", what, slow_rise_age);
    repeat (4) @(posedge clk);
  endtask

  // Offers jobs of one group, one at a time, while its room bit is set, as
  // the scheduler would. A job that is not taken ends the offers.
  task automatic offer_while_room(group_t group, int unsigned limit, ref read_job jobs[$]);
    read_job order[$];
    while (room[group] && jobs.size() < limit) begin
      jobs.push_back(directed_job(group, next_psn[group], 1'b0));
      next_psn[group]++;
      order = {jobs[jobs.size()-1]};
      offer_all(order, WAIT_CYCLES, "offer while room");
      if (!jobs[jobs.size()-1].accepted) break;
      repeat (4) @(posedge clk);
    end
  endtask

  // FOUR SLOTS AMONG SCATTERED SLOW SLOTS
  // Sixteen one-slot jobs fill the buffer in order, and every segment but
  // those of slots 0, 4, 8 and 12 stays held once sent. Four one-slot jobs
  // whose reads take SLOW_READ_CYCLES then take those four slots, so every
  // run of four slots holds a job that waits on host memory. Once the other
  // segments are freed, a 4 KiB job must be taken at once into the twelve
  // free slots. The scheduler's room for each group then counts the slots
  // that are free or held by jobs whose reads have all returned.
  task automatic scatter_case();
    localparam logic [GROUPS-1:0] ALL_BUT_SLOW = ~(GROUPS'(1) << SCATTER_GROUP);
    localparam logic [TX_SLOTS-1:0] SCATTERED = 16'h1111;
    read_job         fill_jobs[$];
    read_job         slow_jobs[$];
    read_job         more_jobs[$];
    read_job         quad_job;
    read_job         fast_job;
    read_job         order    [$];
    int unsigned     done_mark;
    int unsigned     slow_done_mark;
    int unsigned     slow_read_mark;
    int unsigned     waited;
    longint unsigned offered_cycle;
    longint unsigned take_cycles;

    memory_quick(0, 4);
    slow_watch_on = 1'b1;

    // Fill the buffer
    done_mark = done_count[FAST_GROUP];
    for (int index = 0; index < TX_SLOTS; index++) begin
      fill_jobs.push_back(directed_job(FAST_GROUP, next_psn[FAST_GROUP], 1'b0));
      next_psn[FAST_GROUP]++;
    end
    offer_all(fill_jobs, WAIT_CYCLES, "scatter");
    wait_done(FAST_GROUP, done_mark + TX_SLOTS, "scatter, fill");
    keep_slots = ~SCATTERED;
    seg_ready_pct = 100;
    waited = 0;
    while (!(sent_count(fill_jobs) == TX_SLOTS && held.size() == TX_SLOTS - 4) && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    for (int index = 0; index < TX_SLOTS; index++) begin
      check(fill_jobs[index].delivered && fill_jobs[index].sent_slot == tx_slot_t'(index), $sformatf(
            "scatter: fill job %0d sent from slot %0d", index, fill_jobs[index].sent_slot));
    end
    check(slots_are(~SCATTERED), "scatter: slots 0, 4, 8 and 12 free, the others held");

    // Slow jobs into the scattered slots
    slow_groups = GROUPS'(1) << SCATTER_GROUP;
    slow_done_mark = done_count[SCATTER_GROUP];
    slow_read_mark = ar_count[SCATTER_GROUP];
    for (int index = 0; index < 4; index++) begin
      slow_jobs.push_back(directed_job(SCATTER_GROUP, next_psn[SCATTER_GROUP], 1'b0));
      next_psn[SCATTER_GROUP]++;
    end
    offer_all(slow_jobs, WAIT_CYCLES, "scatter, slow jobs");
    waited = 0;
    while (ar_count[SCATTER_GROUP] < slow_read_mark + 4 && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(taken_count(slow_jobs) == 4 && ar_count[SCATTER_GROUP] == slow_read_mark + 4, $sformatf(
          "scatter: %0d slow jobs taken, %0d reads issued",
          taken_count(slow_jobs),
          ar_count[SCATTER_GROUP] - slow_read_mark
          ));
    check(slots_are('1), "scatter: the slow jobs take the scattered slots");

    // Free the other slots
    keep_slots = '0;
    waited = 0;
    while (held.size() != 0 && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    check(slots_are(SCATTERED), "scatter: only the slow jobs' slots in use");
    check(!reads_slow_seen, "scatter: reads slow with twelve slots free");
    check_room("scatter, twelve slots free", '1);

    // A 4 KiB job among the slow slots
    quad_job = directed_job(QUAD_GROUP, next_psn[QUAD_GROUP], 1'b0);
    next_psn[QUAD_GROUP]++;
    directed_jobs.push_back(quad_job);
    offered_cycle = cycle;
    while (!quad_job.accepted && cycle < offered_cycle + SCATTER_TAKE_CYCLES) begin
      @(posedge clk);
    end
    take_cycles = cycle - offered_cycle;
    check(quad_job.accepted, $sformatf(
          "scatter: 4 KiB job not taken within %0d cycles with twelve slots free around slow jobs",
          SCATTER_TAKE_CYCLES));
    waited = 0;
    while (!quad_job.delivered && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(quad_job.delivered && quad_job.sent_list == {4'd5, 4'd3, 4'd2, 4'd1}, $sformatf(
          "scatter: 4 KiB job sent %0d from slots %s, expected 1, 2, 3, 5",
          quad_job.delivered,
          list_text(quad_job.sent_list)
          ));
    check(done_count[SCATTER_GROUP] == slow_done_mark, "scatter: a slow job retired");
    $display("scatter: 4 KiB job taken %0d cycles after its offer, sent from slots %s", take_cycles,
             list_text(quad_job.sent_list));

    // Room beside jobs that wait on host memory. Slow jobs are offered while
    // their group has room, which ends with four slots free. Once the reads
    // are slow, a 4 KiB segment of a group that was not active fits there. A
    // fast one-slot job then takes one of the four, and its complete segment
    // counts as room for the 4 KiB one, as do the slow segments once their
    // reads return.
    waited = 0;
    while (held.size() != 0 && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    seg_ready_pct = 0;
    repeat (8) @(posedge clk);
    offer_while_room(SCATTER_GROUP, TX_SLOTS, more_jobs);
    repeat (8) @(posedge clk);
    check(more_jobs.size() == 8 && taken_count(more_jobs) == 8, $sformatf(
          "scatter: %0d slow jobs offered while the group had room, %0d taken, expected 8",
          more_jobs.size(),
          taken_count(more_jobs)
          ));
    wait_reads_slow("scatter");
    check(slots_used() == TX_SLOTS - 4, $sformatf(
          "scatter: %0d slots in use, expected 12", slots_used()));
    check_room("scatter, four slots free, twelve waiting on host memory and the reads slow",
               ALL_BUT_SLOW);
    fast_job = directed_job(FAST_GROUP, next_psn[FAST_GROUP], 1'b0);
    next_psn[FAST_GROUP]++;
    order = {fast_job};
    done_mark = done_count[FAST_GROUP];
    offer_all(order, WAIT_CYCLES, "scatter, fast job");
    wait_done(FAST_GROUP, done_mark + 1, "scatter, fast job");
    repeat (8) @(posedge clk);
    check(slots_used() == TX_SLOTS - 3, $sformatf(
          "scatter: %0d slots in use, expected 13", slots_used()));
    check_room("scatter, three slots free, one complete segment and twelve waiting", ALL_BUT_SLOW);

    // Every slow read is slow when it returns, so the group stays slow
    while (burst_ar[SCATTER_GROUP].size() != 0
           && cycle < burst_ar[SCATTER_GROUP][$] + 64'(SLOW_LATEST) + 8) begin
      @(posedge clk);
    end
    release_slow_reads();
    wait_done(SCATTER_GROUP, slow_done_mark + 12, "scatter, room");
    waited = 0;
    while (reads_slow_seen && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    check(!reads_slow_seen, "scatter: reads still slow after the slow reads returned");
    check_room("scatter, three slots free and thirteen complete segments", '1);
    check(group_slow_now() == (GROUPS'(1) << SCATTER_GROUP), $sformatf(
          "scatter: slow groups %b after the slow reads returned, expected group %0d",
          group_slow_now(), SCATTER_GROUP));
    seg_ready_pct = 100;
    drain("scatter");

    // A read that is not slow ends the group's slow flag
    fast_job = directed_job(SCATTER_GROUP, next_psn[SCATTER_GROUP], 1'b0);
    next_psn[SCATTER_GROUP]++;
    order = {fast_job};
    offer_all(order, WAIT_CYCLES, "scatter, fast read");
    wait_done(SCATTER_GROUP, slow_done_mark + 13, "scatter, fast read");
    repeat (8) @(posedge clk);
    check(group_slow_now() == '0, $sformatf(
          "scatter: slow groups %b after a fast read of group %0d", group_slow_now(), SCATTER_GROUP));
    drain("scatter, fast read");
    slow_watch_on = 1'b0;

    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  // Waits until every job of the list has been sent, or WAIT_CYCLES
  task automatic wait_all_sent(read_job jobs[$]);
    int unsigned waited;
    waited = 0;
    while (sent_count(jobs) < jobs.size() && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
  endtask

  function automatic int unsigned sent_count(read_job jobs[$]);
    int unsigned sent;
    sent = 0;
    foreach (jobs[index]) sent += int'(jobs[index].delivered);
    return sent;
  endfunction

  // TAGS FOR A FIFTH GROUP BESIDE FOUR SLOW ONES
  // Four groups whose reads take SLOW_READ_CYCLES and a fast group are
  // active. The first slow group offers a 4 KiB job alone and takes READS_CAP
  // reads, because the active groups without a job to issue hold back no
  // read. The other three then offer a job each and take one read each,
  // which leaves one. The fast group then offers one-slot jobs and reads
  // through that one. Every slow read is issued early in one interval of the
  // age ticks, so the four groups turn slow together and never take the
  // reads that the reserve keeps. Afterwards the first slow group, active
  // alone, holds READS_CAP reads, and the fast group reads beside it once
  // active.
  task automatic share_case();
    localparam int unsigned SLOW_COUNT = 4;
    logic        [GROUPS-1:0] slow_mask;
    read_job                  slow_jobs   [$];
    read_job                  fast_jobs   [$];
    int unsigned              slow_peak   [SLOW_COUNT];
    int unsigned              fast_offered;
    int unsigned              slow_done_mark;
    int unsigned              slow_done;
    longint unsigned          start_cycle;
    longint unsigned          fast_cycles;

    memory_quick(100, 4);

    slow_mask = '0;
    foreach (SHARE_SLOW_GROUPS[index]) slow_mask[SHARE_SLOW_GROUPS[index]] = 1'b1;
    slow_groups = slow_mask;
    active_set = slow_mask | (GROUPS'(1) << SHARE_FAST_GROUP);
    slow_done_mark = 0;
    foreach (SHARE_SLOW_GROUPS[index]) begin
      slow_done_mark += done_count[SHARE_SLOW_GROUPS[index]];
      slow_peak[index] = 0;
    end
    wait_age_interval_start();

    // The slow jobs, the first one alone
    for (int index = 0; index < SLOW_COUNT; index++) begin
      group_t group;
      group = group_t'(SHARE_SLOW_GROUPS[index]);
      slow_jobs.push_back(directed_job(group, next_psn[group], 1'b0));
      next_psn[group]++;
      directed_jobs.push_back(slow_jobs[index]);
      repeat ((index == 0) ? 40 : 10) begin
        @(posedge clk);
        foreach (SHARE_SLOW_GROUPS[slow]) begin
          if (int'(inflight[SHARE_SLOW_GROUPS[slow]]) > slow_peak[slow]) begin
            slow_peak[slow] = int'(inflight[SHARE_SLOW_GROUPS[slow]]);
          end
        end
      end
      if (index == 0) begin
        check(int'(inflight[group]) == READS_MAX - READS_RESERVE - SLOW_COUNT, $sformatf(
              "share: group %0d holds %0d reads beside %0d active groups with room, expected %0d",
              group, inflight[group], SLOW_COUNT, READS_MAX - READS_RESERVE - SLOW_COUNT));
      end
    end
    check(taken_count(slow_jobs) == SLOW_COUNT, $sformatf(
          "share: %0d of %0d slow jobs taken", taken_count(slow_jobs), SLOW_COUNT));

    // The fast group's jobs
    fast_offered = 0;
    start_cycle = cycle;
    while (sent_count(fast_jobs) < SHARE_FAST_JOBS && cycle < start_cycle + 64'(SHARE_WINDOW_CYCLES)) begin
      @(posedge clk);
      if (presented == null && directed_jobs.size() == 0 && fast_offered < SHARE_FAST_JOBS) begin
        fast_jobs.push_back(directed_job(SHARE_FAST_GROUP, next_psn[SHARE_FAST_GROUP], 1'b0));
        next_psn[SHARE_FAST_GROUP]++;
        directed_jobs.push_back(fast_jobs[fast_offered]);
        fast_offered++;
      end
      foreach (SHARE_SLOW_GROUPS[slow]) begin
        if (int'(inflight[SHARE_SLOW_GROUPS[slow]]) > slow_peak[slow]) begin
          slow_peak[slow] = int'(inflight[SHARE_SLOW_GROUPS[slow]]);
        end
      end
    end
    fast_cycles = cycle - start_cycle;
    check(sent_count(fast_jobs) == SHARE_FAST_JOBS, $sformatf(
          "share: the fifth group sent %0d of %0d segments in %0d cycles beside four slow groups",
          sent_count(fast_jobs),
          SHARE_FAST_JOBS,
          fast_cycles
          ));
    // The first slow group holds every read but the reserve and one for each
    // active group with room, and each later slow group holds at least one.
    // The checker holds every take to the share rule.
    foreach (SHARE_SLOW_GROUPS[slow]) begin
      check((slow == 0) ? slow_peak[slow] == READS_MAX - READS_RESERVE - SLOW_COUNT
                        : slow_peak[slow] >= 1, $sformatf(
            "share: slow group %0d held %0d reads", SHARE_SLOW_GROUPS[slow], slow_peak[slow]));
    end
    wait_reads_slow("share");
    check(group_slow_now() == slow_mask, $sformatf(
          "share: slow groups %b once the reads are slow, expected %b", group_slow_now(), slow_mask));

    // Once the slow groups are slow, the fast group goes on reading and they
    // take no more reads
    foreach (SHARE_SLOW_GROUPS[slow]) slow_peak[slow] = int'(inflight[SHARE_SLOW_GROUPS[slow]]);
    fast_jobs = {};
    for (int index = 0; index < 8; index++) begin
      fast_jobs.push_back(directed_job(SHARE_FAST_GROUP, next_psn[SHARE_FAST_GROUP], 1'b0));
      next_psn[SHARE_FAST_GROUP]++;
    end
    offer_all(fast_jobs, WAIT_CYCLES, "share, reads slow");
    wait_all_sent(fast_jobs);
    check(sent_count(fast_jobs) == fast_jobs.size(), $sformatf(
          "share: %0d of %0d fast segments sent once the reads are slow",
          sent_count(fast_jobs), fast_jobs.size()));
    foreach (SHARE_SLOW_GROUPS[slow]) begin
      check(int'(inflight[SHARE_SLOW_GROUPS[slow]]) == slow_peak[slow], $sformatf(
            "share: slow group %0d holds %0d reads once slow, %0d before",
            SHARE_SLOW_GROUPS[slow], inflight[SHARE_SLOW_GROUPS[slow]], slow_peak[slow]));
    end
    slow_done = 0;
    foreach (SHARE_SLOW_GROUPS[index]) slow_done += done_count[SHARE_SLOW_GROUPS[index]];
    check(slow_done == slow_done_mark, "share: a slow job retired");
    $display("share: slow groups held %0d, %0d, %0d and %0d reads, the fifth group sent %0d segments in %0d cycles",
             slow_peak[0], slow_peak[1], slow_peak[2], slow_peak[3], sent_count(fast_jobs), fast_cycles);
    release_slow_reads();
    active_set = '0;
    drain("share, five groups");

    // One slow group alone, then the fast group beside it
    slow_groups = GROUPS'(1) << SHARE_SLOW_GROUPS[0];
    active_set = slow_groups;
    slow_jobs = {};
    slow_jobs.push_back(directed_job(group_t'(SHARE_SLOW_GROUPS[0]), next_psn[SHARE_SLOW_GROUPS[0]],
                                     1'b0));
    next_psn[SHARE_SLOW_GROUPS[0]]++;
    directed_jobs.push_back(slow_jobs[0]);
    repeat (300) @(posedge clk);
    check(int'(inflight[SHARE_SLOW_GROUPS[0]]) == READS_CAP, $sformatf(
          "share: a slow group active alone holds %0d reads, expected %0d",
          inflight[SHARE_SLOW_GROUPS[0]],
          READS_CAP
          ));
    active_set[SHARE_FAST_GROUP] = 1'b1;
    fast_jobs = {};
    for (int index = 0; index < 4; index++) begin
      fast_jobs.push_back(directed_job(SHARE_FAST_GROUP, next_psn[SHARE_FAST_GROUP], 1'b0));
      next_psn[SHARE_FAST_GROUP]++;
    end
    offer_all(fast_jobs, WAIT_CYCLES, "share, beside one slow group");
    wait_all_sent(fast_jobs);
    check(sent_count(fast_jobs) == fast_jobs.size()
              && int'(inflight[SHARE_SLOW_GROUPS[0]]) == READS_CAP, $sformatf(
          "share: %0d of %0d fast segments sent beside %0d slow reads",
          sent_count(fast_jobs),
          fast_jobs.size(),
          inflight[SHARE_SLOW_GROUPS[0]]
          ));
    release_slow_reads();
    active_set = '0;
    drain("share, beside one slow group");

    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  // GROUPS THAT TURN ACTIVE ONCE THE READS ARE SLOW
  // Two slow groups and groups 6 and 9 are active. Group 6 turns idle before
  // the slow reads are issued, as a group does that has sent all it had, and
  // group 9 stays active with no job. The slow groups take jobs while their
  // room bits allow, early in one interval of the age ticks, so that their
  // reads turn slow together. Group 3 takes two 4 KiB jobs, because a third
  // would leave fewer than four slots beyond the blocks of groups 9 and 10,
  // and group 10 then takes three one-slot jobs, which leaves five slots
  // open. Group 3 holds READS_CAP reads, as the active groups without a job
  // to issue hold back none, and group 10 takes one of the four left. Until
  // the reads turn slow only a one-slot group without a job waiting has
  // room, and group 4 turns active in that time. Once they are slow, group 6
  // turns active again and, not slow itself, takes four of the five open
  // slots, and then four one-slot groups and group 4 take the last slot in
  // turn. All six jobs are taken, read and complete within LATE_BOUND_CYCLES
  // of the rise, long before a slow read returns. The slow groups take no
  // read meanwhile.
  function automatic int unsigned reads_open(group_t group);
    return ar_count[group] - rlast_count[group];
  endfunction

  // Waits until a group has the given count of reads open, and then a while
  // longer in case it takes more
  task automatic wait_reads_open(group_t group, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (reads_open(group) < count && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic late_case();
    localparam logic [GROUPS-1:0] EARLY_MASK = GROUPS'(1) << EARLY_GROUP;
    logic            [GROUPS-1:0] slow_mask;
    logic            [GROUPS-1:0] late_mask;
    logic            [GROUPS-1:0] single_room;
    read_job                      quad_jobs     [$];
    read_job                      single_jobs   [$];
    read_job                      late_jobs     [$];
    read_job                      early_job;
    int unsigned                  late_done_mark[GROUPS];
    int unsigned                  slow_done_mark;
    int unsigned                  free_reads;
    int unsigned                  waited;
    int unsigned                  offered;
    int unsigned                  room_before_slow;
    int unsigned                  slow_reads_most;
    longint unsigned              first_ar;
    longint unsigned              rise_cycle;
    longint unsigned              offer_cycle   [$];
    longint unsigned              take_cycle    [$];
    longint unsigned              done_cycle    [$];
    bit                           late_done;

    memory_quick(100, 4);
    slow_watch_on = 1'b1;

    slow_mask = (GROUPS'(1) << SLOW_GROUP) | (GROUPS'(1) << SCATTER_GROUP);
    slow_groups = slow_mask;
    slow_done_mark = done_count[SLOW_GROUP] + done_count[SCATTER_GROUP];
    active_set = slow_mask | EARLY_MASK | (GROUPS'(1) << IDLE_GROUP);
    repeat (300) @(posedge clk);
    active_set[EARLY_GROUP] = 1'b0;
    wait_age_interval_start();

    // Slow jobs while their groups have room
    offer_while_room(SLOW_GROUP, TX_SLOTS, quad_jobs);
    first_ar = burst_ar[SLOW_GROUP].size() != 0 ? burst_ar[SLOW_GROUP][0] : cycle;
    wait_reads_open(SLOW_GROUP, READS_MAX - READS_RESERVE - 2);
    check(quad_jobs.size() == 2 && taken_count(quad_jobs) == 2, $sformatf(
          "late: group %0d had room for %0d jobs of four slots (%0d taken), expected 2",
          SLOW_GROUP,
          quad_jobs.size(),
          taken_count(quad_jobs)
          ));
    check(reads_open(SLOW_GROUP) == READS_MAX - READS_RESERVE - 2, $sformatf(
          "late: group %0d holds %0d reads beside two active groups with room, expected %0d",
          SLOW_GROUP,
          reads_open(SLOW_GROUP),
          READS_MAX - READS_RESERVE - 2
          ));
    offer_while_room(SCATTER_GROUP, TX_SLOTS, single_jobs);
    wait_reads_open(SCATTER_GROUP, 1);
    check(single_jobs.size() == 3 && taken_count(single_jobs) == 3, $sformatf(
          "late: group %0d had room for %0d one-slot jobs (%0d taken), expected 3",
          SCATTER_GROUP,
          single_jobs.size(),
          taken_count(single_jobs)
          ));
    free_reads = READS_MAX - reads_open(SLOW_GROUP) - reads_open(SCATTER_GROUP);
    check(reads_open(SCATTER_GROUP) == 1 && free_reads == READS_RESERVE + 1, $sformatf(
          "late: group %0d holds %0d reads, %0d reads free, expected 1 and %0d",
          SCATTER_GROUP,
          reads_open(SCATTER_GROUP),
          free_reads,
          READS_RESERVE + 1
          ));

    // Only one-slot groups without a job waiting have room before the reads are slow
    single_room = '0;
    for (int group = 0; group < GROUPS; group++) begin
      single_room[group] = group_block(group) == 1 && !slow_mask[group];
    end
    check(slots_used() == TX_SLOTS - BLOCK_SLOTS - 1, $sformatf(
          "late: %0d slots in use, expected %0d", slots_used(), TX_SLOTS - BLOCK_SLOTS - 1));
    check(!reads_slow_seen && cycle < first_ar + 64'(SLOW_EARLIEST), $sformatf(
          "late: five slots left %0d cycles after the first slow AR, reads slow %0d",
          cycle - first_ar,
          reads_slow_seen
          ));
    check_room("late, five slots open before the reads turn slow", single_room);
    active_set[MIDWAY_GROUP] = 1'b1;
    room_before_slow = 0;
    waited = 0;
    while (!reads_slow_now() && waited < 2 * SLOW_LATEST) begin
      @(posedge clk);
      waited++;
      room_before_slow += int'((room & ~single_room) != '0);
    end
    check(reads_slow_now(), $sformatf("late: reads not slow %0d cycles after the first AR",
                                      cycle - first_ar));
    check(room_before_slow == 0, $sformatf(
          "late: room for the last four slots in %0d cycles before the reads turned slow",
          room_before_slow));
    rise_cycle = cycle - 1;
    $display("late: reads slow %0d cycles after the first AR, %0d after the oldest AR in flight",
             rise_cycle - first_ar, oldest_read_age());

    // Group 6, four one-slot groups and group 4 with a job each
    late_mask = EARLY_MASK;
    foreach (LATE_SINGLE_GROUPS[index]) late_mask[LATE_SINGLE_GROUPS[index]] = 1'b1;
    active_set |= late_mask;
    early_job = directed_job(EARLY_GROUP, next_psn[EARLY_GROUP], 1'b0);
    next_psn[EARLY_GROUP]++;
    late_jobs.push_back(early_job);
    foreach (LATE_SINGLE_GROUPS[index]) begin
      group_t group;
      group = group_t'(LATE_SINGLE_GROUPS[index]);
      late_jobs.push_back(directed_job(group, next_psn[group], 1'b0));
      next_psn[group]++;
    end
    late_jobs.push_back(directed_job(MIDWAY_GROUP, next_psn[MIDWAY_GROUP], 1'b0));
    next_psn[MIDWAY_GROUP]++;
    foreach (late_jobs[index]) begin
      late_done_mark[late_jobs[index].group] = done_count[late_jobs[index].group];
      offer_cycle.push_back(0);
      take_cycle.push_back(0);
      done_cycle.push_back(0);
    end
    repeat (4) @(posedge clk);
    check(group_slow_now() == slow_mask, $sformatf(
          "late: slow groups %b once the reads are slow, expected %b", group_slow_now(), slow_mask));
    check_room("late, five slots open once the reads are slow", ~slow_mask);

    // Each job is offered in turn once its group has room, as the scheduler
    // would. The slow groups' reads are watched throughout.
    offered = 0;
    slow_reads_most = 0;
    do begin
      if (offered < late_jobs.size() && presented == null && directed_jobs.size() == 0
          && room[late_jobs[offered].group]) begin
        directed_jobs.push_back(late_jobs[offered]);
        offer_cycle[offered] = cycle;
        offered++;
      end
      @(posedge clk);
      if (reads_open(SLOW_GROUP) + reads_open(SCATTER_GROUP) > slow_reads_most) begin
        slow_reads_most = reads_open(SLOW_GROUP) + reads_open(SCATTER_GROUP);
      end
      late_done = 1'b1;
      foreach (late_jobs[index]) begin
        if (late_jobs[index].accepted && take_cycle[index] == 0) take_cycle[index] = cycle;
        if (done_count[late_jobs[index].group] > late_done_mark[late_jobs[index].group]
            && done_cycle[index] == 0) begin
          done_cycle[index] = cycle;
        end
        late_done &= done_cycle[index] != 0;
      end
    end while (!late_done && cycle < rise_cycle + LATE_BOUND_CYCLES);
    foreach (late_jobs[index]) begin
      check(late_jobs[index].accepted && late_jobs[index].returned == late_jobs[index].bursts
                && done_cycle[index] != 0, $sformatf(
            "late: group %0d offered %0d, taken %0d, %0d of %0d reads back, %0d cycles after the reads turned slow",
            late_jobs[index].group,
            offer_cycle[index] != 0,
            late_jobs[index].accepted,
            late_jobs[index].returned,
            late_jobs[index].bursts,
            cycle - rise_cycle
            ));
    end
    check(early_job.accepted && take_cycle[0] - offer_cycle[0] < SCATTER_TAKE_CYCLES, $sformatf(
          "late: group %0d, active before the slow reads, taken %0d, %0d cycles after its offer",
          EARLY_GROUP,
          early_job.accepted,
          take_cycle[0] - offer_cycle[0]
          ));
    check(slow_reads_most == READS_MAX - READS_RESERVE - 1, $sformatf(
          "late: the slow groups held up to %0d reads once slow, expected %0d",
          slow_reads_most,
          READS_MAX - READS_RESERVE - 1
          ));
    check(done_count[SLOW_GROUP] + done_count[SCATTER_GROUP] == slow_done_mark,
          "late: a slow job retired");
    foreach (late_jobs[index]) begin
      $display("late: group %0d offered %0d, taken %0d and done %0d cycles after the reads turned slow",
               late_jobs[index].group, offer_cycle[index] - rise_cycle,
               take_cycle[index] - rise_cycle, done_cycle[index] - rise_cycle);
    end

    // Back to the five slots
    waited = 0;
    while (!(sent_count(late_jobs) == late_jobs.size() && held.size() == 0) && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    check(sent_count(late_jobs) == late_jobs.size() && slots_used() == TX_SLOTS - BLOCK_SLOTS - 1,
          $sformatf(
          "late: %0d of %0d segments sent, %0d slots in use",
          sent_count(late_jobs),
          late_jobs.size(),
          slots_used()
          ));
    check_room("late, five slots open after the late jobs", ~slow_mask);

    release_slow_reads();
    active_set = '0;
    drain("late groups");
    slow_watch_on = 1'b0;
    seg_ready_pct = 70;
    hold_max = 40;
    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
  endtask

  // CLAIM OF A FOUR-SLOT GROUP BESIDE ONE-SLOT GROUPS
  // Twelve one-slot jobs of group 10 wait on slow host memory, so four slots
  // are left to groups 7 and 8 of one-slot segments and group 0 of 4 KiB
  // segments. Once the reads are slow, groups 7 and 8 take a slot whenever
  // one is open, as the scheduler offers them while they have room, and
  // group 0 rarely finds all four open. In each round the bench reports
  // group 0 owed, as the scheduler does once group 0 has been passed over
  // for long. Group 0 then claims the buffer, groups 7 and 8 get no room, and
  // the slots their segments free gather until group 0 has room and is
  // taken. The claim ends with that take.
  function automatic int next_single(int unsigned start, int unsigned groups[$]);
    for (int step = 0; step < groups.size(); step++) begin
      int unsigned group;
      group = groups[(start + step) % groups.size()];
      if (room[group]) return group;
    end
    return -1;
  endfunction

  task automatic claim_case();
    localparam group_t CLAIM_GROUP = QUAD_GROUP;
    localparam group_t BLOCKING_GROUP = SCATTER_GROUP;
    localparam int unsigned CLAIM_ROUNDS = 4;
    localparam int unsigned STREAM_CYCLES = 400;
    localparam longint unsigned CLAIM_BOUND_CYCLES = 1500;
    int unsigned     singles      [$] = '{7, 8};
    read_job         slow_jobs    [$];
    read_job         claim_job;
    int unsigned     turn;
    int unsigned     waited;
    int unsigned     single_takes;
    int unsigned     claim_cycles;
    int unsigned     refused_cycles;
    longint unsigned owed_cycle;
    longint unsigned take_cycles  [$];
    bit              claim_offered;

    memory_quick(50, 8);
    slow_watch_on = 1'b1;
    slow_groups = GROUPS'(1) << BLOCKING_GROUP;
    active_set = GROUPS'(1) << BLOCKING_GROUP;

    // Twelve slow jobs
    for (int index = 0; index < TX_SLOTS - BLOCK_SLOTS; index++) begin
      slow_jobs.push_back(directed_job(BLOCKING_GROUP, next_psn[BLOCKING_GROUP], 1'b0));
      next_psn[BLOCKING_GROUP]++;
    end
    offer_all(slow_jobs, WAIT_CYCLES, "claim, slow jobs");
    check(taken_count(slow_jobs) == TX_SLOTS - BLOCK_SLOTS, $sformatf(
          "claim: %0d of %0d slow jobs taken", taken_count(slow_jobs), TX_SLOTS - BLOCK_SLOTS));
    wait_reads_slow("claim");

    // The other groups turn active after the slow ARs, so they may take the
    // last block
    active_set[CLAIM_GROUP] = 1'b1;
    foreach (singles[index]) active_set[singles[index]] = 1'b1;
    repeat (4) @(posedge clk);
    turn = 0;
    for (int round = 0; round < CLAIM_ROUNDS; round++) begin
      // The one-slot groups stream
      single_takes = 0;
      repeat (STREAM_CYCLES) begin
        int group;
        if (presented == null && directed_jobs.size() == 0) begin
          group = next_single(turn, singles);
          if (group >= 0) begin
            directed_jobs.push_back(directed_job(group_t'(group), next_psn[group], 1'b0));
            next_psn[group]++;
            turn++;
            single_takes++;
          end
        end
        @(posedge clk);
      end
      check(single_takes != 0, $sformatf("claim, round %0d: no one-slot job offered", round));

      // Group 0 is owed until its job is taken
      claim_job = directed_job(CLAIM_GROUP, next_psn[CLAIM_GROUP], 1'b0);
      next_psn[CLAIM_GROUP]++;
      claim_offered = 1'b0;
      claim_cycles = 0;
      refused_cycles = 0;
      owed_set[CLAIM_GROUP] = 1'b1;
      owed_cycle = cycle;
      while (!claim_job.accepted && cycle < owed_cycle + CLAIM_BOUND_CYCLES) begin
        int group;
        if (presented == null && directed_jobs.size() == 0) begin
          if (room[CLAIM_GROUP] && !claim_offered) begin
            directed_jobs.push_back(claim_job);
            claim_offered = 1'b1;
          end else if (!claim_offered) begin
            group = next_single(turn, singles);
            if (group >= 0) begin
              directed_jobs.push_back(directed_job(group_t'(group), next_psn[group], 1'b0));
              next_psn[group]++;
              turn++;
            end
          end
        end
        @(posedge clk);
        if (claim_now() == int'(CLAIM_GROUP)) begin
          claim_cycles++;
          refused_cycles += int'(open_slots() >= 1 && !room[singles[0]] && !room[singles[1]]);
        end
      end
      owed_set[CLAIM_GROUP] = 1'b0;
      take_cycles.push_back(cycle - owed_cycle);
      check(claim_job.accepted, $sformatf(
            "claim, round %0d: group %0d not taken within %0d cycles of being owed", round,
            CLAIM_GROUP, CLAIM_BOUND_CYCLES));
      check(claim_cycles != 0 && refused_cycles != 0, $sformatf(
            "claim, round %0d: claim held %0d cycles, one-slot groups refused room in %0d",
            round, claim_cycles, refused_cycles));
      repeat (4) @(posedge clk);
      check(claim_now() == -1, $sformatf(
            "claim, round %0d: claim by group %0d after the take", round, claim_now()));
      waited = 0;
      while (!claim_job.delivered && waited < WAIT_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      check(claim_job.delivered, $sformatf("claim, round %0d: the 4 KiB segment was not sent", round));
    end
    $display("claim: group %0d taken %0d, %0d, %0d and %0d cycles after it was owed",
             CLAIM_GROUP, take_cycles[0], take_cycles[1], take_cycles[2], take_cycles[3]);

    release_slow_reads();
    active_set = '0;
    drain("claim");
    slow_watch_on = 1'b0;
    memory_default();
  endtask

  // A SLOW JOB THROUGH SIXTEEN EPOCH STEPS
  // A job of a group waits on a slow read while the group's epoch steps
  // sixteen times and comes back to the job's value. Once the read returns,
  // the job must not be sent. In a second round the read fails, and the
  // error must not be reported. A job of the new epoch is then sent as usual.
  task automatic epoch_wrap_round(bit fail);
    read_job     waiting;
    read_job     order   [$];
    int unsigned done_mark;
    int unsigned error_mark;
    int unsigned waited;
    epoch_t      first_epoch;
    string       what;

    what = fail ? "epoch wrap, failed read" : "epoch wrap";
    slow_groups = GROUPS'(1) << WRAP_GROUP;
    done_mark = done_count[WRAP_GROUP];
    error_mark = error_reports[WRAP_GROUP];
    waiting = directed_job(WRAP_GROUP, next_psn[WRAP_GROUP], 1'b0);
    next_psn[WRAP_GROUP]++;
    if (fail) begin
      u_mem.r_fail_addr  = waiting.page;
      u_mem.r_fail_hold  = 0;
      u_mem.r_fail_armed = 1'b1;
    end
    order = {waiting};
    offer_all(order, WAIT_CYCLES, what);
    waited = 0;
    while (waiting.issued != waiting.bursts && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(waiting.issued == waiting.bursts, $sformatf("%s: the job's read issued", what));

    // Sixteen steps, one a cycle
    first_epoch = epoch[WRAP_GROUP];
    close_request[WRAP_GROUP] += WRAP_STEPS;
    waited = 0;
    while (close_request[WRAP_GROUP] != 0 && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    check(epoch[WRAP_GROUP] == first_epoch && waiting.epoch == first_epoch, $sformatf(
          "%s: epoch %0d after %0d steps, the job's epoch %0d", what, epoch[WRAP_GROUP], WRAP_STEPS,
          waiting.epoch));
    check(waiting.returned == 0, $sformatf("%s: the read returned early", what));

    // The read returns
    release_slow_reads();
    wait_done(WRAP_GROUP, done_mark + 1, what);
    repeat (20) @(posedge clk);
    check(!waiting.delivered, $sformatf("%s: the job of the old epoch was sent", what));
    check(error_reports[WRAP_GROUP] == error_mark, $sformatf(
          "%s: %0d read errors reported for the job of the old epoch", what,
          error_reports[WRAP_GROUP] - error_mark));
    drain(what);
  endtask

  task automatic epoch_wrap_case();
    read_job     fresh;
    read_job     order   [$];
    int unsigned waited;

    memory_quick(100, 4);

    epoch_wrap_round(1'b0);
    epoch_wrap_round(1'b1);

    fresh = directed_job(WRAP_GROUP, next_psn[WRAP_GROUP], 1'b0);
    next_psn[WRAP_GROUP]++;
    order = {fresh};
    offer_all(order, WAIT_CYCLES, "epoch wrap, new epoch");
    waited = 0;
    while (!fresh.delivered && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(fresh.delivered, "epoch wrap: the job of the new epoch was not sent");
    drain("epoch wrap, new epoch");

    u_mem.latency_max = 40;
    u_mem.ar_ready_pct = 70;
    u_mem.r_gap_pct = 20;
    seg_ready_pct = 70;
    hold_max = 40;
  endtask

  // RELEASE QUEUE AT FULL AND EMPTY
  // Responses are held until four records wait, then return one at a time,
  // so the queue pops at full with a record offered, and at the end it drains
  // and takes records back to back from empty.
  task automatic release_queue_case();
    int unsigned waited;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.b_error_pct = 0;
    u_mem.latency_min = 2;
    u_mem.latency_max = 6;
    sched_on = 1'b0;
    clear_release_case();
    release_case_on = 1'b1;

    // Fill from empty with no response
    u_mem.b_gap_pct = 100;
    release_pct = 100;
    repeat (60) @(posedge clk);
    check(release_queued == RELEASE_QUEUE && release_aw.size() == 0 && release_w.size() == 0,
          $sformatf(
          "release queue: %0d records queued, %0d addresses and %0d data left",
          release_queued,
          release_aw.size(),
          release_w.size()
          ));
    check(release_empty_takes == 1 && release_pairs >= 1, $sformatf(
          "release queue: %0d takes at empty, %0d back to back", release_empty_takes, release_pairs
          ));

    // Pops at full
    u_mem.b_gap_pct = 90;
    repeat (1500) @(posedge clk);
    check(release_full_pops >= 20 && release_full_refills >= 10, $sformatf(
          "release queue: %0d pops at full, %0d records taken the cycle after",
          release_full_pops,
          release_full_refills
          ));

    // Drain, then back to back from empty
    release_pct = 0;
    u_mem.b_gap_pct = 0;
    waited = 0;
    while ((release_queued != 0 || release_valid) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(release_queued == 0, $sformatf("release queue: %0d records left", release_queued));
    repeat (4) @(posedge clk);
    release_empty_takes = 0;
    release_pairs = 0;
    release_pct = 100;
    repeat (40) @(posedge clk);
    check(release_empty_takes >= 1 && release_pairs >= 4, $sformatf(
          "release queue: %0d takes at empty, %0d back to back after the drain",
          release_empty_takes,
          release_pairs
          ));
    $display("release queue: %0d pops at full, %0d refills the cycle after, %0d pairs back to back",
             release_full_pops, release_full_refills, release_pairs);
    release_case_on = 1'b0;
    drain("release queue");

    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct = 70;
    u_mem.b_gap_pct = 20;
    u_mem.latency_min = 2;
    u_mem.latency_max = 40;
  endtask

  // WATCHDOG
  // The limit counts clock cycles, so a run that hangs fails here instead of
  // at the wall-clock limit. +WATCHDOG=<cycles> sets another limit.
  initial begin
    string       test_name;
    int unsigned limit;
    test_name = "";
    void'($value$plusargs("TEST=%s", test_name));
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = WATCHDOG_CYCLES;
    if (test_name == "source") begin
      repeat (limit) @(posedge clk);
      $display("ERROR watchdog: no end within %0d cycles (%0d jobs made, %0d passed, %0d failed)",
               limit, jobs_made, passed, failed);
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // TEST SEQUENCE
  // The test runs under +TEST=source and otherwise holds its DUT in reset.
  // +CASE=scatter, share, epoch_wrap, late or claim runs that case alone after the reset.
  initial begin
    string test_name;
    string case_name;
    test_name = "";
    case_name = "";
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("CASE=%s", case_name));
    void'($urandom(SEED));
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      slot_held[slot] = 1'b0;
    end
    configure();
    clear_scoreboard();
    #1 rst_n = 1'b0;
    if (test_name != "source") begin
      wait (1'b0);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (case_name != "") begin
      repeat (4) @(posedge clk);
      case (case_name)
        "scatter": scatter_case();
        "share": share_case();
        "epoch_wrap": epoch_wrap_case();
        "late": late_case();
        "claim": claim_case();
        default: check(1'b0, $sformatf("unknown case '%s'", case_name));
      endcase
      finish_test();
    end

    // Single jobs, one group at a time
    repair_pct = 0;
    for (int group = 0; group < GROUPS; group++) begin
      active_groups = GROUPS'(1) << group;
      run_jobs(3);
      drain($sformatf("single group %0d", group));
    end

    // Random traffic over every group with release records, with groups that
    // the scheduler turns active and idle
    active_groups = '1;
    repair_pct = 15;
    release_pct = 5;
    active_flip_pct = 5;
    run_jobs(400);
    drain("random");

    // Slow memory and full backpressure
    u_mem.latency_min = 20;
    u_mem.latency_max = 200;
    u_mem.ar_ready_pct = 30;
    u_mem.r_gap_pct = 60;
    seg_ready_pct = 20;
    hold_max = 200;
    release_pct = 10;
    run_jobs(200);
    drain("backpressure");

    // Close and reopen group 3 while its reads are in flight
    u_mem.latency_min = 50;
    u_mem.latency_max = 300;
    u_mem.ar_ready_pct = 80;
    u_mem.r_gap_pct = 10;
    seg_ready_pct = 80;
    hold_max = 20;
    active_groups = 16'h0818;
    for (int round = 0; round < 30; round++) begin
      run_jobs(8);
      repeat ($urandom_range(400)) @(posedge clk);
      close_request[3]++;
      next_psn[3] = next_psn[3] + 24'd1000;
      if (round % 3 == 0) begin
        close_request[11]++;
        next_psn[11] = next_psn[11] + 24'd1000;
      end
    end
    drain("close and reopen");

    // Read and write error responses
    u_mem.latency_min = 2;
    u_mem.latency_max = 60;
    u_mem.r_error_pct = 8;
    u_mem.r_error_ids = 16'h0060;
    u_mem.b_error_pct = 20;
    active_groups = 16'h00F1;
    release_pct = 10;
    run_jobs(300);
    drain("error responses");
    u_mem.r_error_pct = 0;
    u_mem.b_error_pct = 0;

    // A group stopped by a read error while most of its jobs are REPAIRs,
    // beside a group without errors
    u_mem.r_error_pct = 4;
    u_mem.r_error_ids = 16'h0020;
    active_groups = 16'h0220;
    repair_pct = 70;
    release_pct = 0;
    begin
      int unsigned repairs_before;
      repairs_before = dropped_repairs;
      run_jobs(300);
      drain("error with repairs in flight");
      check(
          dropped_repairs > repairs_before, $sformatf(
          "error with repairs in flight: %0d REPAIR jobs dropped", dropped_repairs - repairs_before
          ));
      $display("error with repairs in flight: %0d REPAIR jobs dropped",
               dropped_repairs - repairs_before);
    end
    u_mem.r_error_pct = 0;
    repair_pct = 15;
    active_flip_pct = 0;
    active_set = '0;

    // Streaming full segments against long read latency
    begin
      longint unsigned start_cycle;
      int unsigned     start_beats;
      real             beat_rate;
      u_mem.latency_min = 150;
      u_mem.latency_max = 200;
      u_mem.ar_ready_pct = 100;
      u_mem.r_gap_pct = 0;
      seg_ready_pct = 100;
      hold_max = 0;
      job_pct = 100;
      repair_pct = 0;
      release_pct = 0;
      active_groups = 16'h0009;
      run_jobs(8);
      start_cycle = cycle;
      start_beats = r_beats;
      run_jobs(40);
      beat_rate = real'(r_beats - start_beats) / real'(cycle - start_cycle);
      check(beat_rate > 0.9, $sformatf("streaming reached %0.3f read beats per cycle", beat_rate));
      $display("streaming: %0.3f read beats per cycle", beat_rate);
      drain("streaming");
      memory_default();
      job_pct = 60;
      repair_pct = 15;
    end

    // Reset in mid-traffic, then a job and a record in the first cycle after it
    active_groups = '1;
    release_pct = 5;
    sched_on = 1'b1;
    repeat (3000) @(posedge clk);
    apply_reset(3);
    run_jobs(200);
    drain("after reset");

    read_error_stop_case();
    stale_segment_case();
    slow_group_case();
    ordered_retire_case();
    read_depth_case();
    block_packing_case();
    scatter_case();
    share_case();
    late_case();
    claim_case();
    epoch_wrap_case();
    release_queue_case();

    check(delivered_count > 700 && dropped_count > 20, $sformatf(
          "coverage: %0d sent and %0d dropped", delivered_count, dropped_count));
    finish_test();
  end

endmodule
