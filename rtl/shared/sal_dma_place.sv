// Receiver write path of the host DMA: payload placement and completion records.
module sal_dma_place
  import sal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  running,
    input grp_cfg_t [GROUPS-1:0] regs_dma_grp_cfg,
    input logic     [GROUPS-1:0] regs_dma_grp_open,
    input logic     [GROUPS-1:0] regs_dma_grp_close,

    // PLACEMENT JOBS
    input  logic        track_dma_place_valid,
    input  place_job_t  track_dma_place,
    output logic        dma_track_place_ready,
    output logic        dma_track_done_valid,
    output place_done_t dma_track_done,
    output logic        place_error_valid,
    output group_t      place_error_group,
    output logic        place_error_count,

    // RECEIVE BUFFER
    output logic                       dma_buf_rd_en,
    output block_addr_t                dma_buf_rd_addr,
    input  logic      [    DATA_W-1:0] buf_dma_rd_data,
    output logic                       dma_rx_free_valid,
    output buf_slot_t                  dma_rx_free_slot,

    // AXI WRITE
    output logic [ AXI_ID_W-1:0] dma_mem_awid,
    output logic [   ADDR_W-1:0] dma_mem_awaddr,
    output logic [AXI_LEN_W-1:0] dma_mem_awlen,
    output logic                 dma_mem_awvalid,
    input  logic                 mem_dma_awready,
    output logic [   DATA_W-1:0] dma_mem_wdata,
    output logic [   KEEP_W-1:0] dma_mem_wstrb,
    output logic                 dma_mem_wlast,
    output logic                 dma_mem_wvalid,
    input  logic                 mem_dma_wready,
    input  logic [          1:0] mem_dma_bresp,
    input  logic                 mem_dma_bvalid,
    output logic                 dma_mem_bready
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned PTR_W = ENTRY_W + 1;
  localparam int unsigned BURST_W = $clog2(BURSTS_PER_SEG);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned TAIL_W = $clog2(KEEP_W);
  localparam int unsigned COUNT_W = BURST_W + 1;
  localparam int unsigned PAGE_W = ADDR_W - SLOT_SHIFT;
  localparam int unsigned RECORD_ADDR_W = ADDR_W - RECORD_SHIFT;
  localparam int unsigned PAGE_HIGH_W = PAGE_W - PSN_W;
  localparam int unsigned RECORD_HIGH_W = RECORD_ADDR_W - PSN_W;
  localparam int unsigned RECORD_W = 64;
  localparam int unsigned AW_W = ADDR_W + AXI_LEN_W;
  localparam int unsigned TRACK_W = 2 + ENTRY_W;
  localparam int unsigned TRACK_COUNT_W = $clog2(WRITES_MAX + 1);
  localparam len_t SEG_LEN_LIMIT = len_t'(SEG_BYTES_MAX);

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [RECORD_ADDR_W-1:0] record_addr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [PAGE_HIGH_W-1:0] page_high_t;
  typedef logic [RECORD_HIGH_W-1:0] record_high_t;

  localparam int unsigned ADDR_FIELDS_W = PAGE_HIGH_W + RECORD_HIGH_W + 2 * $bits(psn_halves_t);

  // ENTRY TABLE
  // Entries are taken in job order. Four pointers walk the table: payload
  // issue, record issue and retirement follow the allocation pointer.
  place_job_t   [ENTRIES-1:0] entry_job_q;
  page_high_t   [ENTRIES-1:0] entry_page_high_q;
  psn_halves_t  [ENTRIES-1:0] entry_page_sum_q;
  record_high_t [ENTRIES-1:0] entry_record_high_q;
  psn_halves_t  [ENTRIES-1:0] entry_record_sum_q;
  page_t        [ENTRIES-1:0] entry_page;
  record_addr_t [ENTRIES-1:0] entry_record_addr;
  count_t       [ENTRIES-1:0] entry_bursts_q;
  beat_t        [ENTRIES-1:0] entry_tail_arlen_q;
  count_t       [ENTRIES-1:0] entry_acked_q;
  logic         [ENTRIES-1:0] entry_error_q;
  logic         [ENTRIES-1:0] entry_stale_q;

  ptr_t                       tail_q;
  ptr_t                       pay_q;
  ptr_t                       record_q;
  ptr_t                       head_q;

  // JOB INTAKE
  logic                       job_accept;
  logic                       setup_valid_q;
  place_job_t                 setup_job_q;
  // Whole records are selected here and only some of their fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  grp_cfg_t                   intake_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  psn_t                       intake_psn_mask;
  psn_t                       intake_index;
  page_t                      setup_ring_base_q;
  record_addr_t               setup_record_base_q;
  psn_t                       setup_index_q;
  logic                       setup_payload;
  place_job_t                 setup_entry_job;
  len_t                       setup_len;
  count_t                     setup_bursts;
  beat_t                      setup_tail_arlen;
  psn_halves_t                setup_page_sum;
  psn_halves_t                setup_record_sum;
  ptr_t                       entry_count;

  // Ring addresses
  // The halves of base plus index are added at setup, and each entry resolves
  // the carries from its own flops ahead of the issue select. A 24-bit carry
  // chain and the increment above it did not fit in the setup cycle.
  function automatic record_addr_t index_join(input record_high_t high, input psn_halves_t sum);
    logic [PSN_W:0] joined;
    joined = psn_halves_join(sum);
    return {high + RECORD_HIGH_W'(joined[PSN_W]), joined[PSN_W-1:0]};
  endfunction

  assign entry_count = tail_q - head_q;
  assign dma_track_place_ready = running
      && ((PTR_W + 1)'(entry_count) + (PTR_W + 1)'(setup_valid_q) < (PTR_W + 1)'(ENTRIES));
  assign job_accept = track_dma_place_valid && dma_track_place_ready;

  // GROUP CLOSURE
  // Work of a group that is closed, reopened or stopped by an error after its
  // job was taken is stale: payload not yet issued and the record are
  // skipped, and the entry retires with a completion of its old epoch. Jobs
  // taken while the group is closed or stopped are stale as well. After a
  // disable the tracker offers at most the job already in its output
  // register, which is stale here until it is taken, also when the group is
  // opened again before the tracker has handled the close.
  logic   [GROUPS-1:0] group_event;
  logic   [GROUPS-1:0] group_drop;
  logic   [GROUPS-1:0] stop_event;
  logic   [GROUPS-1:0] closed_q;
  logic   [GROUPS-1:0] stopped_q;
  logic   [GROUPS-1:0] drop_next_q;
  logic                intake_stale;
  logic                setup_stale_q;
  logic                setup_stale;
  logic                b_error;
  logic                stop_live;
  logic                stop_now;
  group_t              stop_group;

  assign group_event = regs_dma_grp_open | regs_dma_grp_close;
  assign group_drop  = group_event | stop_event;

  for (genvar g = 0; g < GROUPS; g++) begin : g_closure
    logic offered;
    logic taken;

    assign offered = track_dma_place_valid && (track_dma_place.group == group_t'(g));
    assign taken   = job_accept && (track_dma_place.group == group_t'(g));

    sal_reg u_closed (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_event[g]),
        .d    (regs_dma_grp_close[g]),
        .q    (closed_q[g])
    );

    sal_reg u_stopped (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_dma_grp_open[g] || stop_event[g]),
        .d    (!regs_dma_grp_open[g]),
        .q    (stopped_q[g])
    );

    sal_reg u_drop_next (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_dma_grp_open[g] || taken),
        .d    (regs_dma_grp_open[g] && offered && !taken),
        .q    (drop_next_q[g])
    );
  end

  assign intake_stale = closed_q[track_dma_place.group] || stopped_q[track_dma_place.group]
      || drop_next_q[track_dma_place.group] || group_drop[track_dma_place.group];

  sal_reg u_setup_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_accept || setup_valid_q),
      .d    (job_accept),
      .q    (setup_valid_q)
  );

  // The group's ring bases and the masked ring index are taken with the job,
  // so that the configuration select and the address adds fall in different
  // cycles.
  assign intake_cfg = regs_dma_grp_cfg[track_dma_place.group];

  always_comb begin
    for (int bit_index = 0; bit_index < PSN_W; bit_index++) begin
      intake_psn_mask[bit_index] = intake_cfg.ring_log2 > RING_LOG2_W'(bit_index);
    end
  end

  assign intake_index = track_dma_place.psn & intake_psn_mask;

  sal_reg_nr #(
      .WIDTH($bits(place_job_t) + 1 + PAGE_W + RECORD_ADDR_W + PSN_W)
  ) u_setup_job (
      .clk(clk),
      .en(job_accept),
      .d({
        track_dma_place, intake_stale, intake_cfg.ring_base, intake_cfg.record_base, intake_index
      }),
      .q({setup_job_q, setup_stale_q, setup_ring_base_q, setup_record_base_q, setup_index_q})
  );

  assign setup_stale = setup_stale_q || group_drop[setup_job_q.group];

  // Lengths and address sums are latched one cycle after the job is taken.
  assign setup_payload = setup_job_q.status == CPL_OK;
  assign setup_len = setup_job_q.len[LEN_W-1] ? SEG_LEN_LIMIT : setup_job_q.len;
  assign setup_bursts = setup_payload
      ? count_t'(setup_len[LEN_W-1:8]) + count_t'(|setup_len[7:0]) : '0;

  always_comb begin
    logic [BEAT_W:0] tail_beats;
    tail_beats = (BEAT_W + 1)'(setup_len[7:4]) + (BEAT_W + 1)'(|setup_len[3:0]);
    if (setup_len[7:0] == '0) begin
      setup_tail_arlen = '1;
    end else begin
      setup_tail_arlen = beat_t'(tail_beats - 1'b1);
    end
  end

  always_comb begin
    setup_entry_job = setup_job_q;
    setup_entry_job.len = setup_len;
  end

  assign setup_page_sum   = psn_halves(setup_ring_base_q[PSN_W-1:0], setup_index_q);
  assign setup_record_sum = psn_halves(setup_record_base_q[PSN_W-1:0], setup_index_q);

  // PAYLOAD ISSUE
  logic       pay_pending;
  entry_t     pay_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  place_job_t pay_job;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t     pay_bursts;
  burst_t     pay_burst_q;
  logic       pay_final;
  logic       pay_push;
  logic       pay_skip;
  logic       pay_drop;
  logic       pay_cut;
  logic       cut_push;
  logic       pay_advance;
  logic       zero_free;
  logic       wdata_free_valid;
  buf_slot_t  wdata_free_slot;

  assign pay_pending = pay_q != tail_q;
  assign pay_entry = entry_t'(pay_q);
  assign pay_job = entry_job_q[pay_entry];
  assign pay_bursts = entry_bursts_q[pay_entry];
  assign pay_final = count_t'(pay_burst_q) + 1'b1 == pay_bursts;

  // An OK job without payload still owns its buffer slot. Its release waits
  // for a cycle in which the data engine frees no slot. A stale job drops its
  // payload the same way. When some of its bursts are already out, its slot
  // is freed by the data engine behind them instead.
  assign pay_drop = entry_stale_q[pay_entry] && (pay_burst_q == '0);
  assign pay_cut = pay_pending && entry_stale_q[pay_entry] && (pay_burst_q != '0);
  assign pay_skip = pay_pending && ((pay_bursts == '0) || pay_drop)
      && !((pay_job.status == CPL_OK) && wdata_free_valid);
  assign zero_free = pay_skip && (pay_job.status == CPL_OK);

  // RECORD ISSUE
  logic                      record_pending;
  entry_t                    record_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  place_job_t                record_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      record_ready;
  logic                      record_push;
  logic                      record_drop;
  logic                      drop_push;
  logic       [RECORD_W-1:0] record_data;

  assign record_pending = record_q != pay_q;
  assign record_entry = entry_t'(record_q);
  assign record_job = entry_job_q[record_entry];
  assign record_ready = record_pending && !entry_stale_q[record_entry]
      && (entry_acked_q[record_entry] == entry_bursts_q[record_entry])
      && !b_error;

  // A stale entry leaves a marker in the response queue instead of its record,
  // so it retires in order behind its payload writes.
  assign record_drop = record_pending && entry_stale_q[record_entry];

  always_comb begin
    record_data = '0;
    record_data[23:0] = record_job.psn;
    record_data[63:56] = 8'(record_job.group);
    if (record_job.status == CPL_OK) begin
      record_data[31:24] = 8'd1;
      record_data[47:32] = 16'(record_job.len);
      record_data[55:48] = record_job.opcode;
    end else begin
      record_data[31:24] = 8'd2;
    end
  end

  // WRITE ADDRESS
  // Records go ahead of payload, because each one holds back its entry and
  // every later entry from retiring. In the cycle an error stops a group its
  // entries are not yet stale, so no write is queued in the cycle after any
  // error response. This costs one cycle per error and keeps the stop off the
  // issue path.
  logic                 aw_in_ready;
  logic                 desc_ready;
  logic                 track_in_ready;
  logic                 aw_room;
  logic                 aw_push;
  logic [     AW_W-1:0] aw_in_data;
  logic [     AW_W-1:0] aw_out_data;
  logic [   ADDR_W-1:0] pay_addr;
  logic [AXI_LEN_W-1:0] pay_len;

  assign aw_room = aw_in_ready && desc_ready && track_in_ready;
  assign record_push = record_ready && aw_room;
  assign drop_push = record_drop && track_in_ready;
  assign pay_push = pay_pending && (pay_bursts != '0) && !entry_stale_q[pay_entry] && aw_room
      && !record_ready && !record_drop && !b_error;
  assign cut_push = pay_cut && desc_ready && !record_ready && !record_drop;
  assign pay_advance = pay_skip || cut_push || (pay_push && pay_final);
  assign aw_push = record_push || pay_push;

  assign pay_addr = {entry_page[pay_entry], pay_burst_q, 8'h00};
  assign pay_len = AXI_LEN_W'(pay_final ? entry_tail_arlen_q[pay_entry] : beat_t'(BURST_BEATS - 1));
  assign aw_in_data = record_push
      ? {entry_record_addr[record_entry], RECORD_SHIFT'(0), AXI_LEN_W'(0)}
      : {pay_addr, pay_len};

  sal_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in_data),
      .out_valid(dma_mem_awvalid),
      .out_ready(mem_dma_awready),
      .out_data (aw_out_data)
  );

  assign {dma_mem_awaddr, dma_mem_awlen} = aw_out_data;
  assign dma_mem_awid = '0;

  sal_reg #(
      .WIDTH(BURST_W)
  ) u_pay_burst (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pay_push || cut_push),
      .d    ((pay_final || cut_push) ? '0 : pay_burst_q + 1'b1),
      .q    (pay_burst_q)
  );

  // WRITE DATA
  sal_dma_wdata #(
      .RECORD_W(RECORD_W)
  ) u_wdata (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (aw_push || cut_push),
      .desc_ready      (desc_ready),
      .desc_record     (record_push),
      .desc_free       (cut_push),
      .desc_record_data(record_data),
      .desc_slot       (pay_job.slot),
      .desc_burst      (pay_burst_q),
      .desc_arlen      (beat_t'(pay_len)),
      .desc_seg_last   (pay_final),
      .desc_tail       (pay_job.len[TAIL_W-1:0]),
      .dma_buf_rd_en   (dma_buf_rd_en),
      .dma_buf_rd_addr (dma_buf_rd_addr),
      .buf_dma_rd_data (buf_dma_rd_data),
      .wdata_free_valid(wdata_free_valid),
      .wdata_free_slot (wdata_free_slot),
      .dma_mem_wdata   (dma_mem_wdata),
      .dma_mem_wstrb   (dma_mem_wstrb),
      .dma_mem_wlast   (dma_mem_wlast),
      .dma_mem_wvalid  (dma_mem_wvalid),
      .mem_dma_wready  (mem_dma_wready)
  );

  // BUFFER SLOT RETURN
  logic free_valid_q;

  sal_reg u_free_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (wdata_free_valid || zero_free || free_valid_q),
      .d    (wdata_free_valid || zero_free),
      .q    (free_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(BUF_SLOT_W)
  ) u_free_slot (
      .clk(clk),
      .en (wdata_free_valid || zero_free),
      .d  (wdata_free_valid ? wdata_free_slot : pay_job.slot),
      .q  (dma_rx_free_slot)
  );

  assign dma_rx_free_valid = free_valid_q;

  // OUTSTANDING WRITES
  // B responses return in AW order on the single ID, so a FIFO of entry
  // numbers tells which entry each response belongs to.
  logic                       track_valid;
  logic                       track_retires;
  logic   [      TRACK_W-1:0] track_in_data;
  logic   [      TRACK_W-1:0] track_out;
  logic   [TRACK_COUNT_W-1:0] track_count;
  logic                       track_record;
  logic                       track_drop;
  entry_t                     track_entry;
  logic                       drop_retire;
  logic                       b_take;
  logic                       b_valid_q;
  logic                       b_error_q;
  logic                       b_payload;
  logic                       b_record;

  assign track_retires = record_push || drop_push;
  assign track_in_data = {track_retires, drop_push, track_retires ? record_entry : pay_entry};

  sal_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(WRITES_MAX)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push || drop_push),
      .in_ready (track_in_ready),
      .in_data  (track_in_data),
      .out_valid(track_valid),
      .out_ready(b_valid_q || drop_retire),
      .out_data (track_out),
      .count    (track_count)
  );

  assign {track_record, track_drop, track_entry} = track_out;

  // A response is taken only while the queue head is settled, at most every
  // second cycle, so a marker at the head is never mistaken for a write.
  assign dma_mem_bready = running && track_valid && !track_drop && !b_valid_q;
  assign b_take = mem_dma_bvalid && dma_mem_bready;
  assign drop_retire = track_valid && track_drop && !b_valid_q;

  sal_reg u_b_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (b_take || b_valid_q),
      .d    (b_take),
      .q    (b_valid_q)
  );

  sal_reg_nr u_b_error (
      .clk(clk),
      .en (b_take),
      .d  (mem_dma_bresp[1]),
      .q  (b_error_q)
  );

  assign b_payload = b_valid_q && !track_record;
  assign b_record  = b_valid_q && track_record;

  // ERROR STOP
  // A write answered in error stops its group one cycle after the response
  // is taken: every entry of the group turns stale as on a close, and the
  // failed entry retires without a record. An error of a stale entry is
  // counted but stops nothing, because the group has been closed or reopened
  // since.
  /* verilator lint_off UNUSEDSIGNAL */
  place_job_t head_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       error_valid_q;
  logic       error_count_q;

  assign head_job = entry_job_q[track_entry];
  assign b_error = b_valid_q && b_error_q;
  assign stop_group = head_job.group;
  assign stop_live = b_error && !entry_stale_q[track_entry];
  assign stop_now = stop_live && !group_event[stop_group];

  // A close or open in the same cycle makes the group's entries stale anyway,
  // so the stale marking leaves out that check to keep the register path
  // into the job intake short.
  for (genvar g = 0; g < GROUPS; g++) begin : g_stop
    assign stop_event[g] = stop_live && (stop_group == group_t'(g));
  end

  sal_reg #(
      .WIDTH(2)
  ) u_error_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (b_valid_q || error_valid_q || error_count_q),
      .d    ({stop_now, b_error}),
      .q    ({error_valid_q, error_count_q})
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W)
  ) u_error_group (
      .clk(clk),
      .en (stop_now),
      .d  (stop_group),
      .q  (place_error_group)
  );

  assign place_error_valid = error_valid_q;
  assign place_error_count = error_count_q;

  // RETIREMENT
  // An entry closed, reopened or stopped by another entry's error tells the
  // tracker so, because the tracker's epoch can have come round again by
  // the time the last of its writes is answered.
  logic        retire;
  logic        done_error;
  logic        done_valid_q;
  place_done_t done_d;

  assign retire     = b_record || drop_retire;
  assign done_error = entry_error_q[track_entry] || (b_record && stop_now);

  always_comb begin
    done_d       = '0;
    done_d.group = head_job.group;
    done_d.psn   = head_job.psn;
    done_d.epoch = head_job.epoch;
    done_d.stale = entry_stale_q[track_entry] && !done_error;
    done_d.error = done_error;
  end

  sal_reg u_done_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (retire || done_valid_q),
      .d    (retire),
      .q    (done_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(place_done_t))
  ) u_done (
      .clk(clk),
      .en (retire),
      .d  (done_d),
      .q  (dma_track_done)
  );

  assign dma_track_done_valid = done_valid_q;

  // POINTERS
  sal_reg #(
      .WIDTH(PTR_W)
  ) u_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (setup_valid_q),
      .d    (tail_q + 1'b1),
      .q    (tail_q)
  );

  sal_reg #(
      .WIDTH(PTR_W)
  ) u_pay (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pay_advance),
      .d    (pay_q + 1'b1),
      .q    (pay_q)
  );

  sal_reg #(
      .WIDTH(PTR_W)
  ) u_record (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (record_push || drop_push),
      .d    (record_q + 1'b1),
      .q    (record_q)
  );

  sal_reg #(
      .WIDTH(PTR_W)
  ) u_head (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (retire),
      .d    (head_q + 1'b1),
      .q    (head_q)
  );

  // ENTRIES
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic entry_alloc;
    logic entry_ack;
    logic entry_event;
    logic entry_closed;
    logic entry_fail;

    assign entry_alloc = setup_valid_q && (entry_t'(tail_q) == entry_t'(entry));
    assign entry_ack = b_payload && (track_entry == entry_t'(entry));
    assign entry_event = group_event[entry_job_q[entry].group];
    assign entry_closed = group_drop[entry_job_q[entry].group];
    assign entry_fail = stop_now && (track_entry == entry_t'(entry));
    assign entry_page[entry] = page_t'(index_join(
        record_high_t'(entry_page_high_q[entry]), entry_page_sum_q[entry]
    ));
    assign entry_record_addr[entry] = index_join(
        entry_record_high_q[entry], entry_record_sum_q[entry]
    );

    sal_reg_nr #(
        .WIDTH($bits(place_job_t) + ADDR_FIELDS_W + COUNT_W + BEAT_W)
    ) u_fields (
        .clk(clk),
        .en(entry_alloc),
        .d({
          setup_entry_job,
          page_high_t'(setup_ring_base_q[PAGE_W-1:PSN_W]),
          setup_page_sum,
          record_high_t'(setup_record_base_q[RECORD_ADDR_W-1:PSN_W]),
          setup_record_sum,
          setup_bursts,
          setup_tail_arlen
        }),
        .q({
          entry_job_q[entry],
          entry_page_high_q[entry],
          entry_page_sum_q[entry],
          entry_record_high_q[entry],
          entry_record_sum_q[entry],
          entry_bursts_q[entry],
          entry_tail_arlen_q[entry]
        })
    );

    sal_reg #(
        .WIDTH(COUNT_W)
    ) u_acked (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (entry_alloc || entry_ack),
        .d    (entry_alloc ? '0 : entry_acked_q[entry] + 1'b1),
        .q    (entry_acked_q[entry])
    );

    // A failed entry that is closed or reopened before it retires completes
    // without an error, as any other entry of the old run.
    sal_reg u_error (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (entry_alloc || entry_event || entry_fail),
        .d    (entry_fail && !entry_alloc),
        .q    (entry_error_q[entry])
    );

    sal_reg u_stale (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (entry_alloc || entry_closed),
        .d    (entry_alloc ? setup_stale : 1'b1),
        .q    (entry_stale_q[entry])
    );
  end

  logic unused_track_count;
  assign unused_track_count = ^{track_count, mem_dma_bresp[0]};

endmodule
