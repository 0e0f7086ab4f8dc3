// Frame receiver: validates every frame at line rate and routes what passes.
module sal_frame_rx
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_RECEIVER
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  gcfg_t                      regs_rx_gcfg,
    input  grp_cfg_t  [    GROUPS-1:0] regs_rx_grp_cfg,
    input  grp_ctl_t  [    GROUPS-1:0] regs_rx_grp_ctl,
    input  epoch_t    [    GROUPS-1:0] track_rx_epoch,
    input  logic                       unit_rx_init_done,
    input  logic      [    DATA_W-1:0] mac_rx_tdata,
    input  logic      [    KEEP_W-1:0] mac_rx_tkeep,
    input  logic                       mac_rx_tvalid,
    input  logic                       mac_rx_tlast,
    input  logic                       mac_rx_tuser,
    output logic                       rx_up_ctl_valid,
    output ctl_evt_t                   rx_up_ctl,
    input  logic                       up_rx_ctl_ready,
    output logic                       rx_down_ctl_valid,
    output ctl_evt_t                   rx_down_ctl,
    input  logic                       down_rx_ctl_ready,
    output logic                       rx_track_seg_valid,
    output rx_seg_t                    rx_track_seg,
    input  logic                       track_rx_seg_ready,
    output seg_seq_t                   rx_aggr_seg_seq,
    output logic                       rx_buf_wr_en,
    output block_addr_t                rx_buf_wr_addr,
    output slot_list_t [ BUF_SLOTS-1:0] rx_buf_entry_list,
    output logic      [    DATA_W-1:0] rx_buf_wr_data,
    input  logic                       track_rx_free_valid,
    input  buf_slot_t                  track_rx_free_slot,
    input  logic                       dma_rx_free_valid,
    input  buf_slot_t                  dma_rx_free_slot,
    output logic      [     STATS-1:0] rx_regs_stat
);

  localparam bit RECEIVER = BUILD == BUILD_RECEIVER;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned BYTES_W = 13;
  localparam int unsigned PAYLOAD_BEAT_W = $clog2(SEG_BEATS_MAX);
  localparam int unsigned CHECK_REASONS = 12;
  localparam int unsigned REASONS = CHECK_REASONS + 4;
  localparam int unsigned REASON_W = $clog2(REASONS);
  localparam int unsigned STAT_W = $clog2(STATS);
  localparam int unsigned CTL_DEPTH = 8;
  localparam int unsigned SEG_DEPTH = BUF_SLOTS;
  localparam int unsigned CTL_COUNT_W = $clog2(CTL_DEPTH + 1);
  localparam int unsigned SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned OPCODE_BYTE = 42;
  localparam int unsigned OPCODE_BIT = 8 * (OPCODE_BYTE - 2 * KEEP_W);
  localparam int unsigned CHECK_LENGTH = 5;
  localparam logic [BEAT_W-1:0] BEAT_MAX = '1;
  localparam logic [BEAT_W-1:0] LAST_HDR_BEAT = BEAT_W'(HDR_BEATS - 1);
  localparam logic [BEAT_W-1:0] PAYLOAD_END = BEAT_W'(HDR_BEATS + SEG_BEATS_MAX);
  localparam logic [BYTES_W-1:0] BYTES_MAX = '1;
  localparam logic [BYTES_W-1:0] FRAME_BYTES_MIN = BYTES_W'(HDR_BYTES);
  localparam logic [BYTES_W-1:0] FRAME_BYTES_MAX = BYTES_W'(HDR_BYTES + SEG_BYTES_MAX);

  // Reasons in counter order, from DROP_MAC_STATUS to DROP_NO_BUFFER
  localparam int unsigned REASON_MAC_STATUS = 0;
  localparam int unsigned REASON_RUNT = 1;
  localparam int unsigned REASON_OVERSIZE = 2;
  localparam int unsigned REASON_FIRST_CHECK = 3;
  localparam int unsigned REASON_NO_BUFFER = REASONS - 1;

  // What the end of a frame leaves for the decision.
  typedef struct packed {
    logic               ignore;        // first beat came before the block was ready
    logic               mac_error;
    logic               runt;
    logic               oversize;
    logic               length_error;
    logic [BYTES_W-1:0] bytes;
    logic               has_slot;
    buf_slot_t          slot;
  } tail_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              mac_error;
    logic              ready;      // block was ready when the beat arrived
  } in_beat_t;

  function automatic logic [4:0] keep_bytes(input logic [KEEP_W-1:0] keep);
    logic [4:0] count;
    count = '0;
    for (int unsigned i = 0; i < KEEP_W; i++) begin
      count = count + 5'(keep[i]);
    end
    return count;
  endfunction

  logic                                      synced_q;
  logic                                      in_valid_q;
  in_beat_t                                  in_beat_d;
  in_beat_t                                  in_beat_q;

  logic                                      frame_active_q;
  logic                                      frame_first;
  logic                                      frame_end;
  logic      [       BEAT_W-1:0]             beat_q;
  logic      [       BEAT_W-1:0]             beat_cur;
  logic      [      BYTES_W-1:0]             bytes_q;
  logic      [        BYTES_W:0]             bytes_sum;
  logic      [      BYTES_W-1:0]             bytes_cur;
  logic                                      keep_error_q;
  logic                                      keep_error_cur;
  logic                                      ignore_q;
  logic                                      ignore_cur;

  epoch_t    [       GROUPS-1:0]             group_epoch;
  logic      [       GROUPS-1:0]             epoch_low;

  logic      [    HDR_BEATS-1:0][DATA_W-1:0] hdr_q;
  logic                                      hdr_full;
  logic                                      check_go_q;

  logic      [CHECK_REASONS-1:0]             check_drop;
  logic      [             16:0]             check_frame_bytes;
  ctl_evt_t                                  check_evt;
  len_t                                      check_len;
  epoch_t                                    check_epoch;
  logic                                      check_stale;
  logic                                      check_segment;
  logic                                      check_up;
  logic                                      check_down;

  logic                                      alloc_try;
  logic                                      alloc;
  buf_slot_t                                 alloc_slot;
  buf_size_t                                 alloc_size;
  logic                                      has_slot_q;
  buf_slot_t                                 slot_q;
  buf_size_t                                 slot_size_q;
  logic                                      has_slot_cur;
  buf_slot_t                                 slot_cur;
  logic      [    BUF_SLOTS-1:0]             slot_used;

  tail_t                                     tail_s1_d;
  tail_t                                     tail_s1_q;
  tail_t                                     tail_s2_q;
  tail_t                                     tail_s2_out;
  tail_t                                     tail_s3_q;
  logic                                      tail_s1_valid_q;
  logic                                      tail_s2_valid_q;
  logic                                      tail_s3_valid_q;

  logic      [      REASONS-1:0]             reasons;
  logic      [     REASON_W-1:0]             first_reason;
  logic                                      counted;
  logic                                      accept;
  logic                                      drop_slot;
  logic                                      up_full;
  logic                                      down_full;
  logic                                      push_up;
  logic                                      push_down;
  logic                                      push_seg;
  logic                                      down_queue_ready;
  logic                                      seg_queue_ready;
  logic      [       STAT_W-1:0]             stat_index_d;
  logic      [       STAT_W-1:0]             stat_index_q;
  logic                                      stat_valid_q;
  rx_seg_t                                   seg_d;
  ctl_evt_t                                  ctl_d;
  seg_seq_t                                  track_queued_q;

  // INPUT STAGE
  // After reset the stream is entered only at a frame boundary: an idle
  // cycle or a tlast, so the tail of a frame cut by the reset is never taken
  // for a new frame.
  sal_reg u_synced (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!synced_q && (!mac_rx_tvalid || mac_rx_tlast)),
      .d    (1'b1),
      .q    (synced_q)
  );

  sal_reg u_in_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mac_rx_tvalid || in_valid_q),
      .d    (mac_rx_tvalid),
      .q    (in_valid_q)
  );

  assign in_beat_d.data = mac_rx_tdata;
  assign in_beat_d.keep = mac_rx_tkeep;
  assign in_beat_d.last = mac_rx_tlast;
  assign in_beat_d.mac_error = mac_rx_tuser;
  assign in_beat_d.ready = synced_q && unit_rx_init_done;

  sal_reg_nr #(
      .WIDTH($bits(in_beat_t))
  ) u_in_beat (
      .clk(clk),
      .en (mac_rx_tvalid),
      .d  (in_beat_d),
      .q  (in_beat_q)
  );

  // FRAME TRACKING
  assign frame_first = in_valid_q && !frame_active_q;
  assign frame_end = in_valid_q && in_beat_q.last;
  assign beat_cur = frame_active_q ? beat_q : '0;
  assign bytes_sum = (frame_active_q ? (BYTES_W + 1)'(bytes_q) : '0) + (BYTES_W + 1)'(keep_bytes(
      in_beat_q.keep
  ));
  assign bytes_cur = bytes_sum[BYTES_W] ? BYTES_MAX : bytes_sum[BYTES_W-1:0];
  assign keep_error_cur = (frame_active_q && keep_error_q)
      || (!in_beat_q.last && (in_beat_q.keep != '1));
  assign ignore_cur = frame_first ? !in_beat_q.ready : ignore_q;

  sal_reg u_frame_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_valid_q && (frame_active_q == in_beat_q.last)),
      .d    (!in_beat_q.last),
      .q    (frame_active_q)
  );

  sal_reg #(
      .WIDTH(BEAT_W)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_valid_q && !in_beat_q.last && (beat_cur != BEAT_MAX)),
      .d    (beat_cur + 1'b1),
      .q    (beat_q)
  );

  sal_reg #(
      .WIDTH(BYTES_W + 2)
  ) u_frame_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_valid_q && !in_beat_q.last),
      .d    ({bytes_cur, keep_error_cur, ignore_cur}),
      .q    ({bytes_q, keep_error_q, ignore_q})
  );

  // HEADER CAPTURE
  for (genvar beat = 0; beat < HDR_BEATS; beat++) begin : g_hdr
    sal_reg_nr #(
        .WIDTH(DATA_W)
    ) u_hdr_beat (
        .clk(clk),
        .en (in_valid_q && (beat_cur == BEAT_W'(unsigned'(beat))) && !ignore_cur),
        .d  (in_beat_q.data),
        .q  (hdr_q[beat])
    );
  end

  assign hdr_full = in_valid_q && (beat_cur == LAST_HDR_BEAT) && !ignore_cur;

  sal_reg u_check_go (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (hdr_full || check_go_q),
      .d    (hdr_full),
      .q    (check_go_q)
  );

  // GROUP EPOCHS
  // The source keeps no tracker epoch, so a group's disabled state stands in
  // for the low bit. A frame checked while its group was enabled is then
  // marked in the first cycle the enable bit reads clear, the cycle after the
  // disable write's pready, and keeps the mark through any later enable.
  if (RECEIVER) begin : g_tracker_epoch
    assign group_epoch = track_rx_epoch;
  end else begin : g_enable_epoch
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign group_epoch[g] = EPOCH_W'(!regs_rx_grp_ctl[g].enable);
    end
  end

  // Low bits for the stale marks
  for (genvar g = 0; g < GROUPS; g++) begin : g_epoch_low
    assign epoch_low[g] = group_epoch[g][0];
  end

  sal_frame_rx_check #(
      .BUILD(BUILD)
  ) u_check (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_check_gcfg     (regs_rx_gcfg),
      .regs_check_grp_cfg  (regs_rx_grp_cfg),
      .regs_check_grp_ctl  (regs_rx_grp_ctl),
      .rx_check_epoch      (group_epoch),
      .rx_check_go         (check_go_q),
      .rx_check_hdr        (hdr_q),
      .check_rx_drop       (check_drop),
      .check_rx_frame_bytes(check_frame_bytes),
      .check_rx_evt        (check_evt),
      .check_rx_len        (check_len),
      .check_rx_epoch      (check_epoch),
      .check_rx_stale      (check_stale),
      .check_rx_segment    (check_segment),
      .check_rx_up         (check_up),
      .check_rx_down       (check_down)
  );

  // RECEIVE BUFFER BLOCK
  // A DATA or REPAIR frame takes one slot for each started KiB of payload, any
  // free ones, at the fourth beat. The opcode is captured by then and the
  // first payload beat is still to come. The count comes from the IP total
  // length of the second beat. A free names the block's entry, whose list
  // returns every slot of the block.
  assign alloc_try = RECEIVER && hdr_full
      && ((opcode_e'(hdr_q[2][OPCODE_BIT+:8]) == OP_DATA)
      || (opcode_e'(hdr_q[2][OPCODE_BIT+:8]) == OP_REPAIR));

  if (RECEIVER) begin : g_slots
    localparam int unsigned FREES = 3;  // tracker, placement, drop
    localparam int unsigned ETH_HDR_BYTES = 14;
    localparam int unsigned IP_TOTAL_BYTE = ETH_HDR_BYTES + 2 - KEEP_W;  // in the second beat
    localparam logic [15:0] PAYLOAD_OFFSET = 16'(HDR_BYTES - ETH_HDR_BYTES);

    logic      [         15:0]                 ip_total_len;
    buf_size_t                                 size_d;
    buf_size_t                                 size_q;
    logic      [BLOCK_SLOTS-1:0]               room;
    logic      [    FREES-1:0]                 free_valid;
    logic      [    FREES-1:0]                 free_valid_q;
    buf_slot_t [    FREES-1:0]                 free_slot;
    buf_slot_t [    FREES-1:0]                 free_slot_q;
    logic      [BUF_SLOTS-1:0]                 entry_free;
    logic      [BUF_SLOTS-1:0][BUF_SIZE_W-1:0] entry_count;

    // BLOCK SIZE
    // Slots of the payload, minus one, registered from the second beat while
    // the third arrives, so the fourth beat only selects a flag. A bad length
    // field picks some size and the frame is dropped by the length checks.
    assign ip_total_len = {hdr_q[1][8*IP_TOTAL_BYTE+:8], hdr_q[1][8*(IP_TOTAL_BYTE+1)+:8]};

    always_comb begin
      size_d = '0;
      for (int count = 1; count < BLOCK_SLOTS; count++) begin
        if (ip_total_len > PAYLOAD_OFFSET + 16'(count * BUF_SLOT_BYTES)) begin
          size_d = buf_size_t'(count);
        end
      end
    end

    sal_reg #(
        .WIDTH(BUF_SIZE_W)
    ) u_size (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (in_valid_q && (beat_cur == BEAT_W'(2)) && (size_d != size_q)),
        .d    (size_d),
        .q    (size_q)
    );

    // RETURN
    // Every free is registered before the slot map, because the tracker's
    // drop choice and the frame decision would otherwise run on into the
    // room flags. A block is taken again three cycles after its free. The three
    // frees of a cycle name distinct blocks, all in use.
    always_comb begin
      free_valid = {drop_slot, dma_rx_free_valid, track_rx_free_valid};
      free_slot  = {tail_s3_q.slot, dma_rx_free_slot, track_rx_free_slot};
    end

    sal_reg #(
        .WIDTH(FREES)
    ) u_free_valid (
        .clk  (clk),
        .rst_n(rst_n),
        .en   ((free_valid != '0) || (free_valid_q != '0)),
        .d    (free_valid),
        .q    (free_valid_q)
    );

    sal_reg_nr #(
        .WIDTH(FREES * BUF_SLOT_W)
    ) u_free_slot (
        .clk(clk),
        .en (free_valid != '0),
        .d  (free_slot),
        .q  (free_slot_q)
    );

    always_comb begin
      entry_free = '0;
      for (int port = 0; port < FREES; port++) begin
        if (free_valid_q[port]) begin
          entry_free[free_slot_q[port]] = 1'b1;
        end
      end
    end

    sal_slot_alloc #(
        .SLOTS  (BUF_SLOTS),
        .COUNT_W(BUF_SIZE_W)
    ) u_slots (
        .clk        (clk),
        .rst_n      (rst_n),
        .take       (alloc),
        .take_count (size_q),
        .take_entry (alloc_slot),
        .room       (room),
        .entry_free (entry_free),
        .entry_list (rx_buf_entry_list),
        .entry_count(entry_count),
        .slot_used  (slot_used)
    );

    assign alloc = alloc_try && room[size_q];
    assign alloc_size = size_q;

    logic unused_entry_count;
    assign unused_entry_count = ^entry_count;
  end else begin : g_no_slots
    assign alloc = 1'b0;
    assign alloc_slot = '0;
    assign alloc_size = '0;
    assign slot_used = '0;
    assign rx_buf_entry_list = '0;
  end

  sal_reg u_has_slot (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (alloc || (frame_end && has_slot_q)),
      .d    (alloc && !frame_end),
      .q    (has_slot_q)
  );

  sal_reg_nr #(
      .WIDTH(BUF_SLOT_W + BUF_SIZE_W)
  ) u_slot (
      .clk(clk),
      .en (alloc),
      .d  ({alloc_slot, alloc_size}),
      .q  ({slot_q, slot_size_q})
  );

  assign has_slot_cur = alloc || has_slot_q;
  assign slot_cur = alloc ? alloc_slot : slot_q;

  // PAYLOAD WRITE
  logic [PAYLOAD_BEAT_W-1:0] payload_beat;
  logic                      payload_in_block;

  // Beats past the block are not written. Such a frame has a wrong length
  // field and is dropped.
  assign payload_beat = PAYLOAD_BEAT_W'(beat_cur - BEAT_W'(HDR_BEATS));
  assign payload_in_block = (payload_beat >> BUF_SLOT_BEAT_W) <= PAYLOAD_BEAT_W'(slot_size_q);
  assign rx_buf_wr_en = RECEIVER && in_valid_q && has_slot_q && (beat_cur > LAST_HDR_BEAT)
      && (beat_cur < PAYLOAD_END) && payload_in_block;
  assign rx_buf_wr_addr = {slot_q, payload_beat};
  assign rx_buf_wr_data = in_beat_q.data;

  // FRAME END
  always_comb begin
    tail_s1_d = '0;
    tail_s1_d.ignore = ignore_cur;
    tail_s1_d.mac_error = in_beat_q.mac_error;
    tail_s1_d.runt = bytes_cur < FRAME_BYTES_MIN;
    tail_s1_d.oversize = bytes_cur > FRAME_BYTES_MAX;
    tail_s1_d.length_error = keep_error_cur;
    tail_s1_d.bytes = bytes_cur;
    tail_s1_d.has_slot = has_slot_cur;
    tail_s1_d.slot = slot_cur;
  end

  // The header checks finish three cycles after the fourth beat, so the end
  // of a frame waits three cycles before the decision.
  sal_reg u_tail_s1_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (frame_end || tail_s1_valid_q),
      .d    (frame_end),
      .q    (tail_s1_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(tail_t))
  ) u_tail_s1 (
      .clk(clk),
      .en (frame_end),
      .d  (tail_s1_d),
      .q  (tail_s1_q)
  );

  sal_reg u_tail_s2_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tail_s1_valid_q || tail_s2_valid_q),
      .d    (tail_s1_valid_q),
      .q    (tail_s2_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(tail_t))
  ) u_tail_s2 (
      .clk(clk),
      .en (tail_s1_valid_q),
      .d  (tail_s1_q),
      .q  (tail_s2_q)
  );

  // The frame length is compared here, once the IP total length has been read.
  always_comb begin
    tail_s2_out = tail_s2_q;
    tail_s2_out.length_error = tail_s2_q.length_error
        || (17'(tail_s2_q.bytes) != check_frame_bytes);
  end

  sal_reg u_tail_s3_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (tail_s2_valid_q || tail_s3_valid_q),
      .d    (tail_s2_valid_q),
      .q    (tail_s3_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(tail_t))
  ) u_tail_s3 (
      .clk(clk),
      .en (tail_s2_valid_q),
      .d  (tail_s2_out),
      .q  (tail_s3_q)
  );

  // DECISION
  always_comb begin
    reasons = '0;
    reasons[REASON_MAC_STATUS] = tail_s3_q.mac_error;
    reasons[REASON_RUNT] = tail_s3_q.runt;
    reasons[REASON_OVERSIZE] = tail_s3_q.oversize;
    reasons[REASON_FIRST_CHECK+:CHECK_REASONS] = check_drop;
    reasons[REASON_FIRST_CHECK+CHECK_LENGTH] = check_drop[CHECK_LENGTH] || tail_s3_q.length_error;
    if (check_segment) begin
      reasons[REASON_NO_BUFFER] = !tail_s3_q.has_slot;
    end else if (check_up) begin
      reasons[REASON_NO_BUFFER] = up_full;
    end else begin
      reasons[REASON_NO_BUFFER] = down_full;
    end
  end

  always_comb begin
    first_reason = '0;
    for (int unsigned reason = REASONS; reason > 0; reason--) begin
      if (reasons[reason-1]) begin
        first_reason = REASON_W'(reason - 1);
      end
    end
  end

  assign counted = tail_s3_valid_q && !tail_s3_q.ignore;
  assign accept = counted && (reasons == '0);
  assign push_up = accept && check_up;
  assign push_down = RECEIVER && accept && check_down;
  assign push_seg = RECEIVER && accept && check_segment;
  assign drop_slot = tail_s3_valid_q && tail_s3_q.has_slot && !push_seg;

  assign stat_index_d = (reasons != '0)
      ? STAT_W'(ST_DROP_MAC_STATUS) + STAT_W'(first_reason)
      : STAT_W'(ST_RX_DATA) + STAT_W'(check_evt.opcode) - 1'b1;

  // CONTROL QUEUES
  logic [CTL_COUNT_W-1:0] up_count;

  always_comb begin
    ctl_d = check_evt;
    ctl_d.epoch = check_epoch;
    ctl_d.seg_seq = track_queued_q;
  end
  logic up_push_ready;

  // A queue counts as full from its own count, so the consumer's ready
  // never reaches the decision.
  assign up_full = up_count == CTL_COUNT_W'(CTL_DEPTH);

  assign seg_d.opcode = check_evt.opcode;
  assign seg_d.flags = check_evt.flags;
  assign seg_d.group = check_evt.group;
  assign seg_d.psn = check_evt.psn;
  assign seg_d.len = check_len;
  assign seg_d.slot = tail_s3_q.slot;
  assign seg_d.epoch = check_epoch;
  assign seg_d.stale = 1'b0;  // marked by the segment queue
  assign rx_aggr_seg_seq = track_queued_q;

  if (RECEIVER) begin : g_receiver_queues
    logic     [CTL_COUNT_W-1:0] down_count;
    logic     [SEG_COUNT_W-1:0] seg_count;
    logic                       unused_count;
    ctl_evt_t                   down_head;
    logic                       down_head_stale;
    rx_seg_t                    seg_head;
    logic                       seg_head_stale;

    // A frame queued for the tracker is stale once its group's epoch moves,
    // however long it waits.
    sal_fifo_stale #(
        .ENTRY_T(ctl_evt_t),
        .DEPTH  (CTL_DEPTH)
    ) u_down_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .epoch_low(epoch_low),
        .in_valid (push_down),
        .in_ready (down_queue_ready),
        .in_data  (ctl_d),
        .in_stale (check_stale),
        .out_valid(rx_down_ctl_valid),
        .out_ready(down_rx_ctl_ready),
        .out_data (down_head),
        .out_stale(down_head_stale),
        .count    (down_count)
    );

    always_comb begin
      rx_down_ctl       = down_head;
      rx_down_ctl.stale = down_head_stale;
    end

    // Child ACKs and NACKs for the aggregator are marked the same way.
    ctl_evt_t up_head;
    logic     up_head_stale;

    sal_fifo_stale #(
        .ENTRY_T(ctl_evt_t),
        .DEPTH  (CTL_DEPTH)
    ) u_up_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .epoch_low(epoch_low),
        .in_valid (push_up),
        .in_ready (up_push_ready),
        .in_data  (ctl_d),
        .in_stale (check_stale),
        .out_valid(rx_up_ctl_valid),
        .out_ready(up_rx_ctl_ready),
        .out_data (up_head),
        .out_stale(up_head_stale),
        .count    (up_count)
    );

    always_comb begin
      rx_up_ctl       = up_head;
      rx_up_ctl.stale = up_head_stale;
    end

    assign down_full = down_count == CTL_COUNT_W'(CTL_DEPTH);

    // One entry per slot, so a committed segment always finds room.
    sal_fifo_stale #(
        .ENTRY_T(rx_seg_t),
        .DEPTH  (SEG_DEPTH)
    ) u_seg_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .epoch_low(epoch_low),
        .in_valid (push_seg),
        .in_ready (seg_queue_ready),
        .in_data  (seg_d),
        .in_stale (check_stale),
        .out_valid(rx_track_seg_valid),
        .out_ready(track_rx_seg_ready),
        .out_data (seg_head),
        .out_stale(seg_head_stale),
        .count    (seg_count)
    );

    always_comb begin
      rx_track_seg       = seg_head;
      rx_track_seg.stale = seg_head_stale;
    end

    assign unused_count = ^{seg_count, down_head.stale, seg_head.stale, up_head.stale};

    // Frames queued for the tracker so far (segments, CONFIRMs and SYNCs),
    // stamped on each control event behind them
    sal_reg #(
        .WIDTH(SEG_SEQ_W)
    ) u_track_queued (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (push_seg || push_down),
        .d    (track_queued_q + 1'b1),
        .q    (track_queued_q)
    );
  end else begin : g_source_queues
    ctl_evt_t up_head;
    logic     up_head_stale;
    logic     unused_ports;

    // An ACK or NACK that waits while its group is disabled is stale, even
    // when the group is enabled again before the repair engine takes it.
    sal_fifo_stale #(
        .ENTRY_T(ctl_evt_t),
        .DEPTH  (CTL_DEPTH)
    ) u_up_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .epoch_low(epoch_low),
        .in_valid (push_up),
        .in_ready (up_push_ready),
        .in_data  (ctl_d),
        .in_stale (check_stale),
        .out_valid(rx_up_ctl_valid),
        .out_ready(up_rx_ctl_ready),
        .out_data (up_head),
        .out_stale(up_head_stale),
        .count    (up_count)
    );

    // The queue's mark lands a cycle after the enable bit falls, so the head
    // also shows the bit of its own cycle.
    always_comb begin
      rx_up_ctl       = up_head;
      rx_up_ctl.stale = up_head_stale || (up_head.epoch[0] != epoch_low[up_head.group]);
    end

    assign rx_down_ctl_valid = 1'b0;
    assign rx_down_ctl = '0;
    assign rx_track_seg_valid = 1'b0;
    assign rx_track_seg = '0;
    assign down_full = 1'b0;
    assign down_queue_ready = 1'b0;
    assign seg_queue_ready = 1'b0;
    assign track_queued_q = '0;
    assign unused_ports = ^{
      track_rx_epoch,
      up_head.stale,
      down_rx_ctl_ready,
      track_rx_seg_ready,
      track_rx_free_valid,
      track_rx_free_slot,
      dma_rx_free_valid,
      dma_rx_free_slot,
      seg_d,
      alloc_try,
      drop_slot,
      push_down
    };
  end

  // STATISTICS
  sal_reg u_stat_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (counted || stat_valid_q),
      .d    (counted),
      .q    (stat_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(STAT_W)
  ) u_stat_index (
      .clk(clk),
      .en (counted),
      .d  (stat_index_d),
      .q  (stat_index_q)
  );

  always_comb begin
    rx_regs_stat = '0;
    rx_regs_stat[stat_index_q] = stat_valid_q;
  end

  logic unused_signals;
  assign unused_signals = ^{
    up_push_ready, slot_used, check_len, check_down, tail_s3_q.bytes, down_queue_ready, seg_queue_ready
  };

endmodule
