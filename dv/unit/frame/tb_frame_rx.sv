// Unit test of the frame receiver against the validation rules of the wire format.
module tb_frame_rx #(
    parameter int unsigned BUILD = sal_pkg::BUILD_RECEIVER
) (
    input bit run  // chosen by the test top
);

  import sal_pkg::*;
  import tb_frame_pkg::*;

  localparam bit RECEIVER = BUILD == BUILD_RECEIVER;
  localparam int unsigned CLOCK_NS = 10;
  localparam int unsigned DRAIN_LIMIT = 100000;
  localparam int unsigned CYCLE_LIMIT = 3000000;
  localparam int unsigned CTL_QUEUE = 8;
  localparam int REASON_PASS = -1;

  typedef enum int {
    KIND_NONE,
    KIND_SEGMENT,
    KIND_UP,
    KIND_DOWN
  } kind_e;

  typedef enum int {
    BREAK_NONE,
    BREAK_MAC_STATUS,
    BREAK_RUNT,
    BREAK_OVERSIZE,
    BREAK_ETHERTYPE,
    BREAK_IP_VERSION,
    BREAK_FRAGMENT,
    BREAK_IP_CHECKSUM,
    BREAK_PROTOCOL,
    BREAK_FRAME_LENGTH,
    BREAK_UDP_LENGTH,
    BREAK_THDR_LENGTH,
    BREAK_PARTIAL_KEEP,
    BREAK_UDP_PORT,
    BREAK_DST_MAC,
    BREAK_DST_IP,
    BREAK_GROUP_DISABLED,
    BREAK_GROUP_UNKNOWN,
    BREAK_OPCODE,
    BREAK_BAD_LEN,
    BREAK_COUNT
  } break_e;

  // One frame on the MAC and what the receiver must make of it.
  class rx_frame;
    beats_t   beats;
    int       reason;  // first failing check as a statistics index, or REASON_PASS
    kind_e    kind;
    int       opcode;
    ctl_evt_t evt;
    len_t     len;
    bytes_t   payload;
    bit       counted;
    int       stat;
    bit       allocates;  // may take a receive-buffer block
    bit       cut;  // cut by a reset
    bit       has_block;  // took a receive-buffer block
    int       block_span;  // slots of the block
    bit       holds_up;
    bit       holds_down;
    bit       race;  // its group is disabled around its check, so it may count DROP_GROUP
    bit       seen_stale;
  endclass

  typedef struct {
    buf_slot_t slot;
    int        span;
    int        due;
    bit        dma_port;
  } slot_return_t;

  typedef struct {
    int due;
    int span;
  } block_free_t;

  // DUT PORTS
  logic                          clk = 1'b0;
  // The testbench samples the reset in its own clocked models.
  /* verilator lint_off SYNCASYNCNET */
  logic                          rst_n;
  /* verilator lint_on SYNCASYNCNET */
  gcfg_t                         gcfg;
  grp_cfg_t     [    GROUPS-1:0] grp_cfg;
  grp_ctl_t     [    GROUPS-1:0] grp_ctl;
  logic                          init_done;
  logic         [    DATA_W-1:0] tdata;
  logic         [    KEEP_W-1:0] tkeep;
  logic                          tvalid;
  logic                          tlast;
  logic                          tuser;
  logic                          up_valid;
  ctl_evt_t                      up_evt;
  logic                          up_ready;
  logic                          down_valid;
  ctl_evt_t                      down_evt;
  logic                          down_ready;
  logic                          seg_valid;
  rx_seg_t                       seg;
  seg_seq_t                      seg_queued;
  epoch_t       [    GROUPS-1:0] track_epoch;
  logic                          seg_ready;
  logic                          buf_wr_en;
  block_addr_t                   buf_wr_addr;
  slot_list_t   [ BUF_SLOTS-1:0] entry_list;
  logic         [BUF_ADDR_W-1:0] buffer_addr;
  logic         [    DATA_W-1:0] buf_wr_data;
  logic                          track_free_valid;
  buf_slot_t                     track_free_slot;
  logic                          dma_free_valid;
  buf_slot_t                     dma_free_slot;
  logic         [     STATS-1:0] stat;

  // TESTBENCH STATE
  int unsigned                   passed;
  int unsigned                   failed;
  int unsigned                   cycle;
  rx_frame                       stimulus         [        $];
  rx_frame                       expected_stats   [        $];
  rx_frame                       expected_segs    [        $];
  rx_frame                       expected_up      [        $];
  rx_frame                       expected_down    [        $];
  slot_return_t                  returns          [        $];
  rx_frame                       sending;
  int                            beat_index;
  int                            gap;
  int                            gap_max;
  bit                            synced;
  bit                            init_request;
  bit                            hold_slots;
  bit                            hold_up;
  bit                            hold_down;
  int                            ready_percent;
  int                            return_delay_max;
  int                            slots_held;
  int                            slot_owner       [BUF_SLOTS];  // entry of a delivered block, or -1
  block_free_t                   block_frees      [        $];
  int                            release_slots    [        $];  // freed while the others are held
  int                            slots_peak;
  int                            block_takes      [BLOCK_SLOTS];  // by slots of the block, minus one
  int                            segments_passed;  // segments, CONFIRMs and SYNCs, stamped on the control events behind them
  int                            up_inflight;
  int                            up_held;
  int                            down_inflight;
  int                            down_held;
  int                            stall_cycles;
  int unsigned                   stat_seen        [    STATS];
  int unsigned                   frames_sent;
  int unsigned                   frames_ignored;
  logic         [    DATA_W-1:0] rx_buffer        [BUF_WORDS];

  always #(CLOCK_NS / 2) if (run) clk = ~clk;

  sal_frame_rx #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_rx_gcfg       (gcfg),
      .regs_rx_grp_cfg    (grp_cfg),
      .regs_rx_grp_ctl    (grp_ctl),
      .track_rx_epoch     (track_epoch),
      .unit_rx_init_done  (init_done),
      .mac_rx_tdata       (tdata),
      .mac_rx_tkeep       (tkeep),
      .mac_rx_tvalid      (tvalid),
      .mac_rx_tlast       (tlast),
      .mac_rx_tuser       (tuser),
      .rx_up_ctl_valid    (up_valid),
      .rx_up_ctl          (up_evt),
      .up_rx_ctl_ready    (up_ready),
      .rx_down_ctl_valid  (down_valid),
      .rx_down_ctl        (down_evt),
      .down_rx_ctl_ready  (down_ready),
      .rx_track_seg_valid (seg_valid),
      .rx_track_seg       (seg),
      .track_rx_seg_ready (seg_ready),
      .rx_aggr_seg_seq    (seg_queued),
      .rx_buf_wr_en       (buf_wr_en),
      .rx_buf_wr_addr     (buf_wr_addr),
      .rx_buf_entry_list  (entry_list),
      .rx_buf_wr_data     (buf_wr_data),
      .track_rx_free_valid(track_free_valid),
      .track_rx_free_slot (track_free_slot),
      .dma_rx_free_valid  (dma_free_valid),
      .dma_rx_free_slot   (dma_free_slot),
      .rx_regs_stat       (stat)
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

  function automatic void randomize_config();
    gcfg = '0;
    gcfg.node_mac = 48'({$urandom, $urandom});
    gcfg.node_mac[40] = 1'b0;
    gcfg.node_ip = $urandom;
    gcfg.udp_port = 16'($urandom);
    gcfg.ip_ttl = 8'd64;
    for (int g = 0; g < GROUPS; g++) begin
      grp_cfg[g] = '0;
      grp_cfg[g].group_ip = {8'd239, 8'(g), 16'($urandom)};
      grp_cfg[g].parent_ip = $urandom;
      grp_cfg[g].parent_mac = 48'({$urandom, $urandom});
      grp_ctl[g] = '0;
      grp_ctl[g].enable = (g % 5) != 4;
      grp_ctl[g].child_mask = 8'($urandom);
      // The source top ties the tracker epochs low
      track_epoch[g] = RECEIVER ? epoch_t'($urandom) : '0;
    end
  endfunction

  function automatic int enabled_group();
    int g;
    do begin
      g = $urandom_range(GROUPS - 1);
    end while (!grp_ctl[g].enable);
    return g;
  endfunction

  function automatic int other_group(input int g);
    int other;
    do begin
      other = enabled_group();
    end while (other == g);
    return other;
  endfunction

  function automatic int random_len();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return SEG_BYTES_MAX;
      2: return $urandom_range(SEG_BYTES_MAX);
      default: return $urandom_range(200);
    endcase
  endfunction

  function automatic int popcount(input logic [KEEP_W-1:0] keep);
    int count;
    count = 0;
    for (int i = 0; i < KEEP_W; i++) count += int'(keep[i]);
    return count;
  endfunction

  // VALIDATION MODEL
  // Decides the first failing check from the beats alone, in counter order.
  function automatic void classify(rx_frame frame);
    bytes_t head;
    int frame_bytes;
    bit keep_error;
    int total_len;
    int udp_len;
    int length;
    int group;
    logic [47:0] dst_mac;
    logic [31:0] dst_ip;
    bit group_known;
    int opcode;
    bit accepted;

    frame_bytes = 0;
    keep_error  = 1'b0;
    foreach (frame.beats[b]) begin
      frame_bytes += popcount(frame.beats[b].keep);
      if (!frame.beats[b].last && (frame.beats[b].keep != '1)) keep_error = 1'b1;
    end
    head = {};
    for (int i = 0; i < 64; i++) begin
      head.push_back((i / 16 < frame.beats.size()) ? frame.beats[i/16].data[8*(i%16)+:8] : 8'h00);
    end

    total_len = int'(get_field(head, 16, 2));
    udp_len = int'(get_field(head, 38, 2));
    length = int'(get_field(head, 52, 2));
    group = int'(get_field(head, 44, 1));
    opcode = int'(get_field(head, 42, 1));
    dst_mac = 48'(get_field(head, 0, 6));
    dst_ip = 32'(get_field(head, 30, 4));
    group_known = group < GROUPS;

    frame.opcode = opcode;
    case (opcode)
      1, 2: frame.kind = KIND_SEGMENT;
      3, 4: frame.kind = KIND_UP;
      5, 6: frame.kind = KIND_DOWN;
      default: frame.kind = KIND_NONE;
    endcase
    accepted = RECEIVER ? (frame.kind != KIND_NONE) : (frame.kind == KIND_UP);

    frame.evt = '0;
    frame.evt.opcode = opcode_e'(8'(opcode));
    frame.evt.flags = flags_t'(8'(get_field(head, 43, 1)));
    frame.evt.group = group_t'(group);
    frame.evt.child = child_t'(get_field(head, 45, 1));
    frame.evt.level = level_t'(get_field(head, 46, 1));
    frame.evt.psn = psn_t'(get_field(head, 48, 3));
    frame.evt.bitmap = get_field(head, 54, 8);
    frame.evt.src_ip = 32'(get_field(head, 26, 4));
    frame.len = len_t'(length);
    frame.payload = {};
    for (int i = 0; i < length && i < SEG_BYTES_MAX; i++) begin
      if (4 + i / 16 < frame.beats.size()) begin
        frame.payload.push_back(frame.beats[4+i/16].data[8*(i%16)+:8]);
      end
    end

    if (frame.beats[frame.beats.size()-1].user) frame.reason = int'(ST_DROP_MAC_STATUS);
    else if (frame_bytes < 64) frame.reason = int'(ST_DROP_RUNT);
    else if (frame_bytes > 64 + SEG_BYTES_MAX) frame.reason = int'(ST_DROP_OVERSIZE);
    else if (get_field(head, 12, 2) != 64'h0800) frame.reason = int'(ST_DROP_ETHERTYPE);
    else if (head[14] != 8'h45) frame.reason = int'(ST_DROP_IP_VERSION);
    else if ((get_field(head, 20, 2) & 64'h3fff) != 0) frame.reason = int'(ST_DROP_FRAGMENT);
    else if (ip_sum(head) != 16'hffff) frame.reason = int'(ST_DROP_IP_CHECKSUM);
    else if (head[23] != 8'd17) frame.reason = int'(ST_DROP_PROTOCOL);
    else if ((frame_bytes != 14 + total_len) || (udp_len != ((total_len - 20) & 32'hffff))
             || (length != ((udp_len - 30) & 32'hffff)) || keep_error) begin
      frame.reason = int'(ST_DROP_LENGTH);
    end else if (get_field(head, 36, 2) != 64'(gcfg.udp_port))
      frame.reason = int'(ST_DROP_UDP_PORT);
    else if ((dst_mac != gcfg.node_mac) && !(group_known && dst_mac == group_mac(
            grp_cfg[group[3:0]].group_ip
        ))) begin
      frame.reason = int'(ST_DROP_DST_MAC);
    end else if ((dst_ip != gcfg.node_ip)
                 && !(group_known && dst_ip == grp_cfg[group[3:0]].group_ip)) begin
      frame.reason = int'(ST_DROP_DST_IP);
    end else if (!group_known || !grp_ctl[group[3:0]].enable) frame.reason = int'(ST_DROP_GROUP);
    else if (!accepted) frame.reason = int'(ST_DROP_OPCODE);
    else if ((frame.kind == KIND_SEGMENT) ? (length > SEG_BYTES_MAX) : (length != 0)) begin
      frame.reason = int'(ST_DROP_BAD_LEN);
    end else begin
      frame.reason = REASON_PASS;
    end

    // Anything that reaches the fourth beat with a DATA or REPAIR opcode may
    // take a slot until it is decided.
    frame.allocates  = RECEIVER && (frame.beats.size() >= 4) && (frame.kind == KIND_SEGMENT);
    frame.holds_up   = frame.kind == KIND_UP;
    frame.holds_down = RECEIVER && (frame.kind == KIND_DOWN);
  endfunction

  // FRAME GENERATOR
  function automatic void apply_break(ref wire_hdr_t h, ref bytes_t payload, ref int trim,
                                      ref bit user, ref bit bad_checksum, ref int keep_beat,
                                      input break_e what);
    case (what)
      BREAK_MAC_STATUS: user = 1'b1;
      BREAK_RUNT: trim = -$urandom_range(1, 63);
      BREAK_OVERSIZE: begin
        h.opcode = 8'd1;
        payload = random_bytes(SEG_BYTES_MAX + $urandom_range(1, 40));
        h.length = 16'(payload.size());
        h.udp_len = 16'(30 + payload.size());
        h.total_len = 16'(50 + payload.size());
      end
      BREAK_ETHERTYPE: h.ethertype = 16'h0800 ^ 16'($urandom_range(1, 16'hffff));
      BREAK_IP_VERSION: h.version_ihl = ($urandom_range(1) != 0) ? 8'h46 : 8'h65;
      BREAK_FRAGMENT:
      h.flags_frag = ($urandom_range(1) != 0) ? 16'h2000 : 16'(1 + $urandom_range(8190));
      BREAK_IP_CHECKSUM: bad_checksum = 1'b1;
      BREAK_PROTOCOL: h.protocol = 8'd6;
      BREAK_FRAME_LENGTH: trim = $urandom_range(1, 40);
      BREAK_UDP_LENGTH: h.udp_len = h.udp_len + 16'($urandom_range(1, 100));
      BREAK_THDR_LENGTH: h.length = h.length ^ 16'($urandom_range(1, 255));
      BREAK_PARTIAL_KEEP: begin
        if (payload.size() < 40) begin
          payload = random_bytes(40 + $urandom_range(100));
          h.length = 16'(payload.size());
          h.udp_len = 16'(30 + payload.size());
          h.total_len = 16'(50 + payload.size());
          if (h.opcode != 8'd1 && h.opcode != 8'd2) h.opcode = 8'd1;
        end
        keep_beat = 4;
      end
      BREAK_UDP_PORT: h.dst_port = h.dst_port ^ 16'($urandom_range(1, 16'hffff));
      BREAK_DST_MAC: h.dst_mac = 48'({$urandom, $urandom}) | 48'h0100_0000_0000;
      BREAK_DST_IP: h.dst_ip = {8'd10, 24'($urandom)};
      BREAK_GROUP_DISABLED: begin
        h.group   = 8'(4 + 5 * $urandom_range(2));
        h.dst_mac = gcfg.node_mac;
        h.dst_ip  = gcfg.node_ip;
      end
      BREAK_GROUP_UNKNOWN: begin
        h.group   = 8'(16 + $urandom_range(239));
        h.dst_mac = gcfg.node_mac;
        h.dst_ip  = gcfg.node_ip;
      end
      BREAK_OPCODE: h.opcode = ($urandom_range(1) != 0) ? 8'd0 : 8'(7 + $urandom_range(248));
      BREAK_BAD_LEN: begin
        h.opcode = 8'(3 + $urandom_range(3));
        payload = random_bytes($urandom_range(1, 64));
        h.length = 16'(payload.size());
        h.udp_len = 16'(30 + payload.size());
        h.total_len = 16'(50 + payload.size());
      end
      default: ;
    endcase
  endfunction

  function automatic rx_frame make_frame(input int opcode, input break_e first,
                                         input break_e second, input int len = -1,
                                         input int group_choice = -1);
    rx_frame frame;
    wire_hdr_t h;
    bytes_t payload;
    bytes_t bytes;
    int trim;
    bit user;
    bit bad_checksum;
    int keep_beat;
    int group;
    bit unicast;

    group = (group_choice < 0) ? enabled_group() : group_choice;
    unicast = (opcode == 3) || (opcode == 4);
    payload = (opcode == 1 || opcode == 2) ? random_bytes((len < 0) ? random_len() : len) :
        bytes_t'{};

    h.dst_mac = (unicast || $urandom_range(4) == 0) ? gcfg.node_mac :
        group_mac(grp_cfg[group].group_ip);
    h.src_mac = 48'({$urandom, $urandom});
    h.ethertype = 16'h0800;
    h.version_ihl = 8'h45;
    h.tos = 8'($urandom);
    h.total_len = 16'(50 + payload.size());
    h.ident = 16'($urandom);
    h.flags_frag = ($urandom_range(2) == 0) ? 16'h0000 : 16'h4000;
    h.ttl = 8'($urandom);
    h.protocol = 8'd17;
    h.src_ip = $urandom;
    h.dst_ip = (unicast || $urandom_range(4) == 0) ? gcfg.node_ip : grp_cfg[group].group_ip;
    h.src_port = 16'($urandom);
    h.dst_port = gcfg.udp_port;
    h.udp_len = 16'(30 + payload.size());
    h.udp_checksum = 16'($urandom);
    h.opcode = 8'(opcode);
    h.flags = 8'($urandom);
    h.group = 8'(group);
    h.child = 8'($urandom);
    h.level = 8'($urandom);
    h.reserved0 = 8'($urandom);
    h.psn = 24'($urandom);
    h.reserved1 = 8'($urandom);
    h.length = 16'(payload.size());
    h.bitmap = {$urandom, $urandom};
    h.reserved2 = 16'($urandom);

    trim = 0;
    user = 1'b0;
    bad_checksum = 1'b0;
    keep_beat = -1;
    apply_break(h, payload, trim, user, bad_checksum, keep_beat, first);
    apply_break(h, payload, trim, user, bad_checksum, keep_beat, second);

    bytes = header_bytes(h, 1'b1, '0);
    if (bad_checksum) begin
      put_field(bytes, 24, 2, get_field(bytes, 24, 2) ^ 64'($urandom_range(1, 16'hffff)));
    end
    foreach (payload[i]) bytes.push_back(payload[i]);
    if (trim < 0) begin
      while (bytes.size() > 64 + trim) void'(bytes.pop_back());
    end else begin
      for (int i = 0; i < trim; i++) bytes.push_back(8'($urandom));
    end

    frame = new();
    frame.beats = to_beats(bytes, user);
    if ((keep_beat >= 0) && (keep_beat < frame.beats.size() - 1)) begin
      frame.beats[keep_beat].keep = 16'h7fff;
    end
    classify(frame);
    return frame;
  endfunction

  function automatic int random_opcode();
    if (!RECEIVER && ($urandom_range(2) != 0)) return 3 + $urandom_range(1);
    return 1 + $urandom_range(5);
  endfunction

  function automatic rx_frame random_frame();
    break_e first;
    break_e second;
    first  = ($urandom_range(2) == 0) ? BREAK_NONE : break_e'($urandom_range(BREAK_COUNT - 1));
    second = ($urandom_range(3) == 0) ? break_e'($urandom_range(BREAK_COUNT - 1)) : BREAK_NONE;
    return make_frame(random_opcode(), first, second);
  endfunction

  // FRAME START DECISION
  // A frame starts only when its outcome is certain: a control queue entry
  // is either surely free or surely taken by frames already accepted. The
  // buffer model decides a segment's block at its fourth beat.
  function automatic bit outcome_known(rx_frame frame);
    if (frame.holds_up && (up_inflight + up_held >= CTL_QUEUE)
        && !(hold_up && up_held == CTL_QUEUE)) begin
      return 1'b0;
    end
    if (frame.holds_down && (down_inflight + down_held >= CTL_QUEUE)
        && !(hold_down && down_held == CTL_QUEUE)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void start_frame(rx_frame frame, input bit ready);
    frames_sent++;
    frame.counted = ready;
    if (!ready) begin
      frames_ignored++;
      return;
    end
    frame.has_block  = 1'b0;
    frame.block_span = 0;
    if (frame.allocates) begin
      // Decided at the fourth beat, when the block is taken
      expected_stats.push_back(frame);
      return;
    end
    if (frame.reason == REASON_PASS) begin
      if (((frame.kind == KIND_UP) && (up_held == CTL_QUEUE))
          || ((frame.kind == KIND_DOWN) && (down_held == CTL_QUEUE))) begin
        frame.reason = int'(ST_DROP_NO_BUFFER);
      end
    end
    if (frame.reason == REASON_PASS) begin
      frame.stat = int'(ST_RX_DATA) + frame.opcode - 1;
      frame.evt.epoch = track_epoch[frame.evt.group];
      frame.evt.seg_seq = RECEIVER ? seg_seq_t'(segments_passed) : '0;
      case (frame.kind)
        KIND_SEGMENT: begin
          expected_segs.push_back(frame);
          segments_passed++;
        end
        KIND_UP: expected_up.push_back(frame);
        default: begin
          expected_down.push_back(frame);
          segments_passed++;
        end
      endcase
    end else begin
      frame.stat = frame.reason;
    end
    if (frame.holds_up) up_inflight++;
    if (frame.holds_down) down_inflight++;
    expected_stats.push_back(frame);
  endfunction

  function automatic void clear_model();
    expected_stats = {};
    expected_segs = {};
    expected_up = {};
    expected_down = {};
    returns = {};
    slots_held = 0;
    foreach (slot_owner[slot]) slot_owner[slot] = -1;
    block_frees = {};
    release_slots = {};
    if (sending != null) sending.cut = 1'b1;
    segments_passed = 0;
    up_inflight = 0;
    up_held = 0;
    down_inflight = 0;
    down_held = 0;
    synced = 1'b0;
  endfunction

  // RECEIVE BUFFER MODEL
  // A segment takes as many slots as its payload needs, any free ones, so
  // the model keeps only the count of slots held. Which slots the receiver
  // listed is checked when the segment is delivered.
  sal_slot_map u_map (
      .entry_list(entry_list),
      .block_addr(buf_wr_addr),
      .buf_addr  (buffer_addr)
  );

  function automatic int buffer_word(input int entry, input int beat);
    return int'(entry_list[entry][beat/BUF_SLOT_BEATS]) * BUF_SLOT_BEATS + beat % BUF_SLOT_BEATS;
  endfunction

  function automatic void free_block(input int span);
    check(slots_held >= span, $sformatf(
          "block of %0d slots freed with %0d slots held", span, slots_held));
    slots_held -= span;
  endfunction

  // The fourth beat of a DATA or REPAIR frame takes a block sized by the IP
  // total length, after every free that reaches the buffer map by then. A
  // free is registered before the map, so a block returned on a port in one
  // cycle serves a fourth beat driven in the next.
  function automatic void take_block(rx_frame frame);
    int payload_bytes;
    for (int i = 0; i < block_frees.size(); i++) begin
      if (block_frees[i].due <= int'(cycle)) begin
        free_block(block_frees[i].span);
        block_frees.delete(i);
        i--;
      end
    end
    payload_bytes = int'({frame.beats[1].data[7:0], frame.beats[1].data[15:8]}) - 50;
    frame.block_span = (payload_bytes > BUF_SLOT_BYTES) ?
        (payload_bytes + BUF_SLOT_BYTES - 1) / BUF_SLOT_BYTES : 1;
    if (frame.block_span > BLOCK_SLOTS) frame.block_span = BLOCK_SLOTS;
    frame.has_block = slots_held + frame.block_span <= BUF_SLOTS;
    if (frame.has_block) begin
      slots_held += frame.block_span;
      block_takes[frame.block_span-1]++;
      if (slots_held > slots_peak) slots_peak = slots_held;
    end

    if ((frame.reason == REASON_PASS) && !frame.has_block) begin
      frame.reason = int'(ST_DROP_NO_BUFFER);
    end
    if (frame.reason == REASON_PASS) begin
      frame.stat = int'(ST_RX_DATA) + frame.opcode - 1;
      frame.evt.epoch = track_epoch[frame.evt.group];
      frame.evt.seg_seq = seg_seq_t'(segments_passed);
      expected_segs.push_back(frame);
      segments_passed++;
    end else begin
      frame.stat = frame.reason;
    end
  endfunction

  // A delivered block lists its entry first and as many distinct slots as
  // the segment needs, none of them held by another delivered block.
  function automatic void own_block(input int entry, input int span);
    int slot;
    check(int'(entry_list[entry][0]) == entry, $sformatf(
          "block at entry %0d lists slot %0d first", entry, entry_list[entry][0]));
    for (int place = 0; place < span; place++) begin
      slot = int'(entry_list[entry][place]);
      check(slot_owner[slot] < 0, $sformatf(
            "slot %0d of the block at entry %0d is held by the block at entry %0d",
            slot, entry, slot_owner[slot]));
      slot_owner[slot] = entry;
    end
  endfunction

  function automatic void release_block(input int entry, input int span);
    for (int place = 0; place < span; place++) begin
      slot_owner[entry_list[entry][place]] = -1;
    end
  endfunction

  // MAC DRIVER
  task automatic mac_driver();
    bit ready;
    if (rst_n && (!tvalid || tlast)) synced = 1'b1;
    if (sending != null) begin
      beat_index++;
      if (beat_index >= sending.beats.size()) begin
        sending = null;
        gap = $urandom_range(gap_max);
      end
    end
    if ((sending == null) && (gap > 0)) begin
      gap--;
    end else if ((sending == null) && (stimulus.size() > 0)) begin
      if (outcome_known(stimulus[0])) begin
        sending = stimulus.pop_front();
        beat_index = 0;
        ready = rst_n && synced && init_request;
        start_frame(sending, ready);
      end else begin
        stall_cycles++;
      end
    end
    if ((sending != null) && sending.counted && !sending.cut && sending.allocates) begin
      if (beat_index == 3) begin
        take_block(sending);
      end
      // A dropped frame's block returns when its decision is made
      if ((beat_index == sending.beats.size() - 1) && sending.has_block
          && (sending.reason != REASON_PASS)) begin
        block_frees.push_back('{due: int'(cycle) + 5, span: sending.block_span});
      end
    end
    if (sending != null) begin
      tvalid <= 1'b1;
      tdata  <= sending.beats[beat_index].data;
      tkeep  <= sending.beats[beat_index].keep;
      tlast  <= sending.beats[beat_index].last;
      tuser  <= sending.beats[beat_index].user;
    end else begin
      tvalid <= 1'b0;
      tdata  <= 'x;
      tkeep  <= 'x;
      tlast  <= 1'b0;
      tuser  <= 1'b0;
    end
    init_done <= init_request;
  endtask

  // STATISTICS
  task automatic stat_monitor();
    rx_frame frame;
    int index;
    if (stat == '0) return;
    index = 0;
    while (!stat[index]) index++;
    stat_seen[index]++;
    check($onehot(stat), $sformatf("statistics vector %h has several pulses", stat));
    if (expected_stats.size() == 0) begin
      check(1'b0, $sformatf("statistics pulse %0d with no frame expected", index));
      return;
    end
    frame = expected_stats.pop_front();
    if (frame.race && (index == int'(ST_DROP_GROUP)) && (frame.reason == REASON_PASS)) begin
      frame.reason = index;
      frame.stat = index;
      foreach (expected_up[i]) begin
        if (expected_up[i] == frame) begin
          expected_up.delete(i);
          break;
        end
      end
    end
    check(index == frame.stat, $sformatf(
          "frame counted as %0d, expected %0d (%0d beats)", index, frame.stat, frame.beats.size()));
    if (frame.holds_up) up_inflight--;
    if (frame.holds_down) down_inflight--;
    if (frame.reason == REASON_PASS) begin
      case (frame.kind)
        KIND_SEGMENT: ;
        KIND_UP: up_held++;
        default: down_held++;
      endcase
    end
  endtask

  // CONSUMERS
  task automatic consumers();
    rx_frame frame;
    slot_return_t item;
    bit track_used;
    bit dma_used;

    if (seg_valid && seg_ready) begin
      if (expected_segs.size() == 0) begin
        check(1'b0, "segment with none expected");
      end else begin
        frame = expected_segs.pop_front();
        check(
            (seg.opcode == frame.evt.opcode) && (seg.flags == frame.evt.flags)
              && (seg.group == frame.evt.group) && (seg.psn == frame.evt.psn)
              && (seg.len == frame.len) && (seg.epoch == track_epoch[frame.evt.group]),
            "segment record differs");
        own_block(int'(seg.slot), frame.block_span);
        for (int i = 0; i < frame.payload.size(); i++) begin
          if (rx_buffer[buffer_word(int'(seg.slot), i / 16)][8*(i%16)+:8] != frame.payload[i]) begin
            check(1'b0, $sformatf("payload byte %0d of PSN %h differs", i, seg.psn));
            break;
          end
        end
        passed++;
        item.slot = seg.slot;
        item.span = frame.block_span;
        item.due = int'(cycle) + $urandom_range(return_delay_max);
        item.dma_port = 1'($urandom_range(1));
        returns.push_back(item);
      end
    end

    if (up_valid && up_ready) begin
      if (expected_up.size() == 0) begin
        check(1'b0, "upstream event with none expected");
      end else begin
        frame = expected_up.pop_front();
        if (frame.race) begin
          frame.seen_stale = up_evt.stale;
          frame.evt.stale  = up_evt.stale;
        end
        check(up_evt == frame.evt, $sformatf("upstream event %h, expected %h", up_evt, frame.evt));
        up_held--;
      end
    end

    if (down_valid && down_ready) begin
      if (expected_down.size() == 0) begin
        check(1'b0, "downstream event with none expected");
      end else begin
        frame = expected_down.pop_front();
        check(down_evt == frame.evt, $sformatf(
              "downstream event %h, expected %h", down_evt, frame.evt));
        down_held--;
      end
    end

    // Slots come back on either port, at most one on each per cycle
    track_used = 1'b0;
    dma_used   = 1'b0;
    track_free_valid <= 1'b0;
    dma_free_valid   <= 1'b0;
    for (int i = 0; i < returns.size(); i++) begin
      if ((returns[i].due <= int'(cycle))
          && (!hold_slots || (int'(returns[i].slot) inside {release_slots}))) begin
        if (!returns[i].dma_port && !track_used) begin
          track_free_valid <= 1'b1;
          track_free_slot  <= returns[i].slot;
          track_used = 1'b1;
          release_block(int'(returns[i].slot), returns[i].span);
          block_frees.push_back('{due: int'(cycle) + 1, span: returns[i].span});
          returns.delete(i);
          i--;
        end else if (returns[i].dma_port && !dma_used) begin
          dma_free_valid <= 1'b1;
          dma_free_slot  <= returns[i].slot;
          dma_used = 1'b1;
          release_block(int'(returns[i].slot), returns[i].span);
          block_frees.push_back('{due: int'(cycle) + 1, span: returns[i].span});
          returns.delete(i);
          i--;
        end
      end
    end

    seg_ready  <= RECEIVER && ($urandom_range(99) < ready_percent);
    up_ready   <= !hold_up && ($urandom_range(99) < ready_percent);
    down_ready <= RECEIVER && !hold_down && ($urandom_range(99) < ready_percent);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "cycle %0d: test did not finish", cycle);
    end
    if (buf_wr_en) begin
      rx_buffer[buffer_addr] = buf_wr_data;
    end
    if (!rst_n) begin
      clear_model();
      track_free_valid <= 1'b0;
      dma_free_valid   <= 1'b0;
      check(stat == '0, "statistics pulse in reset");
    end else begin
      stat_monitor();
      consumers();
    end
    mac_driver();
  end

  // SEQUENCE HELPERS
  function automatic void phase(input string name);
    $display("cycle %0d: %s", cycle, name);
  endfunction

  task automatic wait_drained();
    int limit;
    limit = 0;
    while ((stimulus.size() > 0) || (sending != null) || (expected_stats.size() > 0)
           || (expected_segs.size() > 0) || (expected_up.size() > 0)
           || (expected_down.size() > 0) || (returns.size() > 0)) begin
      @(posedge clk);
      limit++;
      if (limit > DRAIN_LIMIT) begin
        check(1'b0, $sformatf(
              "did not drain: %0d stimulus, %0d counts, %0d segments",
              stimulus.size(),
              expected_stats.size(),
              expected_segs.size()
              ));
        break;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // Every frame sent is counted and every segment taken
  task automatic wait_decided();
    while ((stimulus.size() > 0) || (sending != null) || (expected_stats.size() > 0)
           || (expected_segs.size() > 0)) begin
      @(posedge clk);
    end
  endtask

  // Returns count held blocks and keeps the rest held. With one_per_quad
  // the blocks are single slots filling the buffer, and the one kept in each
  // group of four slots is chosen at random.
  task automatic release_held(input int count, input bit one_per_quad);
    int keep[BUF_SLOTS / 4];
    int held;
    foreach (keep[quad]) keep[quad] = 4 * quad + $urandom_range(3);
    release_slots = {};
    foreach (returns[i]) begin
      if (release_slots.size() < count
          && (!one_per_quad || !(int'(returns[i].slot) inside {keep}))) begin
        release_slots.push_back(int'(returns[i].slot));
      end
    end
    check(release_slots.size() == count, $sformatf(
          "%0d held blocks to return, %0d asked", release_slots.size(), count));
    held = returns.size() - count;
    while (returns.size() > held) @(posedge clk);
    release_slots = {};
  endtask

  // DATA whose IP total length names 64 payload bytes over a longer payload
  function automatic rx_frame short_field_frame(input int len);
    rx_frame frame;
    frame = make_frame(1, BREAK_NONE, BREAK_NONE, len);
    frame.beats[1].data[15:0] = {8'(16'd114), 8'(16'd114 >> 8)};
    classify(frame);
    check(frame.reason != REASON_PASS, "a frame with a short length field passes the model");
    return frame;
  endfunction

  // Mostly short segments with full ones among them
  function automatic int mixed_len();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(BUF_SLOT_BYTES, 64);
      1: return $urandom_range(2 * BUF_SLOT_BYTES, BUF_SLOT_BYTES + 1);
      2: return $urandom_range(SEG_BYTES_MAX, 2 * BUF_SLOT_BYTES + 1);
      default: return $urandom_range(256, 64);
    endcase
  endfunction

  task automatic send_random(input int count);
    for (int i = 0; i < count; i++) stimulus.push_back(random_frame());
    wait_drained();
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned ignored_before;
    int unsigned no_buffer_before;
    rx_frame     race_frame;
    int          disabled;
    string       race_outcomes;
    int          race_dropped;
    wait (run);
    passed = 0;
    failed = 0;
    cycle = 0;
    frames_sent = 0;
    frames_ignored = 0;
    gap = 0;
    gap_max = 3;
    sending = null;
    ready_percent = 100;
    return_delay_max = 20;
    hold_slots = 1'b0;
    hold_up = 1'b0;
    hold_down = 1'b0;
    init_request = 1'b0;
    stall_cycles = 0;
    tvalid = 1'b0;
    seg_ready = 1'b0;
    up_ready = 1'b0;
    down_ready = 1'b0;
    track_free_valid = 1'b0;
    dma_free_valid = 1'b0;
    foreach (stat_seen[i]) stat_seen[i] = 0;
    randomize_config();
    clear_model();
    // A falling edge is made even when the random start value was already low
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Frames during the initialisation are dropped without a count
    phase("initialisation");
    for (int i = 0; i < 6; i++) stimulus.push_back(random_frame());
    repeat (40) @(negedge clk);
    check(frames_ignored > 0, "no frame was sent during the initialisation");
    while (stimulus.size() != 0) @(posedge clk);
    init_request = 1'b1;
    wait_drained();

    // Every check alone on every opcode, then pairs in random order
    phase("each check alone and in pairs");
    for (int op = 1; op <= 6; op++) begin
      for (int b = 0; b < BREAK_COUNT; b++) begin
        stimulus.push_back(make_frame(op, break_e'(b), BREAK_NONE));
      end
    end
    wait_drained();
    for (int b = 1; b < BREAK_COUNT; b++) begin
      for (int c = 1; c < BREAK_COUNT; c++) begin
        stimulus.push_back(make_frame(random_opcode(), break_e'(b), break_e'(c)));
      end
    end
    wait_drained();

    // Random frames with consumer backpressure and slow slot returns
    phase("random frames");
    for (int round = 0; round < 6; round++) begin
      gap_max = (round % 2 == 0) ? 0 : 6;
      ready_percent = (round < 2) ? 100 : 30;
      return_delay_max = (round < 4) ? 20 : 400;
      send_random(300);
    end

    // Minimum control frames back to back, one every four cycles
    phase("minimum frames back to back");
    gap_max = 0;
    ready_percent = 100;
    return_delay_max = 20;
    stall_cycles = 0;
    for (int i = 0; i < 200; i++) begin
      stimulus.push_back(
          make_frame(
          RECEIVER ? 3 + $urandom_range(3) : 3 + $urandom_range(1), BREAK_NONE, BREAK_NONE));
    end
    wait_drained();
    check(stall_cycles == 0, $sformatf(
          "back-to-back control frames stalled %0d cycles", stall_cycles));

    // DATA and REPAIR of mixed lengths back to back, with quick and slow
    // returns, so blocks of every size are taken, packed and freed
    if (RECEIVER) begin
      phase("mixed segment lengths at the line rate");
      gap_max = 0;
      ready_percent = 100;
      slots_peak = 0;
      foreach (block_takes[size]) block_takes[size] = 0;
      for (int round = 0; round < 2; round++) begin
        return_delay_max = (round == 0) ? 20 : 600;
        for (int i = 0; i < 300; i++) begin
          stimulus.push_back(make_frame(1 + $urandom_range(1), BREAK_NONE, BREAK_NONE, mixed_len()
                             ));
        end
        wait_drained();
      end
      check(block_takes[0] > 0 && block_takes[1] > 0 && block_takes[2] > 0 && block_takes[3] > 0,
            $sformatf(
            "blocks taken: %0d of one slot, %0d of two, %0d of three, %0d of four",
            block_takes[0],
            block_takes[1],
            block_takes[2],
            block_takes[3]
            ));
      check(slots_peak == BUF_SLOTS, $sformatf("at most %0d slots were in use", slots_peak));

      // Eight two-slot segments fill the buffer and four of them are freed.
      // The eight free slots take a four-slot and a three-slot segment, then
      // refuse a two-slot one and take a single slot.
      phase("segments taken while enough slots are free");
      hold_slots = 1'b1;
      return_delay_max = 0;
      for (int i = 0; i < BUF_SLOTS / 2; i++) begin
        stimulus.push_back(
            make_frame(
            1, BREAK_NONE, BREAK_NONE, BUF_SLOT_BYTES + 1 + $urandom_range(BUF_SLOT_BYTES - 1)));
      end
      wait_decided();
      release_held(BUF_SLOTS / 4, 0);
      no_buffer_before = stat_seen[ST_DROP_NO_BUFFER];
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, SEG_BYTES_MAX));
      stimulus.push_back(make_frame(2, BREAK_NONE, BREAK_NONE, 3 * BUF_SLOT_BYTES));
      wait_decided();
      check(stat_seen[ST_DROP_NO_BUFFER] == no_buffer_before,
            "a four-slot or three-slot segment was dropped with eight slots free");
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, BUF_SLOT_BYTES + 1));
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, 1));
      wait_decided();
      check(stat_seen[ST_DROP_NO_BUFFER] == no_buffer_before + 1,
            "a two-slot segment was not dropped with one slot free, or the single slot was");
      hold_slots = 1'b0;
      wait_drained();
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, SEG_BYTES_MAX));
      wait_drained();
      check(stat_seen[ST_DROP_NO_BUFFER] == no_buffer_before + 1,
            "a full segment was dropped with the buffer empty");

      // Single-slot segments fill the buffer, and one of them stays held in
      // each group of four slots. The twelve free slots take three full
      // segments although no four neighbouring slots are free.
      phase("full segments around held single slots");
      hold_slots = 1'b1;
      for (int i = 0; i < BUF_SLOTS; i++) begin
        stimulus.push_back(make_frame(1 + $urandom_range(1), BREAK_NONE, BREAK_NONE,
                                      1 + $urandom_range(BUF_SLOT_BYTES - 1)));
      end
      wait_decided();
      release_held(BUF_SLOTS - BUF_SLOTS / 4, 1);
      no_buffer_before = stat_seen[ST_DROP_NO_BUFFER];
      for (int i = 0; i < 3; i++) begin
        stimulus.push_back(make_frame(1 + $urandom_range(1), BREAK_NONE, BREAK_NONE,
                                      3 * BUF_SLOT_BYTES + 1 + $urandom_range(BUF_SLOT_BYTES - 1)));
      end
      wait_decided();
      check(stat_seen[ST_DROP_NO_BUFFER] == no_buffer_before, $sformatf(
            "%0d full segments dropped with twelve slots free around four held ones",
            stat_seen[ST_DROP_NO_BUFFER] - no_buffer_before));
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, 1));
      wait_decided();
      check(stat_seen[ST_DROP_NO_BUFFER] == no_buffer_before + 1,
            "a segment was not dropped with every slot held");
      hold_slots = 1'b0;
      wait_drained();

      // A frame whose IP total length claims one slot but that carries three
      // takes one slot, between two held segments whose payload must survive
      phase("payload longer than its length field");
      hold_slots = 1'b1;
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, BUF_SLOT_BYTES));
      stimulus.push_back(short_field_frame(3 * BUF_SLOT_BYTES));
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, BUF_SLOT_BYTES));
      wait_decided();
      hold_slots = 1'b0;
      wait_drained();
    end

    // Full queues: DATA with every slot taken, control frames with a full queue
    phase("full queues");
    hold_slots = 1'b1;
    hold_up = 1'b1;
    hold_down = 1'b1;
    ready_percent = 0;
    for (int i = 0; i < 14; i++) begin
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE));
      stimulus.push_back(make_frame(4, BREAK_NONE, BREAK_NONE));
      stimulus.push_back(make_frame(6, BREAK_NONE, BREAK_NONE));
    end
    while (!(stimulus.size() == 0 && sending == null && expected_stats.size() == 0)) @(posedge clk);
    check(stat_seen[ST_DROP_NO_BUFFER] > 0, "no frame was dropped for want of room");
    hold_slots = 1'b0;
    hold_up = 1'b0;
    hold_down = 1'b0;
    ready_percent = 100;
    wait_drained();

    // ACKs and NACKs of a group that wait in the queue while the group is
    // disabled come out stale, also when it is enabled again a cycle later.
    // Those of other groups and those behind the enable do not.
    if (!RECEIVER) begin
      phase("control frames held across a disable");
      gap_max = 0;
      ready_percent = 100;
      hold_up = 1'b1;
      disabled = enabled_group();
      for (int i = 0; i < 6; i++) begin
        stimulus.push_back(make_frame(3 + i % 2, BREAK_NONE, BREAK_NONE, -1,
                                      (i % 3 == 2) ? other_group(disabled) : disabled));
      end
      wait_decided();
      foreach (expected_up[i]) begin
        if (int'(expected_up[i].evt.group) == disabled) expected_up[i].evt.stale = 1'b1;
      end
      @(negedge clk);
      grp_ctl[disabled].enable = 1'b0;
      @(negedge clk);
      grp_ctl[disabled].enable = 1'b1;
      stimulus.push_back(make_frame(3, BREAK_NONE, BREAK_NONE, -1, disabled));
      stimulus.push_back(make_frame(4, BREAK_NONE, BREAK_NONE, -1, disabled));
      wait_decided();
      hold_up = 1'b0;
      wait_drained();

      // One frame at a time, with the enable bit low for one cycle at a
      // later offset from the frame's last beat each time. A frame checked
      // after the low cycle is current (C), one checked in it is dropped
      // (D) and one checked before it is queued stale (S), so the outcomes
      // run C, then D, then S, and never go back.
      phase("disable around the check");
      race_outcomes = "";
      for (int offset = 0; offset < 12; offset++) begin
        hold_up = 1'b1;
        race_frame = make_frame(3 + offset % 2, BREAK_NONE, BREAK_NONE, -1, disabled);
        race_frame.race = 1'b1;
        stimulus.push_back(race_frame);
        do @(negedge clk);
        while (!(sending == race_frame && beat_index == race_frame.beats.size() - 1));
        repeat (offset) @(negedge clk);
        grp_ctl[disabled].enable = 1'b0;
        @(negedge clk);
        grp_ctl[disabled].enable = 1'b1;
        wait_decided();
        hold_up = 1'b0;
        wait_drained();
        if (race_frame.reason != REASON_PASS) race_outcomes = {race_outcomes, "D"};
        else if (race_frame.seen_stale) race_outcomes = {race_outcomes, "S"};
        else race_outcomes = {race_outcomes, "C"};
      end
      for (int i = 1; i < race_outcomes.len(); i++) begin
        check(race_outcomes[i] >= race_outcomes[i-1], $sformatf(
              "outcomes %s by offset of the disable go back", race_outcomes));
      end
      race_dropped = 0;
      foreach (race_outcomes[i]) race_dropped += int'(race_outcomes[i] == "D");
      check(race_outcomes[race_outcomes.len()-1] == "S" && race_dropped > 0, $sformatf(
            "outcomes %s by offset of the disable: none dropped or none stale", race_outcomes));
      $display("outcomes by offset of the disable: %s", race_outcomes);
    end

    // Reset in the middle of a frame. The rest of that frame is never counted.
    phase("reset in mid-frame");
    for (int round = 0; round < 6; round++) begin
      gap_max = 2;
      ready_percent = 60;
      for (int i = 0; i < 12; i++) stimulus.push_back(random_frame());
      stimulus.push_back(make_frame(1, BREAK_NONE, BREAK_NONE, 100 + $urandom_range(400)));
      while (!(sending != null && beat_index > 2 && sending.beats.size() > 8)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      // Half of the rounds keep INIT_DONE high, so only the search for the
      // next frame boundary keeps the rest of the cut frame out.
      init_request = round % 2 == 1;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      rst_n = 1'b1;
      repeat ($urandom_range(30)) @(negedge clk);
      // A frame whose first beat meets the first cycle of INIT_DONE counts
      stimulus = {};
      gap_max  = 0;
      while (!(sending == null && gap == 0)) @(posedge clk);
      init_request = 1'b0;
      @(negedge clk);
      ignored_before = frames_ignored;
      stimulus.push_back(make_frame(4, BREAK_NONE, BREAK_NONE));
      init_request = 1'b1;
      @(posedge clk);
      @(negedge clk);
      check(frames_ignored == ignored_before, "frame at the end of the initialisation ignored");
      wait_drained();
      send_random(20);
    end

    $display("%0d frames sent, %0d during reset or initialisation", frames_sent, frames_ignored);
    for (int i = int'(ST_RX_DATA); i <= int'(ST_DROP_NO_BUFFER); i++) begin
      stat_e counter;
      counter = stat_e'(i);
      $display("  %-20s %0d", counter.name(), stat_seen[i]);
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
