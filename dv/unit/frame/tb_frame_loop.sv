// Loop test: each build's transmitter feeds the other build's receiver.
module tb_frame_loop (
    input bit run  // chosen by the test top
);

  import sal_pkg::*;
  import tb_frame_pkg::*;

  localparam int unsigned CLOCK_NS = 10;
  localparam int unsigned REQUESTS = 1500;
  localparam int unsigned CYCLE_LIMIT = 2000000;

  // What one receiver must deliver for one request.
  class delivery;
    opcode_e opcode;
    flags_t  flags;
    group_t  group;
    psn_t    psn;
    bitmap_t bitmap;
    len_t    len;
    bytes_t  payload;
  endclass

  logic                         clk = 1'b0;
  // The testbench samples the reset in its own clocked models.
  /* verilator lint_off SYNCASYNCNET */
  logic                         rst_n;
  /* verilator lint_on SYNCASYNCNET */

  gcfg_t                        source_gcfg;
  gcfg_t                        receiver_gcfg;
  grp_cfg_t    [    GROUPS-1:0] source_grp_cfg;
  grp_cfg_t    [    GROUPS-1:0] receiver_grp_cfg;
  grp_ctl_t    [    GROUPS-1:0] grp_ctl;

  // SOURCE TRANSMITTER TO RECEIVER RECEIVER
  logic                         down_ctl_valid;
  tx_ctl_t                      down_ctl;
  logic                         down_ctl_ready;
  logic                         seg_valid;
  tx_seg_t                      seg;
  logic                         seg_ready;
  logic                         buf_rd_en;
  block_addr_t                  buf_rd_addr;
  logic        [    DATA_W-1:0] buf_rd_data;
  logic                         tx_free_valid;
  tx_slot_t                     tx_free_slot;
  logic        [    DATA_W-1:0] down_tdata;
  logic        [    KEEP_W-1:0] down_tkeep;
  logic                         down_tvalid;
  logic                         down_tlast;
  logic                         down_tready;
  logic        [     STATS-1:0] source_tx_stat;
  logic                         rcv_up_valid;
  ctl_evt_t                     rcv_up_evt;
  logic                         rcv_down_valid;
  ctl_evt_t                     rcv_down_evt;
  logic                         rcv_down_ready;
  logic                         rcv_seg_valid;
  rx_seg_t                      rcv_seg;
  seg_seq_t                     rcv_seg_queued;
  logic                         rcv_seg_ready;
  logic                         rcv_wr_en;
  block_addr_t                  rcv_wr_addr;
  slot_list_t  [ BUF_SLOTS-1:0] rcv_entry_list;
  logic        [BUF_ADDR_W-1:0] rcv_buffer_addr;
  logic        [    DATA_W-1:0] rcv_wr_data;
  logic                         track_free_valid;
  buf_slot_t                    track_free_slot;
  logic        [     STATS-1:0] receiver_rx_stat;

  // RECEIVER TRANSMITTER TO SOURCE RECEIVER
  logic                         up_ctl_valid;
  tx_ctl_t                      up_ctl;
  logic                         up_ctl_ready;
  logic                         unused_seg_ready;
  logic                         unused_rd_en;
  block_addr_t                  unused_rd_addr;
  logic                         unused_free_valid;
  tx_slot_t                     unused_free_slot;
  logic        [    DATA_W-1:0] up_tdata;
  logic        [    KEEP_W-1:0] up_tkeep;
  logic                         up_tvalid;
  logic                         up_tlast;
  logic                         up_tready;
  logic        [     STATS-1:0] receiver_tx_stat;
  logic                         src_up_valid;
  ctl_evt_t                     src_up_evt;
  logic                         src_up_ready;
  logic                         src_down_valid;
  ctl_evt_t                     src_down_evt;
  logic                         src_seg_valid;
  rx_seg_t                      src_seg;
  seg_seq_t                     src_seg_queued;
  logic                         src_wr_en;
  block_addr_t                  src_wr_addr;
  slot_list_t  [ BUF_SLOTS-1:0] src_entry_list;
  logic        [    DATA_W-1:0] src_wr_data;
  logic        [     STATS-1:0] source_rx_stat;

  // TESTBENCH STATE
  int unsigned                  passed;
  int unsigned                  failed;
  int unsigned                  cycle;
  delivery                      expected_segs     [        $];
  delivery                      expected_down     [        $];
  delivery                      expected_up       [        $];
  int                           down_left;
  int                           up_left;
  int                           segs_left;
  bit                           slot_busy         [ TX_SLOTS];
  slots_t                       slot_list         [ TX_SLOTS];  // slots of the block from its entry
  int                           next_len;
  logic        [    DATA_W-1:0] tx_buffer         [BUF_WORDS];
  logic        [    DATA_W-1:0] rx_buffer         [BUF_WORDS];
  int unsigned                  tx_counts         [    STATS];
  int unsigned                  rx_counts         [    STATS];

  always #(CLOCK_NS / 2) if (run) clk = ~clk;

  sal_frame_tx #(
      .BUILD(BUILD_SOURCE)
  ) u_source_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_tx_gcfg     (source_gcfg),
      .regs_tx_grp_cfg  (source_grp_cfg),
      .unit_tx_ctl_valid(down_ctl_valid),
      .unit_tx_ctl      (down_ctl),
      .tx_unit_ctl_ready(down_ctl_ready),
      .unit_tx_last_ok  ('1),
      .unit_tx_grp_stop ('0),
      .dma_tx_seg_valid (seg_valid),
      .dma_tx_seg       (seg),
      .tx_dma_seg_ready (seg_ready),
      .tx_buf_rd_en     (buf_rd_en),
      .tx_buf_rd_addr   (buf_rd_addr),
      .buf_tx_rd_data   (buf_rd_data),
      .tx_dma_free_valid(tx_free_valid),
      .tx_dma_free_slot (tx_free_slot),
      .tx_mac_tdata     (down_tdata),
      .tx_mac_tkeep     (down_tkeep),
      .tx_mac_tvalid    (down_tvalid),
      .tx_mac_tlast     (down_tlast),
      .mac_tx_tready    (down_tready),
      .tx_regs_stat     (source_tx_stat)
  );

  // A beat crosses the link only on its handshake, so backpressure shows up
  // at the receiver as gaps inside a frame.
  sal_frame_rx #(
      .BUILD(BUILD_RECEIVER)
  ) u_receiver_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_rx_gcfg       (receiver_gcfg),
      .regs_rx_grp_cfg    (receiver_grp_cfg),
      .regs_rx_grp_ctl    (grp_ctl),
      .track_rx_epoch     ('0),
      .unit_rx_init_done  (1'b1),
      .mac_rx_tdata       (down_tdata),
      .mac_rx_tkeep       (down_tkeep),
      .mac_rx_tvalid      (down_tvalid && down_tready),
      .mac_rx_tlast       (down_tlast),
      .mac_rx_tuser       (1'b0),
      .rx_up_ctl_valid    (rcv_up_valid),
      .rx_up_ctl          (rcv_up_evt),
      .up_rx_ctl_ready    (1'b1),
      .rx_down_ctl_valid  (rcv_down_valid),
      .rx_down_ctl        (rcv_down_evt),
      .down_rx_ctl_ready  (rcv_down_ready),
      .rx_track_seg_valid (rcv_seg_valid),
      .rx_track_seg       (rcv_seg),
      .track_rx_seg_ready (rcv_seg_ready),
      .rx_aggr_seg_seq    (rcv_seg_queued),
      .rx_buf_wr_en       (rcv_wr_en),
      .rx_buf_wr_addr     (rcv_wr_addr),
      .rx_buf_entry_list  (rcv_entry_list),
      .rx_buf_wr_data     (rcv_wr_data),
      .track_rx_free_valid(track_free_valid),
      .track_rx_free_slot (track_free_slot),
      .dma_rx_free_valid  (1'b0),
      .dma_rx_free_slot   ('0),
      .rx_regs_stat       (receiver_rx_stat)
  );

  sal_frame_tx #(
      .BUILD(BUILD_RECEIVER)
  ) u_receiver_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_tx_gcfg     (receiver_gcfg),
      .regs_tx_grp_cfg  (receiver_grp_cfg),
      .unit_tx_ctl_valid(up_ctl_valid),
      .unit_tx_ctl      (up_ctl),
      .tx_unit_ctl_ready(up_ctl_ready),
      .unit_tx_last_ok  ('1),
      .unit_tx_grp_stop ('0),
      .dma_tx_seg_valid (1'b0),
      .dma_tx_seg       ('0),
      .tx_dma_seg_ready (unused_seg_ready),
      .tx_buf_rd_en     (unused_rd_en),
      .tx_buf_rd_addr   (unused_rd_addr),
      .buf_tx_rd_data   ('0),
      .tx_dma_free_valid(unused_free_valid),
      .tx_dma_free_slot (unused_free_slot),
      .tx_mac_tdata     (up_tdata),
      .tx_mac_tkeep     (up_tkeep),
      .tx_mac_tvalid    (up_tvalid),
      .tx_mac_tlast     (up_tlast),
      .mac_tx_tready    (up_tready),
      .tx_regs_stat     (receiver_tx_stat)
  );

  sal_frame_rx #(
      .BUILD(BUILD_SOURCE)
  ) u_source_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_rx_gcfg       (source_gcfg),
      .regs_rx_grp_cfg    (source_grp_cfg),
      .regs_rx_grp_ctl    (grp_ctl),
      .track_rx_epoch     ('0),
      .unit_rx_init_done  (1'b1),
      .mac_rx_tdata       (up_tdata),
      .mac_rx_tkeep       (up_tkeep),
      .mac_rx_tvalid      (up_tvalid && up_tready),
      .mac_rx_tlast       (up_tlast),
      .mac_rx_tuser       (1'b0),
      .rx_up_ctl_valid    (src_up_valid),
      .rx_up_ctl          (src_up_evt),
      .up_rx_ctl_ready    (src_up_ready),
      .rx_down_ctl_valid  (src_down_valid),
      .rx_down_ctl        (src_down_evt),
      .down_rx_ctl_ready  (1'b1),
      .rx_track_seg_valid (src_seg_valid),
      .rx_track_seg       (src_seg),
      .track_rx_seg_ready (1'b1),
      .rx_aggr_seg_seq    (src_seg_queued),
      .rx_buf_wr_en       (src_wr_en),
      .rx_buf_wr_addr     (src_wr_addr),
      .rx_buf_entry_list  (src_entry_list),
      .rx_buf_wr_data     (src_wr_data),
      .track_rx_free_valid(1'b0),
      .track_rx_free_slot ('0),
      .dma_rx_free_valid  (1'b0),
      .dma_rx_free_slot   ('0),
      .rx_regs_stat       (source_rx_stat)
  );

  // CHECK HELPERS
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void configure();
    source_gcfg = '0;
    source_gcfg.node_mac = 48'h02_00_00_00_00_01;
    source_gcfg.node_ip = 32'h0a00_0001;
    source_gcfg.udp_port = 16'hd5a0;
    source_gcfg.ip_ttl = 8'd64;
    source_gcfg.pace_rate = 16'h0ce4;
    receiver_gcfg = source_gcfg;
    receiver_gcfg.node_mac = 48'h02_00_00_00_00_02;
    receiver_gcfg.node_ip = 32'h0a00_0002;
    receiver_gcfg.pace_rate = '0;
    for (int g = 0; g < GROUPS; g++) begin
      source_grp_cfg[g] = '0;
      source_grp_cfg[g].group_ip = {8'd239, 8'd1, 8'd0, 8'(g)};
      source_grp_cfg[g].level = 4'd0;
      receiver_grp_cfg[g] = '0;
      receiver_grp_cfg[g].group_ip = source_grp_cfg[g].group_ip;
      receiver_grp_cfg[g].parent_ip = source_gcfg.node_ip;
      receiver_grp_cfg[g].parent_mac = source_gcfg.node_mac;
      receiver_grp_cfg[g].child_index = 3'(g);
      receiver_grp_cfg[g].level = 4'd1;
      grp_ctl[g] = '0;
      grp_ctl[g].enable = 1'b1;
    end
  endfunction

  function automatic tx_ctl_t random_ctl(input int opcode);
    tx_ctl_t request;
    request = '0;
    request.opcode = opcode_e'(8'(opcode));
    request.flags.released = (opcode == 5) && ($urandom_range(1) != 0);
    request.flags.partial = (opcode == 4) && ($urandom_range(1) != 0);
    request.group = group_t'($urandom);
    request.psn = psn_t'($urandom);
    request.bitmap = (opcode == 3 || opcode == 5) ? {$urandom, $urandom} : '0;
    return request;
  endfunction

  function automatic delivery from_ctl(input tx_ctl_t request);
    delivery item;
    item = new();
    item.opcode = request.opcode;
    item.flags = request.flags;
    item.group = request.group;
    item.psn = request.psn;
    item.bitmap = request.bitmap;
    item.len = '0;
    return item;
  endfunction

  // SOURCE SIDE
  function automatic int tx_word(input int entry, input int beat);
    return slot_list[entry][beat/TX_SLOT_BEATS] * TX_SLOT_BEATS + beat % TX_SLOT_BEATS;
  endfunction

  always_ff @(posedge clk) begin
    if (buf_rd_en) begin
      buf_rd_data <= tx_buffer[tx_word(
          int'(buf_rd_addr[BLOCK_BEAT_W+:TX_SLOT_W]), int'(buf_rd_addr[BLOCK_BEAT_W-1:0])
      )];
    end
  end

  task automatic source_side();
    delivery item;
    int slot;
    if (down_ctl_valid && down_ctl_ready) begin
      expected_down.push_back(from_ctl(down_ctl));
      down_ctl_valid <= 1'b0;
    end
    if ((!down_ctl_valid || down_ctl_ready) && (down_left > 0) && ($urandom_range(30) == 0)) begin
      down_ctl <= random_ctl(5 + $urandom_range(1));
      down_ctl_valid <= 1'b1;
      down_left--;
    end

    if (tx_free_valid) begin
      foreach (slot_list[tx_free_slot][place]) slot_busy[slot_list[tx_free_slot][place]] = 1'b0;
    end
    if (seg_valid && seg_ready) begin
      item = new();
      item.opcode = seg.repair ? OP_REPAIR : OP_DATA;
      item.flags = '0;
      item.flags.last = !seg.repair && seg.last;
      item.group = seg.group;
      item.psn = seg.psn;
      item.bitmap = '0;
      item.len = seg.len;
      item.payload = {};
      for (int i = 0; i < int'(seg.len); i++) begin
        item.payload.push_back(tx_buffer[tx_word(int'(seg.slot), i / 16)][8*(i%16)+:8]);
      end
      expected_segs.push_back(item);
      seg_valid <= 1'b0;
    end
    if ((!seg_valid || seg_ready) && (segs_left > 0)) begin
      if (next_len < 0) begin
        next_len = ($urandom_range(3) == 0) ? SEG_BYTES_MAX : $urandom_range(300);
      end
      if (free_slots(slot_busy) >= block_slots(next_len)) begin
        tx_seg_t request;
        slots_t list;
        list = random_free_slots(slot_busy, block_slots(next_len));
        slot = list[0];
        slot_list[slot] = list;
        foreach (list[place]) slot_busy[list[place]] = 1'b1;
        for (int w = 0; w < block_slots(next_len) * TX_SLOT_BEATS; w++) begin
          tx_buffer[tx_word(slot, w)] = {$urandom, $urandom, $urandom, $urandom};
        end
        request.group = group_t'($urandom);
        request.psn = psn_t'($urandom);
        request.repair = $urandom_range(3) == 0;
        request.last = 1'($urandom_range(1));
        request.len = len_t'(next_len);
        request.slot = tx_slot_t'(slot);
        next_len = -1;
        seg <= request;
        seg_valid <= 1'b1;
        segs_left--;
      end
    end

    if (src_up_valid && src_up_ready) begin
      if (expected_up.size() == 0) begin
        check(1'b0, "ACK or NACK at the source with none sent");
      end else begin
        item = expected_up.pop_front();
        check(
            (src_up_evt.opcode == item.opcode) && (src_up_evt.group == item.group)
              && (src_up_evt.psn == item.psn) && (src_up_evt.bitmap == item.bitmap)
              && (src_up_evt.flags == item.flags)
              && (src_up_evt.src_ip == receiver_gcfg.node_ip)
              && (src_up_evt.child == receiver_grp_cfg[item.group].child_index)
              && (src_up_evt.level == receiver_grp_cfg[item.group].level),
            "event at the source differs from the request");
      end
    end
    src_up_ready <= $urandom_range(3) != 0;
    down_tready  <= $urandom_range(7) != 0;
  endtask

  // RECEIVER SIDE
  sal_slot_map u_rcv_map (
      .entry_list(rcv_entry_list),
      .block_addr(rcv_wr_addr),
      .buf_addr  (rcv_buffer_addr)
  );

  function automatic int rx_word(input int entry, input int beat);
    return int'(rcv_entry_list[entry][beat/BUF_SLOT_BEATS]) * BUF_SLOT_BEATS + beat % BUF_SLOT_BEATS;
  endfunction

  task automatic receiver_side();
    delivery item;
    if (rcv_wr_en) rx_buffer[rcv_buffer_addr] = rcv_wr_data;

    if (up_ctl_valid && up_ctl_ready) begin
      expected_up.push_back(from_ctl(up_ctl));
      up_ctl_valid <= 1'b0;
    end
    if ((!up_ctl_valid || up_ctl_ready) && (up_left > 0) && ($urandom_range(5) == 0)) begin
      up_ctl <= random_ctl(3 + $urandom_range(1));
      up_ctl_valid <= 1'b1;
      up_left--;
    end

    track_free_valid <= 1'b0;
    if (rcv_seg_valid && rcv_seg_ready) begin
      if (expected_segs.size() == 0) begin
        check(1'b0, "segment at the receiver with none sent");
      end else begin
        item = expected_segs.pop_front();
        check(
            (rcv_seg.opcode == item.opcode) && (rcv_seg.flags == item.flags)
              && (rcv_seg.group == item.group) && (rcv_seg.psn == item.psn)
              && (rcv_seg.len == item.len),
            "segment at the receiver differs");
        for (int i = 0; i < item.payload.size(); i++) begin
          if (rx_buffer[rx_word(int'(rcv_seg.slot), i / 16)][8*(i%16)+:8] != item.payload[i]) begin
            check(1'b0, $sformatf("payload byte %0d differs", i));
            break;
          end
        end
      end
      track_free_valid <= 1'b1;
      track_free_slot  <= rcv_seg.slot;
    end

    if (rcv_down_valid && rcv_down_ready) begin
      if (expected_down.size() == 0) begin
        check(1'b0, "CONFIRM or SYNC at the receiver with none sent");
      end else begin
        item = expected_down.pop_front();
        check(
            (rcv_down_evt.opcode == item.opcode) && (rcv_down_evt.group == item.group)
              && (rcv_down_evt.psn == item.psn) && (rcv_down_evt.bitmap == item.bitmap)
              && (rcv_down_evt.flags.released == item.flags.released)
              && (rcv_down_evt.src_ip == source_gcfg.node_ip),
            "event at the receiver differs from the request");
      end
    end
    rcv_seg_ready <= $urandom_range(3) != 0;
    rcv_down_ready <= $urandom_range(3) != 0;
    up_tready <= $urandom_range(7) != 0;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle %0d: test did not finish", cycle);
    if (!rst_n) begin
      down_ctl_valid <= 1'b0;
      up_ctl_valid <= 1'b0;
      seg_valid <= 1'b0;
      track_free_valid <= 1'b0;
    end else begin
      for (int i = 0; i < STATS; i++) begin
        tx_counts[i] += 32'(source_tx_stat[i]) + 32'(receiver_tx_stat[i]);
        rx_counts[i] += 32'(receiver_rx_stat[i]) + 32'(source_rx_stat[i]);
      end
      check(!rcv_up_valid && !src_down_valid && !src_seg_valid, "frame routed to a wrong queue");
      source_side();
      receiver_side();
    end
  end

  initial begin
    wait (run);
    passed = 0;
    failed = 0;
    cycle = 0;
    down_ctl_valid = 1'b0;
    up_ctl_valid = 1'b0;
    seg_valid = 1'b0;
    track_free_valid = 1'b0;
    down_tready = 1'b1;
    up_tready = 1'b1;
    src_up_ready = 1'b1;
    rcv_seg_ready = 1'b1;
    rcv_down_ready = 1'b1;
    foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    next_len = -1;
    foreach (tx_counts[i]) tx_counts[i] = 0;
    foreach (rx_counts[i]) rx_counts[i] = 0;
    down_left = REQUESTS / 3;
    up_left   = REQUESTS;
    segs_left = REQUESTS / 3;
    configure();
    // A falling edge is made even when the random start value was already low
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while ((down_left > 0) || (up_left > 0) || (segs_left > 0) || down_ctl_valid || up_ctl_valid
           || seg_valid || (expected_segs.size() > 0) || (expected_down.size() > 0)
           || (expected_up.size() > 0)) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    // Every frame sent was taken
    for (int op = 0; op < 6; op++) begin
      check(tx_counts[int'(ST_TX_DATA)+op] == rx_counts[int'(ST_RX_DATA)+op], $sformatf(
            "opcode %0d: %0d sent, %0d accepted",
            op + 1,
            tx_counts[int'(ST_TX_DATA)+op],
            rx_counts[int'(ST_RX_DATA)+op]
            ));
      $display("opcode %0d: %0d frames", op + 1, tx_counts[int'(ST_TX_DATA)+op]);
    end
    for (int i = int'(ST_DROP_MAC_STATUS); i <= int'(ST_DROP_NO_BUFFER); i++) begin
      check(rx_counts[i] == 0, $sformatf("%0d frames dropped by reason %0d", rx_counts[i], i));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
