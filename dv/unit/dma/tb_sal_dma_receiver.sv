// Unit test of the host DMA in the receiver build.
module tb_sal_dma_receiver;
  import sal_pkg::*;

  parameter int unsigned SEED = 11;
  localparam int unsigned DRAIN_LIMIT = 200000;
  localparam int unsigned ERRORS_SHOWN = 50;
  localparam int unsigned ERRORS_FATAL = 500;  // the run stops at this many failed checks
  localparam int unsigned WATCHDOG_CYCLES = 400_000;  // over twice the longest passing run
  localparam int unsigned WORD_W = ADDR_W - 4;
  localparam logic [ADDR_W-1:0] RECORD_REGION = 48'hE00_0000_0000;
  // A write pushed in the cycle a close is driven reaches the AXI port two
  // cycles later when AWREADY stays high.
  localparam longint unsigned CLOSE_GRACE = 2;

  // Payload lengths around beat and burst edges
  localparam int unsigned EDGE_LENS[18] = '{
      0,
      1,
      15,
      16,
      17,
      31,
      255,
      256,
      257,
      511,
      1000,
      2048,
      2049,
      3840,
      4080,
      4095,
      4096,
      33
  };

  class place_job;
    int unsigned                  id;
    group_t                       group;
    psn_t                         psn;
    int unsigned                  len;
    buf_slot_t                    slot;
    int                           slots                                                         [$];
    bit                           ok;
    opcode_e                      opcode;
    epoch_t                       epoch;
    logic            [ADDR_W-1:0] page;
    logic            [ADDR_W-1:0] record_addr;
    logic            [DATA_W-1:0] words                                                         [];
    logic            [DATA_W-1:0] snapshot                                                      [];
    int unsigned                  bursts;
    int unsigned                  bursts_seen;
    int unsigned                  beats_seen;
    int unsigned                  acked;
    int unsigned                  words_read;
    bit                           error;
    bit                           record_error;
    bit                           accepted;
    bit                           stale;  // taken after its group was closed
    bit                           old;  // taken or left over from before a close or open
    bit                           marked;  // taken stale, or its group closed, opened or stopped since
    bit                           failed;  // its payload write failed and stopped the group
    bit                           record_stop;  // its record write failed and stopped the group
    int                           stop_writes;  // write addresses taken when its group stopped
    bit                           no_record;  // closed before its record was issued
    bit                           no_payload;  // closed before its remaining bursts were issued
    longint unsigned              closed_at;
  endclass

  typedef struct {
    place_job    job;
    bit          record;
    int unsigned burst;
    int unsigned beats;
  } write_t;

  typedef struct {
    place_job        job;
    longint unsigned at;
  } done_t;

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
  logic        [    GROUPS-1:0] grp_open = '0;
  logic        [    GROUPS-1:0] grp_close = '0;
  logic                         job_ready;
  inflight_t   [    GROUPS-1:0] inflight;
  logic                         done_valid;
  group_t                       done_group;
  logic                         error_valid;
  group_t                       error_group;
  psn_hold_t   [  TX_SLOTS-1:0] repair_busy;
  logic        [    GROUPS-1:0] room;
  slot_list_t  [  TX_SLOTS-1:0] tx_entry_list;
  logic                         buf_wr_en;
  block_addr_t                  buf_wr_addr;
  logic        [    DATA_W-1:0] buf_wr_data;
  logic                         seg_valid;
  tx_seg_t                      seg;
  logic                         release_ready;
  logic        [    GROUPS-1:0] release_busy;
  logic                         place_valid;
  place_job_t                   place;
  logic                         place_ready;
  logic                         track_done_valid;
  place_done_t                  track_done;
  logic                         buf_rd_en;
  block_addr_t                  buf_rd_addr;
  logic        [    DATA_W-1:0] buf_rd_data;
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
      .BUILD(BUILD_RECEIVER)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dma_grp_cfg        (regs_cfg),
      .regs_dma_grp_open       (grp_open),
      .regs_dma_grp_close      (grp_close),
      .sched_dma_job_valid     (1'b0),
      .sched_dma_job           ('0),
      .dma_sched_job_ready     (job_ready),
      .sched_dma_epoch         ('0),
      .dma_sched_inflight      (inflight),
      .dma_sched_done_valid    (done_valid),
      .dma_sched_done_group    (done_group),
      .dma_unit_error_valid    (error_valid),
      .dma_unit_error_group    (error_group),
      .dma_repair_busy         (repair_busy),
      .sched_dma_active        ('0),
      .sched_dma_owed          ('0),
      .dma_sched_room          (room),
      .dma_buf_wr_en           (buf_wr_en),
      .dma_buf_wr_addr         (buf_wr_addr),
      .dma_buf_wr_data         (buf_wr_data),
      .dma_buf_entry_list      (tx_entry_list),
      .dma_tx_seg_valid        (seg_valid),
      .dma_tx_seg              (seg),
      .tx_dma_seg_ready        (1'b0),
      .tx_dma_free_valid       (1'b0),
      .tx_dma_free_slot        ('0),
      .repair_dma_release_valid(1'b0),
      .repair_dma_release      ('0),
      .dma_repair_release_ready(release_ready),
      .dma_sched_release_busy  (release_busy),
      .track_dma_place_valid   (place_valid),
      .track_dma_place         (place),
      .dma_track_place_ready   (place_ready),
      .dma_track_done_valid    (track_done_valid),
      .dma_track_done          (track_done),
      .dma_buf_rd_en           (buf_rd_en),
      .dma_buf_rd_addr         (buf_rd_addr),
      .buf_dma_rd_data         (buf_rd_data),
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
  logic                         place_valid_next;
  place_job_t                   place_next;
  logic            [DATA_W-1:0] buf_rd_data_next;

  // SCOREBOARD STATE
  int unsigned                  passed = 0;
  int unsigned                  failed = 0;

  place_job                     open_jobs            [        $];
  place_job                     payload_order        [        $];
  place_job                     record_order         [        $];
  place_job                     free_order           [        $];
  write_t                       write_order          [        $];
  write_t                       response_order       [        $];
  done_t                        done_expected        [        $];
  place_job                     retire_order         [        $];
  bit                           group_closed         [   GROUPS];
  longint unsigned              reopened_at          [   GROUPS];
  logic            [GROUPS-1:0] close_next = '0;
  logic            [GROUPS-1:0] open_next = '0;
  int unsigned                  dropped_jobs = 0;
  int unsigned                  stale_done = 0;  // completions marked stale
  int unsigned                  stale_before;
  bit                           group_stopped        [   GROUPS];
  longint unsigned              stopped_at           [   GROUPS];
  bit                           recovering           [   GROUPS];
  longint unsigned              stop_expected        [        $];
  group_t                       stop_group_expected  [        $];
  longint unsigned              count_expected       [        $];
  int unsigned                  aw_taken = 0;
  int unsigned                  stops = 0;
  int unsigned                  axi_errors = 0;
  place_job                     presented;
  place_job                     slot_owner           [BUF_SLOTS];
  logic            [DATA_W-1:0] rx_buffer            [BUF_WORDS];
  psn_t                         next_psn             [   GROUPS];
  int unsigned                  write_beat = 0;
  int unsigned                  jobs_made = 0;
  int unsigned                  accepted_jobs = 0;
  int unsigned                  done_jobs = 0;
  int unsigned                  error_jobs = 0;
  int unsigned                  lost_jobs = 0;
  int unsigned                  w_beats = 0;
  bit                           first_access = 1'b0;

  // KNOBS
  bit                           tracker_on = 1'b0;
  int unsigned                  job_pct = 50;
  int unsigned                  lost_pct = 20;
  bit                           edge_lengths = 1'b0;
  int unsigned                  fixed_len = 0;
  int unsigned                  groups_used = GROUPS;
  bit                           use_fixed_len = 1'b0;
  bit                           auto_recover = 1'b0;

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

  function automatic logic [DATA_W-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic psn_t ring_index(group_t group, psn_t psn);
    return psn & psn_t'((64'd1 << regs_cfg[group].ring_log2) - 1);
  endfunction

  function automatic logic [DATA_W-1:0] record_word(place_job made);
    if (made.ok) begin
      return DATA_W'({8'(made.group), made.opcode, 16'(made.len), 8'd1, made.psn});
    end
    return DATA_W'({8'(made.group), 8'd0, 16'd0, 8'd2, made.psn});
  endfunction

  function automatic logic [KEEP_W-1:0] beat_strobes(place_job made, int unsigned word);
    int unsigned bytes;
    bytes = made.len - word * KEEP_W;
    if (bytes >= KEEP_W) begin
      return '1;
    end
    return KEEP_W'((32'd1 << bytes) - 1);
  endfunction

  // CONFIGURATION
  function automatic void configure();
    for (int group = 0; group < GROUPS; group++) begin
      regs_cfg[group] = '0;
      regs_cfg[group].ring_base = (ADDR_W - SLOT_SHIFT)'(64'(group + 1) << 24);
      regs_cfg[group].ring_log2 = (group == 0) ? 5'd9 : (group == 1) ? 5'd24 : (group == 2) ? 5'd10 : 5'd12;
      regs_cfg[group].record_base = (ADDR_W - RECORD_SHIFT)'((RECORD_REGION + (48'(group) << 32)) >> 4);
      regs_cfg[group].seg_len = len_t'($urandom);
      next_psn[group] = (group == 1) ? 24'hFF_FFC0 : (group == 0) ? 24'h00_01C0 : psn_t'(group * 1000);
    end
  endfunction

  // TRACKER MODEL
  function automatic bit page_open(logic [ADDR_W-1:0] page);
    foreach (open_jobs[index]) begin
      if (open_jobs[index].page == page) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Slots of the block a segment of this length takes
  function automatic int block_slots(input int len);
    return (len > BUF_SLOT_BYTES) ? (len + BUF_SLOT_BYTES - 1) / BUF_SLOT_BYTES : 1;
  endfunction

  // Buffer word of a beat of a job's block
  function automatic int block_word(place_job job, input int beat);
    return job.slots[beat/BUF_SLOT_BEATS] * BUF_SLOT_BEATS + beat % BUF_SLOT_BEATS;
  endfunction

  function automatic place_job make_job();
    place_job made;
    group_t   group;
    int       free[$];
    int       block;

    group = group_t'($urandom_range(groups_used - 1));
    if (group_closed[group] || cycle < reopened_at[group] + 4) begin
      return null;
    end
    made = new();
    made.stop_writes = -1;
    made.group = group;
    made.psn = next_psn[group];
    made.ok = !chance(lost_pct);
    made.page = {
      regs_cfg[group].ring_base + (ADDR_W - SLOT_SHIFT)'(ring_index(group, made.psn)), 12'h000
    };
    made.record_addr = {
      regs_cfg[group].record_base + (ADDR_W - RECORD_SHIFT)'(ring_index(group, made.psn)), 4'h0
    };
    if (page_open(made.page)) begin
      return null;
    end

    if (made.ok) begin
      made.opcode = chance(50) ? OP_DATA : OP_REPAIR;
      if (use_fixed_len) begin
        made.len = fixed_len;
      end else if (edge_lengths || chance(40)) begin
        made.len = EDGE_LENS[$urandom_range(17)];
      end else begin
        made.len = $urandom_range(SEG_BYTES_MAX);
      end
      made.bursts = (made.len + BURST_BYTES - 1) / BURST_BYTES;

      // A block of any free slots in random order, as many as the length needs
      block = block_slots(made.len);
      foreach (slot_owner[slot]) begin
        if (slot_owner[slot] == null) free.push_back(slot);
      end
      if (free.size() < block) begin
        return null;
      end
      free.shuffle();
      made.slots = free[0:block-1];
      made.slot  = buf_slot_t'(made.slots[0]);

      // The frame receiver fills the whole block, so stray reads show up
      made.words = new[SEG_BEATS_MAX];
      for (int word = 0; word < SEG_BEATS_MAX; word++) begin
        made.words[word] = random_word();
        if (word < block * BUF_SLOT_BEATS) begin
          rx_buffer[block_word(made, word)] = made.words[word];
        end
      end
      foreach (made.slots[index]) begin
        slot_owner[made.slots[index]] = made;
      end
    end else begin
      made.slot = buf_slot_t'($urandom);
      made.opcode = opcode_e'(8'($urandom));
      made.len = $urandom_range(SEG_BYTES_MAX);
      made.bursts = 0;
      lost_jobs++;
    end

    made.snapshot = new[SEG_BEATS_MAX];
    for (int word = 0; word < SEG_BEATS_MAX; word++) begin
      made.snapshot[word] = u_mem.read_word(made.page[ADDR_W-1:4] + WORD_W'(word));
    end
    made.epoch = epoch_t'($urandom);
    made.id = jobs_made++;
    next_psn[group]++;
    open_jobs.push_back(made);
    return made;
  endfunction

  function automatic void present_job(place_job made);
    place_valid_next = 1'b1;
    place_next = '{
        group: made.group,
        psn: made.psn,
        len: len_t'(made.len),
        slot: made.slot,
        status: made.ok ? CPL_OK : CPL_LOST,
        opcode: made.opcode,
        epoch: made.epoch
    };
  endfunction

  function automatic void drive_jobs();
    if (place_valid && place_ready) begin
      presented.accepted = 1'b1;
      accepted_jobs++;
      retire_order.push_back(presented);
      if (group_closed[presented.group] || grp_open[presented.group]) begin
        presented.stale = 1'b1;
      end
      if (presented.stale) begin
        presented.old = 1'b1;
      end
      if (group_stopped[presented.group]) begin
        presented.stale = 1'b1;
      end
      presented.marked = presented.stale;
      if (presented.stale) begin
        presented.no_record  = 1'b1;
        presented.no_payload = 1'b1;
      end else begin
        record_order.push_back(presented);
      end
      if (presented.ok) begin
        free_order.push_back(presented);
        if (presented.bursts != 0 && !presented.stale) begin
          payload_order.push_back(presented);
        end
      end
      place_valid_next = 1'b0;
      presented = null;
    end
    if (presented == null && tracker_on && chance(job_pct)) begin
      presented = make_job();
      if (presented != null) begin
        present_job(presented);
      end
    end
  endfunction

  // RECEIVE BUFFER
  function automatic void serve_buffer();
    if (buf_rd_en) begin
      place_job owner;
      int entry;
      int beat;
      entry = int'(buf_rd_addr[BLOCK_BEAT_W+:BUF_SLOT_W]);
      beat  = int'(buf_rd_addr[BLOCK_BEAT_W-1:0]);
      owner = slot_owner[entry];
      check(owner != null && owner.accepted && (int'(owner.slot) == entry), $sformatf(
            "buffer read at %h of an entry no job holds", buf_rd_addr));
      check((owner == null) || (beat < (owner.len + KEEP_W - 1) / KEEP_W),
            $sformatf("buffer read at %h past the payload", buf_rd_addr));
      if (owner != null) begin
        owner.words_read++;
        if (beat / BUF_SLOT_BEATS < owner.slots.size()) begin
          buf_rd_data_next = rx_buffer[block_word(owner, beat)];
        end
      end
    end

    // Slots come back in the order their data is read, which differs from job
    // order when a job without payload follows one still being read.
    if (rx_free_valid) begin
      place_job owner;
      owner = slot_owner[rx_free_slot];
      check(owner != null && owner.accepted && (owner.slot == rx_free_slot), $sformatf(
            "slot %0d returned with no job whose block starts there", rx_free_slot));
      if (owner != null) begin
        check(
            owner.words_read == (owner.no_payload ? owner.beats_seen : (owner.len + KEEP_W - 1) / KEEP_W),
            $sformatf("job %0d slot returned after %0d words were read", owner.id, owner.words_read
            ));
        foreach (free_order[index]) begin
          if (free_order[index] == owner) begin
            free_order.delete(index);
            break;
          end
        end
        for (int word = 0; word < owner.slots.size() * BUF_SLOT_BEATS; word++) begin
          slot_owner[owner.slots[word/BUF_SLOT_BEATS]] = null;
          rx_buffer[block_word(owner, word)] = random_word();
        end
      end
    end
  endfunction

  // WRITE MONITOR
  function automatic void monitor_writes();
    if (awvalid && awready) begin
      write_t entry;
      check(awid == '0, $sformatf("write ID %0d", awid));
      if (awaddr >= RECORD_REGION) begin
        place_job owner;
        while (record_order.size() != 0 && record_order[0].no_record
               && !(awaddr == record_order[0].record_addr && late_allowed(
            record_order[0]
        ) && !record_order[0].failed)) begin
          check(awaddr != record_order[0].record_addr || !record_order[0].failed, $sformatf(
                "job %0d record written after its payload write failed", record_order[0].id));
          check(awaddr != record_order[0].record_addr || record_order[0].failed, late_message(
                record_order[0], "record"));
          void'(record_order.pop_front());
        end
        owner = record_order.size() != 0 ? record_order[0] : null;
        if (owner != null) begin
          owner.no_record = 1'b0;
        end
        check(owner != null, $sformatf("record write at %h with no job", awaddr));
        if (owner != null) begin
          void'(record_order.pop_front());
          check(awaddr == owner.record_addr && awlen == 0, $sformatf(
                "job %0d record at %h length %0d, expected %h",
                owner.id,
                awaddr,
                awlen,
                owner.record_addr
                ));
          check(owner.acked == owner.bursts, $sformatf(
                "job %0d record written with %0d of %0d payload responses",
                owner.id,
                owner.acked,
                owner.bursts
                ));
          entry.job = owner;
          entry.record = 1'b1;
          entry.burst = 0;
          entry.beats = 1;
          write_order.push_back(entry);
        end
      end else begin
        place_job owner;
        while (payload_order.size() != 0 && payload_order[0].no_payload && !(awaddr == next_burst(
            payload_order[0]
        ) && late_allowed(
            payload_order[0]
        ))) begin
          check(awaddr != next_burst(payload_order[0]), late_message(payload_order[0], "payload"));
          void'(payload_order.pop_front());
        end
        owner = payload_order.size() != 0 ? payload_order[0] : null;
        check(owner != null, $sformatf("payload write at %h with no job", awaddr));
        if (owner != null) begin
          int unsigned remaining;
          remaining = owner.len - owner.bursts_seen * BURST_BYTES;
          if (remaining > BURST_BYTES) begin
            remaining = BURST_BYTES;
          end
          check(awaddr == owner.page + ADDR_W'(owner.bursts_seen * BURST_BYTES), $sformatf(
                "job %0d burst %0d written at %h", owner.id, owner.bursts_seen, awaddr));
          check(int'(awlen) + 1 == (remaining + KEEP_W - 1) / KEEP_W, $sformatf(
                "job %0d burst %0d length %0d for %0d bytes",
                owner.id,
                owner.bursts_seen,
                awlen,
                remaining
                ));
          entry.job = owner;
          entry.record = 1'b0;
          entry.burst = owner.bursts_seen;
          entry.beats = int'(awlen) + 1;
          write_order.push_back(entry);
          owner.bursts_seen++;
          owner.beats_seen += int'(awlen) + 1;
          if (owner.bursts_seen == owner.bursts) begin
            owner.no_payload = 1'b0;
            void'(payload_order.pop_front());
          end
        end
      end
    end

    if (awvalid && awready) begin
      aw_taken++;
    end

    if (wvalid && wready) begin
      write_t entry;
      check(write_order.size() != 0, "write data ahead of its address");
      if (write_order.size() != 0) begin
        entry = write_order[0];
        w_beats++;
        if (entry.record) begin
          check(wdata == record_word(entry.job) && wstrb == '1 && wlast, $sformatf(
                "job %0d record %h strobes %h", entry.job.id, wdata, wstrb));
        end else begin
          int unsigned word;
          logic [DATA_W-1:0] mask;
          word = entry.burst * BURST_BEATS + write_beat;
          for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
            mask[8*byte_index+:8] = {8{wstrb[byte_index]}};
          end
          check(wstrb == beat_strobes(entry.job, word) && wlast == (write_beat + 1 == entry.beats),
                $sformatf("job %0d word %0d strobes %h last %0d", entry.job.id, word, wstrb, wlast
                ));
          check((wdata & mask) == (entry.job.words[word] & mask), $sformatf(
                "job %0d word %0d data %h, expected %h",
                entry.job.id,
                word,
                wdata,
                entry.job.words[word]
                ));
        end
        write_beat++;
        if (write_beat == entry.beats) begin
          write_beat = 0;
          void'(write_order.pop_front());
          response_order.push_back(entry);
        end
      end
    end

    if (bvalid && bready) begin
      write_t entry;
      check(response_order.size() != 0, "write response with no write");
      check(bid == '0, $sformatf("response ID %0d", bid));
      if (response_order.size() != 0) begin
        entry = response_order.pop_front();
        if (bresp[1]) begin
          count_expected.push_back(cycle + 2);
        end
        if (bresp[1] && !entry.job.old && !group_stopped[entry.job.group]
            && !close_next[entry.job.group] && !open_next[entry.job.group]) begin
          mark_stopped(entry.job);
        end
        if (entry.record) begin
          done_t expected;
          entry.job.record_error = bresp[1];
          expected.job = entry.job;
          expected.at = cycle;
          done_expected.push_back(expected);
        end else begin
          entry.job.acked++;
          entry.job.error |= bresp[1];
        end
      end
    end
  endfunction

  // COMPLETIONS
  function automatic void check_memory(place_job owner);
    int unsigned bad;
    logic [DATA_W-1:0] record;
    bad = 0;
    if (!owner.error && !owner.no_payload) begin
      for (int unsigned word = 0; word < SEG_BEATS_MAX; word++) begin
        logic [DATA_W-1:0] expected;
        logic [DATA_W-1:0] actual;
        expected = owner.snapshot[word];
        for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
          if (word * KEEP_W + byte_index < owner.len && owner.ok) begin
            expected[8*byte_index+:8] = owner.words[word][8*byte_index+:8];
          end
        end
        actual = u_mem.read_word(owner.page[ADDR_W-1:4] + WORD_W'(word));
        if (actual !== expected) begin
          bad++;
        end
      end
      check(bad == 0, $sformatf(
            "job %0d (group %0d PSN %h, %0d bytes) has %0d wrong words in its ring slot",
            owner.id,
            owner.group,
            owner.psn,
            owner.len,
            bad
            ));
    end
    if (!owner.record_error && !owner.no_record) begin
      record = u_mem.read_word(owner.record_addr[ADDR_W-1:4]);
      check(record == record_word(owner), $sformatf("job %0d record %h", owner.id, record));
    end
  endfunction

  function automatic void monitor_done();
    if (track_done_valid) begin
      stale_done += int'(track_done.stale);
    end
    if (track_done_valid && retire_order.size() != 0 && retire_order[0].no_record) begin
      place_job owner;
      owner = retire_order.pop_front();
      check(
          track_done.group == owner.group && track_done.psn == owner.psn && track_done.epoch == owner.epoch
            && track_done.error == (owner.failed && !owner.old),
          $sformatf("completion %p for job %0d of a closed or stopped group", track_done, owner.id
          ));
      // The tracker's epoch may have come round again, so the completion
      // says that the job's group was closed, opened or stopped.
      check(track_done.stale == (owner.marked && !track_done.error), $sformatf(
            "completion of job %0d of a closed or stopped group marked stale %0d", owner.id,
            track_done.stale));
      if (owner.failed) begin
        error_jobs++;
      end
      check(owner.accepted && owner.acked == owner.bursts_seen, $sformatf(
            "job %0d of a closed group retired with %0d of %0d payload responses",
            owner.id,
            owner.acked,
            owner.bursts
            ));
      check_memory(owner);
      done_jobs++;
      dropped_jobs++;
      foreach (open_jobs[index]) begin
        if (open_jobs[index] == owner) begin
          open_jobs.delete(index);
          break;
        end
      end
    end else if (track_done_valid) begin
      done_t expected;
      check(done_expected.size() != 0, "completion with no record response");
      if (retire_order.size() != 0) begin
        void'(retire_order.pop_front());
      end
      if (done_expected.size() != 0) begin
        bit failed_job;
        expected   = done_expected.pop_front();
        failed_job = expected.job.record_stop;
        check(expected.at + 2 == cycle, $sformatf(
              "job %0d completion %0d cycles after its record response",
              expected.job.id,
              cycle - expected.at
              ));
        check(
            track_done.group == expected.job.group && track_done.psn == expected.job.psn
              && track_done.epoch == expected.job.epoch && track_done.error == failed_job,
            $sformatf("completion %p for job %0d", track_done, expected.job.id));
        check(track_done.stale == (expected.job.marked && !failed_job), $sformatf(
              "completion of job %0d marked stale %0d", expected.job.id, track_done.stale));
        check_memory(expected.job);
        if (failed_job) begin
          error_jobs++;
        end
        done_jobs++;
        foreach (open_jobs[index]) begin
          if (open_jobs[index] == expected.job) begin
            open_jobs.delete(index);
            break;
          end
        end
      end
    end
    if (stop_expected.size() != 0 && stop_expected[0] == cycle) begin
      void'(stop_expected.pop_front());
      check(error_valid && error_group == stop_group_expected[0], $sformatf(
            "error %0d group %0d two cycles after a write of group %0d failed",
            error_valid,
            error_group,
            stop_group_expected[0]
            ));
      void'(stop_group_expected.pop_front());
    end else begin
      check(!error_valid, $sformatf("error of group %0d with no write failed", error_group));
    end
    if (count_expected.size() != 0 && count_expected[0] == cycle) begin
      void'(count_expected.pop_front());
      check(stat[ST_AXI_ERROR], "AXI_ERROR not counted two cycles after a write failed");
    end else begin
      check(!stat[ST_AXI_ERROR], "AXI_ERROR counted with no write failed");
    end
    if (stat[ST_AXI_ERROR]) begin
      axi_errors++;
    end
    check(
        irq[IRQ_COMPLETION] == track_done_valid && irq[IRQ_ERROR] == error_valid && !irq[IRQ_CHILD_DROP],
        $sformatf("interrupts %b", irq));
    check((stat & ~(STATS'(1) << ST_AXI_ERROR)) == '0, $sformatf("statistics %h", stat));
    check(
        !job_ready && !done_valid && !seg_valid && !buf_wr_en && !release_ready && !arvalid && !rready
          && repair_busy == '0 && inflight == '0,
        "source port active in the receiver build");
  endfunction

  function automatic logic [ADDR_W-1:0] next_burst(place_job made);
    return made.page + ADDR_W'(made.bursts_seen * BURST_BYTES);
  endfunction

  // GROUP CLOSE AND REOPEN
  // Jobs of a closed group whose record or first burst is not out yet are
  // discarded, as a disable drops queued work.
  function automatic void mark_closed(group_t group);
    foreach (open_jobs[index]) begin
      if (open_jobs[index].group == group && open_jobs[index].accepted) begin
        open_jobs[index].old    = 1'b1;
        open_jobs[index].marked = 1'b1;
      end
    end
    foreach (record_order[index]) begin
      if (record_order[index].group == group) begin
        record_order[index].no_record = 1'b1;
        record_order[index].closed_at = cycle;
      end
    end
    foreach (payload_order[index]) begin
      if (payload_order[index].group == group) begin
        payload_order[index].no_payload = 1'b1;
        payload_order[index].closed_at  = cycle;
      end
    end
  endfunction

  // A write answered in error stops its group as a close would, from the
  // cycle after the response. Up to two write addresses queued before then
  // can still be taken.
  function automatic bit late_allowed(place_job made);
    return (made.closed_at != 0 && cycle <= made.closed_at + CLOSE_GRACE)
        || (made.stop_writes >= 0 && aw_taken < made.stop_writes + 2);
  endfunction

  function automatic string late_message(place_job made, string kind);
    if (made.stop_writes >= 0) begin
      return $sformatf(
          "job %0d %s written as write address %0d after its group stopped",
          made.id,
          kind,
          aw_taken - made.stop_writes + 1
      );
    end
    return $sformatf(
        "job %0d %s written %0d cycles after its group was closed",
        made.id,
        kind,
        cycle - made.closed_at
    );
  endfunction

  function automatic void mark_stopped(place_job cause);
    group_t group;
    group = cause.group;
    if (cause.acked == cause.bursts_seen) begin
      cause.record_stop = 1'b1;
    end else begin
      cause.failed = 1'b1;
      cause.no_record = 1'b1;
    end
    group_stopped[group] = 1'b1;
    stopped_at[group] = cycle;
    foreach (open_jobs[index]) begin
      if (open_jobs[index].group == group && open_jobs[index].accepted) begin
        open_jobs[index].marked = 1'b1;
      end
    end
    stop_expected.push_back(cycle + 2);
    stop_group_expected.push_back(group);
    stops++;
    foreach (record_order[index]) begin
      if (record_order[index].group == group) begin
        record_order[index].no_record = 1'b1;
        if (record_order[index].stop_writes < 0) begin
          record_order[index].stop_writes = aw_taken;
        end
      end
    end
    foreach (payload_order[index]) begin
      if (payload_order[index].group == group) begin
        payload_order[index].no_payload = 1'b1;
        if (payload_order[index].stop_writes < 0) begin
          payload_order[index].stop_writes = aw_taken;
        end
      end
    end
  endfunction

  function automatic void drive_groups();
    for (int group = 0; group < GROUPS; group++) begin
      // Software clears a stop by disabling and enabling the group
      if (auto_recover && group_stopped[group] && !recovering[group]
          && cycle >= stopped_at[group] + 30) begin
        close_next[group] = 1'b1;
        recovering[group] = 1'b1;
        stopped_at[group] = cycle;
      end else if (recovering[group] && !grp_close[group] && cycle >= stopped_at[group] + 20) begin
        open_next[group]  = 1'b1;
        recovering[group] = 1'b0;
      end
      if (close_next[group]) begin
        group_closed[group] = 1'b1;
        mark_closed(group_t'(group));
      end
      if (open_next[group]) begin
        group_closed[group]  = 1'b0;
        group_stopped[group] = 1'b0;
        reopened_at[group]   = cycle;
        if (presented != null && presented.group == group_t'(group)) begin
          presented.stale = 1'b1;
        end
      end
    end
    grp_close <= close_next;
    grp_open  <= open_next;
    close_next = '0;
    open_next  = '0;
  endfunction

  // TESTBENCH PROCESS
  always @(posedge clk) begin
    place_valid_next = place_valid;
    place_next = place;
    buf_rd_data_next = buf_rd_data;
    if (!rst_n) begin
      check(
          !place_ready && !awvalid && !wvalid && !bready && !track_done_valid && !rx_free_valid
            && !buf_rd_en && !error_valid,
          "port active in reset");
      place_valid_next = 1'b0;
      if (first_access) begin
        if (presented == null) begin
          presented = make_job();
        end
        if (presented != null) begin
          present_job(presented);
        end
      end
    end else begin
      first_access = 1'b0;
      monitor_done();
      monitor_writes();
      serve_buffer();
      drive_jobs();
      drive_groups();
    end

    place_valid <= place_valid_next;
    place <= place_next;
    buf_rd_data <= buf_rd_data_next;
  end

  task automatic clear_scoreboard();
    open_jobs.delete();
    payload_order.delete();
    record_order.delete();
    free_order.delete();
    write_order.delete();
    response_order.delete();
    done_expected.delete();
    retire_order.delete();
    for (int group = 0; group < GROUPS; group++) begin
      group_closed[group] = 1'b0;
      reopened_at[group]  = 0;
    end
    close_next = '0;
    open_next  = '0;
    presented  = null;
    for (int group = 0; group < GROUPS; group++) begin
      group_stopped[group] = 1'b0;
      recovering[group] = 1'b0;
    end
    stop_expected.delete();
    stop_group_expected.delete();
    count_expected.delete();
    write_beat = 0;
    for (int slot = 0; slot < BUF_SLOTS; slot++) begin
      slot_owner[slot] = null;
    end
  endtask

  // DRAIN AND COMPLETENESS
  task automatic drain(string phase);
    int unsigned waited;
    bit          quiet;
    tracker_on = 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      quiet = presented == null && open_jobs.size() == 0 && u_mem.writes_open == 0;
    end while (!quiet && waited < DRAIN_LIMIT);
    repeat (20) @(posedge clk);
    foreach (record_order[index]) begin
      if (record_order[index].no_record) begin
        record_order.delete(index);
      end
    end
    foreach (payload_order[index]) begin
      if (payload_order[index].no_payload) begin
        payload_order.delete(index);
      end
    end
    check(retire_order.size() == 0, $sformatf(
          "%s: %0d jobs never retired", phase, retire_order.size()));
    check(quiet, $sformatf(
          "%s: no drain after %0d cycles, %0d jobs open", phase, waited, open_jobs.size()));
    check(done_jobs == accepted_jobs, $sformatf(
          "%s: %0d completions for %0d jobs", phase, done_jobs, accepted_jobs));
    check(
        free_order.size() == 0 && record_order.size() == 0 && payload_order.size() == 0
          && write_order.size() == 0 && response_order.size() == 0 && done_expected.size() == 0,
        $sformatf("%s: work left over", phase));
    for (int slot = 0; slot < BUF_SLOTS; slot++) begin
      check(slot_owner[slot] == null, $sformatf("%s: slot %0d never returned", phase, slot));
    end
    check(u_mem.protocol_errors == 0, $sformatf(
          "%s: %0d AXI protocol errors", phase, u_mem.protocol_errors));
    $display("%0d: %s done, %0d jobs, %0d LOST, %0d with errors", cycle, phase, done_jobs,
             lost_jobs, error_jobs);
  endtask

  // Close and open a stopped group, as software clears an error stop
  task automatic recover_group(group_t group);
    if (group_stopped[group] || recovering[group]) begin
      @(negedge clk);
      close_next[group] = 1'b1;
      repeat (10) @(negedge clk);
      open_next[group] = 1'b1;
      repeat (10) @(negedge clk);
      recovering[group] = 1'b0;
    end
  endtask

  task automatic run_jobs(int unsigned count);
    int unsigned target;
    target = jobs_made + count;
    tracker_on = 1'b1;
    while (jobs_made < target) begin
      @(posedge clk);
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_scoreboard();
    accepted_jobs = 0;
    done_jobs = 0;
    first_access = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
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
    if (test_name == "receiver") begin
      repeat (limit) @(posedge clk);
      $display("ERROR watchdog: no end within %0d cycles (%0d jobs made, %0d passed, %0d failed)",
               limit, jobs_made, passed, failed);
      $fatal(1, "TEST FAILED");
    end
  end

  // TEST SEQUENCE
  // The test runs under +TEST=receiver and otherwise holds its DUT in reset.
  initial begin
    longint unsigned start_cycle;
    int unsigned     start_beats;
    real             beat_rate;
    string           test_name;
    int unsigned     start_errors;
    int unsigned     start_stops;
    int unsigned     start_count;

    test_name = "";
    void'($value$plusargs("TEST=%s", test_name));
    void'($urandom(SEED));
    configure();
    clear_scoreboard();
    #1 rst_n = 1'b0;
    if (test_name != "receiver") begin
      wait (1'b0);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every edge length on its own
    use_fixed_len = 1'b1;
    lost_pct = 0;
    for (int index = 0; index < 18; index++) begin
      fixed_len = EDGE_LENS[index];
      run_jobs(1);
      drain($sformatf("length %0d", fixed_len));
    end
    use_fixed_len = 1'b0;
    lost_pct = 100;
    run_jobs(4);
    drain("LOST alone");

    // The second burst of a 700-byte DATA answered in error: no record for
    // its PSN, and the group's later jobs are dropped
    lost_pct = 0;
    use_fixed_len = 1'b1;
    fixed_len = 700;
    groups_used = 1;
    u_mem.aw_ready_pct = 100;
    u_mem.b_fail_low = {
      regs_cfg[0].ring_base + (ADDR_W - SLOT_SHIFT)'(ring_index(0, next_psn[0])), 12'h100
    };
    u_mem.b_fail_high = u_mem.b_fail_low + ADDR_W'(BURST_BYTES);
    start_errors = error_jobs;
    start_stops = stops;
    run_jobs(4);
    drain("failed burst");
    $display("failed burst: %0d failed jobs, %0d stops", error_jobs - start_errors,
             stops - start_stops);
    check(error_jobs - start_errors == 1 && stops - start_stops == 1, $sformatf(
          "failed burst: %0d failed jobs and %0d stops, expected one each",
          error_jobs - start_errors,
          stops - start_stops
          ));
    recover_group(0);

    // Every burst of a 2,000-byte DATA answered in error, all issued before
    // the first response, each counted once
    fixed_len = 2000;
    u_mem.latency_min = 300;
    u_mem.latency_max = 310;
    u_mem.b_fail_low = {
      regs_cfg[0].ring_base + (ADDR_W - SLOT_SHIFT)'(ring_index(0, next_psn[0])), 12'h000
    };
    u_mem.b_fail_high = u_mem.b_fail_low + ADDR_W'(SEG_BYTES_MAX);
    start_count = axi_errors;
    run_jobs(1);
    drain("all bursts failed");
    $display("all bursts failed: AXI_ERROR counted %0d times", axi_errors - start_count);
    check(axi_errors - start_count == 8, $sformatf(
          "all bursts failed: AXI_ERROR counted %0d for 8 failed bursts", axi_errors - start_count
          ));
    recover_group(0);
    u_mem.b_fail_low = '0;
    u_mem.b_fail_high = '0;
    u_mem.latency_min = 2;
    u_mem.latency_max = 40;
    u_mem.aw_ready_pct = 70;
    groups_used = GROUPS;
    use_fixed_len = 1'b0;

    // Random traffic
    lost_pct = 20;
    run_jobs(500);
    drain("random");

    // Slow memory and heavy backpressure
    u_mem.latency_min = 20;
    u_mem.latency_max = 300;
    u_mem.aw_ready_pct = 25;
    u_mem.w_ready_pct = 30;
    u_mem.b_gap_pct = 60;
    run_jobs(200);
    drain("backpressure");

    // Write error responses
    u_mem.latency_min = 2;
    u_mem.latency_max = 60;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct = 70;
    u_mem.b_gap_pct = 20;
    u_mem.b_error_pct = 10;
    auto_recover = 1'b1;
    run_jobs(300);
    drain("error responses");
    auto_recover = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      recover_group(group_t'(group));
    end
    u_mem.b_error_pct = 0;

    // Streaming full segments against long write latency
    u_mem.latency_min = 150;
    u_mem.latency_max = 200;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.b_gap_pct = 0;
    lost_pct = 0;
    job_pct = 100;
    use_fixed_len = 1'b1;
    fixed_len = 4096;
    run_jobs(4);
    start_cycle = cycle;
    start_beats = w_beats;
    run_jobs(40);
    beat_rate = real'(w_beats - start_beats) / real'(cycle - start_cycle);
    check(beat_rate > 0.9, $sformatf("streaming reached %0.3f write beats per cycle", beat_rate));
    $display("streaming: %0.3f write beats per cycle", beat_rate);
    drain("streaming");
    use_fixed_len = 1'b0;
    lost_pct = 20;
    job_pct = 50;
    u_mem.latency_min = 2;
    u_mem.latency_max = 40;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct = 70;
    u_mem.b_gap_pct = 20;

    // A group closed and reopened while placements of the old epoch wait for
    // their write responses, then closed again at random points of traffic
    u_mem.latency_min = 150;
    u_mem.latency_max = 300;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.b_gap_pct = 0;
    job_pct = 100;
    groups_used = 3;
    for (int round = 0; round < 12; round++) begin
      group_t victim;
      victim = group_t'(round % 3);
      tracker_on = 1'b1;
      repeat (200 + $urandom_range(400)) @(posedge clk);
      @(negedge clk);
      close_next[victim] = 1'b1;
      repeat (20 + $urandom_range(200)) @(negedge clk);
      open_next[victim] = 1'b1;
      repeat (100) @(posedge clk);
    end
    drain("reopen");
    groups_used = GROUPS;
    check(dropped_jobs >= 12, $sformatf("reopen: %0d jobs dropped in 12 closes", dropped_jobs));
    $display("reopen: %0d jobs of closed groups retired without a record", dropped_jobs);

    // Sixteen closes and opens of a group while its jobs wait for their write
    // responses, which brings a four-bit epoch round to theirs. Every one of
    // them completes marked stale.
    stale_before = stale_done;
    u_mem.latency_min = 1500;
    u_mem.latency_max = 1500;
    groups_used = 1;
    run_jobs(4);
    tracker_on = 1'b0;
    repeat (20) @(posedge clk);
    for (int restart = 0; restart < 16; restart++) begin
      @(negedge clk);
      close_next[0] = 1'b1;
      repeat (30) @(negedge clk);
      open_next[0] = 1'b1;
      repeat (30) @(negedge clk);
    end
    drain("sixteen restarts");
    groups_used = GROUPS;
    check(stale_done - stale_before >= 4, $sformatf(
          "sixteen restarts: %0d completions marked stale", stale_done - stale_before));
    job_pct = 50;
    u_mem.latency_min = 2;
    u_mem.latency_max = 40;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct = 70;
    u_mem.b_gap_pct = 20;

    // Reset in mid-traffic, then a job in the first cycle after it
    tracker_on = 1'b1;
    repeat (3000) @(posedge clk);
    apply_reset(3);
    run_jobs(200);
    drain("after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
