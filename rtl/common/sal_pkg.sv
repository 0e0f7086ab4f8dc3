// Widths, wire format and inter-unit records shared by both builds.
package sal_pkg;

  // BUS WIDTHS
  localparam int unsigned DATA_W = 128;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // PROTOCOL SIZES
  localparam int unsigned PSN_W = 24;
  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned CHILDREN = 8;
  localparam int unsigned CHILD_W = 3;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned BLOCK_PSNS = 64;
  localparam int unsigned BLOCK_SHIFT = 6;
  localparam int unsigned WINDOW_BLOCKS = 8;
  localparam int unsigned BLOCK_IDX_W = 3;
  localparam int unsigned WINDOW_PSNS = 512;
  localparam int unsigned WINDOW_W = 9;
  localparam int unsigned SEG_BYTES_MAX = 4096;
  localparam int unsigned LEN_W = 13;
  localparam int unsigned HDR_BYTES = 64;
  localparam int unsigned HDR_BEATS = HDR_BYTES / KEEP_W;
  localparam int unsigned SEG_BEATS_MAX = SEG_BYTES_MAX / KEEP_W;
  localparam int unsigned WIRE_OVERHEAD_BYTES = 24;  // FCS, preamble and gap
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned SEG_SEQ_W = 6;  // wraps well past the frames queued for a tracker and not yet counted

  // HOST MEMORY
  localparam int unsigned BURST_BYTES = 256;
  localparam int unsigned BURST_BEATS = BURST_BYTES / KEEP_W;
  localparam int unsigned BURSTS_PER_SEG = SEG_BYTES_MAX / BURST_BYTES;
  localparam int unsigned READS_MAX = 16;
  localparam int unsigned WRITES_MAX = 16;
  localparam int unsigned INFLIGHT_W = 5;
  localparam int unsigned BUF_WORDS = 1024;
  localparam int unsigned BUF_ADDR_W = 10;
  localparam int unsigned BUF_SLOTS = 16;  // 1 KiB receive-buffer slots
  localparam int unsigned BUF_SLOT_W = 4;
  localparam int unsigned BUF_SLOT_BEATS = BUF_WORDS / BUF_SLOTS;
  localparam int unsigned BUF_SLOT_BEAT_W = 6;
  localparam int unsigned BUF_SLOT_BYTES = BUF_SLOT_BEATS * KEEP_W;
  localparam int unsigned BUF_SIZE_W = 2;  // slots of a block, minus one
  localparam int unsigned TX_SLOTS = 16;  // 1 KiB transmit-buffer slots
  localparam int unsigned TX_SLOT_W = 4;
  localparam int unsigned TX_SLOT_BEATS = BUF_WORDS / TX_SLOTS;
  localparam int unsigned TX_SLOT_BEAT_W = 6;
  localparam int unsigned TX_SLOT_BYTES = TX_SLOT_BEATS * KEEP_W;
  localparam int unsigned TX_SIZE_W = 2;  // slots of a block, minus one
  // A block is up to four slots of either buffer, any free ones, listed in
  // order. Units address a block by its entry (its first slot) and the beat
  // within the block, and the buffer port maps that to the slot in the list.
  localparam int unsigned BLOCK_SLOTS = 4;
  localparam int unsigned BLOCK_BEAT_W = 8;
  localparam int unsigned BLOCK_ADDR_W = BUF_SLOT_W + BLOCK_BEAT_W;
  localparam int unsigned SLOT_SHIFT = 12;  // 4 KiB ring slot
  localparam int unsigned RECORD_SHIFT = 4;  // 16-byte record
  localparam int unsigned RING_LOG2_W = 5;
  localparam int unsigned RING_LOG2_MIN = 9;
  localparam int unsigned RING_LOG2_MAX = 24;

  // TIME
  localparam int unsigned US_W = 16;
  localparam int unsigned WHEEL_SLOTS = 256;
  localparam int unsigned WHEEL_W = 8;
  localparam int unsigned PRESCALE_W = 7;
  localparam int unsigned TIMER_W = 8;  // delays and holdoffs in microseconds
  localparam int unsigned LONG_TIMER_W = 12;  // ACK interval and tail interval
  localparam int unsigned PACE_W = 16;

  // PROTOCOL CONSTANTS
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [23:0] MCAST_OUI = 24'h01005e;
  localparam logic [15:0] THDR_BYTES = 16'd22;
  localparam logic [15:0] IP_HDR_BYTES = 16'd20;
  localparam logic [15:0] UDP_HDR_BYTES = 16'd8;

  // BASIC TYPES
  typedef logic [PSN_W-1:0] psn_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [CHILD_W-1:0] child_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [BLOCK_PSNS-1:0] bitmap_t;
  typedef logic [BLOCK_IDX_W-1:0] block_idx_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [US_W-1:0] usec_t;
  typedef logic [47:0] mac_t;
  typedef logic [31:0] ip_t;
  typedef logic [BUF_SLOT_W-1:0] buf_slot_t;
  typedef logic [BUF_SIZE_W-1:0] buf_size_t;
  typedef logic [TX_SLOT_W-1:0] tx_slot_t;
  typedef logic [BLOCK_SLOTS-1:0][BUF_SLOT_W-1:0] slot_list_t;
  typedef logic [BLOCK_ADDR_W-1:0] block_addr_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SEG_SEQ_W-1:0] seg_seq_t;
  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [LONG_TIMER_W-1:0] long_timer_t;
  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // WIRE FORMAT
  typedef enum logic [7:0] {
    OP_NONE    = 8'h00,
    OP_DATA    = 8'h01,
    OP_REPAIR  = 8'h02,
    OP_NACK    = 8'h03,
    OP_ACK     = 8'h04,
    OP_CONFIRM = 8'h05,
    OP_SYNC    = 8'h06
  } opcode_e;

  typedef struct packed {
    logic [4:0] reserved;
    logic       partial;   // ACK: part of the subtree is not counted
    logic       last;      // DATA: nothing more queued for the group
    logic       released;  // CONFIRM: the listed PSNs are gone
  } flags_t;

  // Transport header, 22 bytes, bytes 42 to 63 of the frame.
  typedef struct packed {
    opcode_e                  opcode;
    flags_t                   flags;
    logic [7-GROUP_W:0]       group_pad;
    group_t                   group;
    logic [7-CHILD_W:0]       child_pad;
    child_t                   child;
    logic [7-LEVEL_W:0]       level_pad;
    level_t                   level;
    logic [7:0]               reserved0;
    psn_t                     psn;
    logic [7:0]               reserved1;
    logic [15:0]              length;
    bitmap_t                  bitmap;
    logic [15:0]              reserved2;
  } thdr_t;

  // Whole 64-byte header; the first field is byte 0 on the wire.
  typedef struct packed {
    mac_t        eth_dst;
    mac_t        eth_src;
    logic [15:0] eth_type;
    logic [3:0]  ip_version;
    logic [3:0]  ip_ihl;
    logic [7:0]  ip_tos;
    logic [15:0] ip_total_len;
    logic [15:0] ip_id;
    logic [2:0]  ip_flags;
    logic [12:0] ip_frag_off;
    logic [7:0]  ip_ttl;
    logic [7:0]  ip_proto;
    logic [15:0] ip_checksum;
    ip_t         ip_src;
    ip_t         ip_dst;
    logic [15:0] udp_src_port;
    logic [15:0] udp_dst_port;
    logic [15:0] udp_len;
    logic [15:0] udp_checksum;
    thdr_t       thdr;
  } hdr_t;

  localparam int unsigned HDR_W = $bits(hdr_t);

  // Byte 0 of the frame travels in tdata[7:0] of the first beat, while a
  // packed header holds byte 0 in its top bits, so every header crosses the
  // bus through this swap.
  function automatic logic [HDR_W-1:0] hdr_swap(input logic [HDR_W-1:0] bytes_in);
    logic [HDR_W-1:0] bytes_out;
    for (int i = 0; i < HDR_BYTES; i++) begin
      bytes_out[8*i+:8] = bytes_in[HDR_W-8-8*i+:8];
    end
    return bytes_out;
  endfunction

  // Helpers below take whole fields and use only some of their bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // IPv4 multicast MAC: 01:00:5e plus the low 23 bits of the group address
  function automatic mac_t mcast_mac(input ip_t group_ip);
    return {MCAST_OUI, 1'b0, group_ip[22:0]};
  endfunction

  // PSN WINDOW ARITHMETIC
  function automatic psn_t block_base(input psn_t psn);
    return {psn[PSN_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b0}}};
  endfunction

  function automatic block_idx_t block_idx(input psn_t psn);
    return psn[BLOCK_SHIFT+:BLOCK_IDX_W];
  endfunction

  // True when psn lies inside the block-aligned window that starts at base.
  function automatic logic in_window(input psn_t base, input psn_t psn);
    psn_t offset;
    offset = psn - block_base(base);
    return offset < psn_t'(WINDOW_PSNS);
  endfunction

  // True when a is strictly before b within half the PSN space.
  function automatic logic psn_before(input psn_t a, input psn_t b);
    psn_t diff;
    diff = b - a;
    return (diff != '0) && !diff[PSN_W-1];
  endfunction

  // Split PSN arithmetic
  // A 24-bit ripple carry takes most of a cycle in the slow corner, so the
  // upper half is formed for both carries of the lower half and the carry
  // picks one.
  localparam int unsigned PSN_HALF_W = PSN_W / 2;

  function automatic psn_t psn_diff(input psn_t a, input psn_t b);
    logic [PSN_HALF_W:0]         lower;
    logic [PSN_W-PSN_HALF_W-1:0] upper_plain;
    logic [PSN_W-PSN_HALF_W-1:0] upper_borrow;
    lower        = {1'b0, a[PSN_HALF_W-1:0]} - {1'b0, b[PSN_HALF_W-1:0]};
    upper_plain  = a[PSN_W-1:PSN_HALF_W] - b[PSN_W-1:PSN_HALF_W];
    upper_borrow = a[PSN_W-1:PSN_HALF_W] + ~b[PSN_W-1:PSN_HALF_W];
    return {lower[PSN_HALF_W] ? upper_borrow : upper_plain, lower[PSN_HALF_W-1:0]};
  endfunction

  function automatic psn_t psn_sum(input psn_t a, input psn_t b);
    logic [PSN_HALF_W:0]         lower;
    logic [PSN_W-PSN_HALF_W-1:0] upper_plain;
    logic [PSN_W-PSN_HALF_W-1:0] upper_carry;
    lower       = {1'b0, a[PSN_HALF_W-1:0]} + {1'b0, b[PSN_HALF_W-1:0]};
    upper_plain = a[PSN_W-1:PSN_HALF_W] + b[PSN_W-1:PSN_HALF_W];
    upper_carry = a[PSN_W-1:PSN_HALF_W] + b[PSN_W-1:PSN_HALF_W] + 1'b1;
    return {lower[PSN_HALF_W] ? upper_carry : upper_plain, lower[PSN_HALF_W-1:0]};
  endfunction

  // Same result as psn_before. The borrow into the top bit of b - a comes
  // from a compare tree of the lower bits rather than a carry chain, and the
  // inequality is taken from the operands.
  localparam int unsigned PSN_TREE_LEVELS = $clog2(PSN_W - 1);

  function automatic logic psn_earlier(input psn_t a, input psn_t b);
    logic [(1 << PSN_TREE_LEVELS)-1:0] below;  // b below a over the span
    logic [(1 << PSN_TREE_LEVELS)-1:0] equal;
    below = '0;
    equal = '1;
    below[PSN_W-2:0] = ~b[PSN_W-2:0] & a[PSN_W-2:0];
    equal[PSN_W-2:0] = ~(b[PSN_W-2:0] ^ a[PSN_W-2:0]);
    for (int level = 0; level < PSN_TREE_LEVELS; level++) begin
      for (int k = 0; k < ((1 << PSN_TREE_LEVELS) >> (level + 1)); k++) begin
        below[k] = below[2*k+1] || (equal[2*k+1] && below[2*k]);
        equal[k] = equal[2*k+1] && equal[2*k];
      end
    end
    return (a != b) && !(a[PSN_W-1] ^ b[PSN_W-1] ^ below[0]);
  endfunction

  // Base plus index kept as two half sums with their own carries, so that a
  // sum can be registered before its carries are resolved
  typedef struct packed {
    logic [PSN_HALF_W:0] upper;
    logic [PSN_HALF_W:0] lower;
  } psn_halves_t;

  function automatic psn_halves_t psn_halves(input psn_t base, input psn_t index);
    psn_halves_t sum;
    sum.lower = {1'b0, base[PSN_HALF_W-1:0]} + {1'b0, index[PSN_HALF_W-1:0]};
    sum.upper = {1'b0, base[PSN_W-1:PSN_HALF_W]} + {1'b0, index[PSN_W-1:PSN_HALF_W]};
    return sum;
  endfunction

  // Carry out and sum. An upper half of all ones can only come without its
  // own carry.
  function automatic logic [PSN_W:0] psn_halves_join(input psn_halves_t sum);
    logic [PSN_HALF_W-1:0] upper;
    logic                  carry;
    upper = sum.upper[PSN_HALF_W-1:0] + PSN_HALF_W'(sum.lower[PSN_HALF_W]);
    carry = sum.upper[PSN_HALF_W] || (sum.lower[PSN_HALF_W] && (&sum.upper[PSN_HALF_W-1:0]));
    return {carry, upper, sum.lower[PSN_HALF_W-1:0]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // CONFIGURATION
  typedef struct packed {
    mac_t                  node_mac;
    ip_t                   node_ip;
    logic [15:0]           udp_port;
    logic [7:0]            ip_ttl;
    logic [PRESCALE_W-1:0] prescale;          // cycles per microsecond minus one
    timer_t                supp_interval_us;  // suppression interval per level
    timer_t                retry_us;
    timer_t                holdoff_us;
    long_timer_t           ack_interval_us;
    timer_t                ack_quiet_us;
    logic [3:0]            missed_limit;
    long_timer_t           tail_interval_us;
    logic [PACE_W-1:0]     pace_rate;         // wire bytes per cycle, 8.8 fixed point
    logic [2:0]            park_limit;
  } gcfg_t;

  typedef struct packed {
    ip_t                    group_ip;
    ip_t                    parent_ip;
    mac_t                   parent_mac;
    child_t                 child_index;  // own index under the parent
    level_t                 level;        // own tree level in this group
    logic [ADDR_W-1:SLOT_SHIFT] ring_base;
    logic [RING_LOG2_W-1:0] ring_log2;
    logic [ADDR_W-1:RECORD_SHIFT] record_base;  // completion ring or release record
    len_t                   seg_len;
  } grp_cfg_t;

  typedef struct packed {
    logic                  enable;
    logic                  join_mode;
    logic [3:0]            share;
    logic [CHILDREN-1:0]   child_mask;
    psn_t                  start_psn;
    psn_t                  doorbell_psn;  // producer on the source, consumer on a receiver
  } grp_ctl_t;

  // SOURCE RECORDS
  typedef struct packed {
    group_t group;
    psn_t   psn;
    logic   repair;
    logic   last;
    epoch_t epoch;
  } tx_job_t;

  typedef struct packed {
    group_t    group;
    psn_t      psn;
    logic      repair;
    logic      last;
    len_t      len;
    tx_slot_t  slot;  // first slot of the block
  } tx_seg_t;

  typedef struct packed {
    logic   valid;
    group_t group;
    psn_t   psn;
  } psn_hold_t;

  typedef struct packed {
    group_t group;
    psn_t   psn;
  } group_psn_t;

  // Control frame request into the frame transmitter. ACK and NACK go to the
  // group's parent, CONFIRM and SYNC to the group address.
  typedef struct packed {
    opcode_e opcode;
    flags_t  flags;
    group_t  group;
    psn_t    psn;
    bitmap_t bitmap;
  } tx_ctl_t;

  // RECEIVE RECORDS
  typedef struct packed {
    opcode_e opcode;
    flags_t  flags;
    group_t  group;
    child_t  child;
    level_t  level;
    psn_t    psn;
    bitmap_t  bitmap;
    ip_t      src_ip;
    epoch_t   epoch;    // tracker epoch of the group at the header check
    logic     stale;    // that epoch has moved on since, marked by the queue to the tracker
    seg_seq_t seg_seq;  // segments, CONFIRMs and SYNCs queued to the tracker before this event
  } ctl_evt_t;

  typedef struct packed {
    opcode_e   opcode;
    flags_t    flags;
    group_t    group;
    psn_t      psn;
    len_t      len;
    buf_slot_t slot;
    epoch_t    epoch;  // tracker epoch of the group at the header check
    logic      stale;  // that epoch has moved on since, marked by the segment queue
  } rx_seg_t;

  typedef enum logic [1:0] {
    CPL_NONE = 2'd0,
    CPL_OK   = 2'd1,
    CPL_LOST = 2'd2
  } cpl_status_e;

  // Placement job: payload from a buffer slot, then the completion record.
  // A LOST job writes the record alone.
  typedef struct packed {
    group_t      group;
    psn_t        psn;
    len_t        len;
    buf_slot_t   slot;
    cpl_status_e status;
    opcode_e     opcode;
    epoch_t      epoch;
  } place_job_t;

  typedef struct packed {
    group_t group;
    psn_t   psn;
    epoch_t epoch;
    logic   stale;  // the group was closed, opened or stopped while the job was held
    logic   error;
  } place_done_t;

  typedef struct packed {
    group_t     group;
    block_idx_t block;
  } range_t;

  typedef enum logic {
    WHEEL_ARM    = 1'b0,
    WHEEL_CANCEL = 1'b1
  } wheel_op_e;

  // Timer wheel command. An arm targets slot now + 1 + delay, which the
  // tracker computes from the wheel's current slot.
  typedef struct packed {
    wheel_op_e              op;
    group_t                 group;
    block_idx_t             block;
    logic [WHEEL_W-1:0]     slot;
  } wheel_cmd_t;

  typedef struct packed {
    group_t             group;
    block_idx_t         block;
    logic [WHEEL_W-1:0] slot;
  } expiry_t;

  typedef struct packed {
    group_t  group;
    psn_t    base;
    bitmap_t bitmap;
  } nack_t;

  // STATISTICS
  typedef enum logic [5:0] {
    ST_TX_DATA,
    ST_TX_REPAIR,
    ST_TX_NACK,
    ST_TX_ACK,
    ST_TX_CONFIRM,
    ST_TX_SYNC,
    ST_RX_DATA,
    ST_RX_REPAIR,
    ST_RX_NACK,
    ST_RX_ACK,
    ST_RX_CONFIRM,
    ST_RX_SYNC,
    ST_DROP_MAC_STATUS,
    ST_DROP_RUNT,
    ST_DROP_OVERSIZE,
    ST_DROP_ETHERTYPE,
    ST_DROP_IP_VERSION,
    ST_DROP_FRAGMENT,
    ST_DROP_IP_CHECKSUM,
    ST_DROP_PROTOCOL,
    ST_DROP_LENGTH,
    ST_DROP_UDP_PORT,
    ST_DROP_DST_MAC,
    ST_DROP_DST_IP,
    ST_DROP_GROUP,
    ST_DROP_OPCODE,
    ST_DROP_BAD_LEN,
    ST_DROP_NO_BUFFER,
    ST_DUPLICATE,
    ST_OUT_OF_WINDOW,
    ST_RING_FULL,
    ST_LOST,
    ST_NACK_SENT,
    ST_NACK_FORWARDED,
    ST_NACK_ABSORBED,
    ST_CHILD_DROP,
    ST_CHILD_READMIT,
    ST_CHILD_BAD_IP,
    ST_ACK_IGNORED,
    ST_REPAIR_HELD,
    ST_RELEASED_ERROR,
    ST_BEYOND_NEXT_ERROR,
    ST_UNALIGNED,
    ST_ACK_ERROR,
    ST_ACK_OLD,
    ST_TAIL_PROBE,
    ST_AXI_ERROR,
    ST_COUNT
  } stat_e;

  localparam int unsigned STATS = int'(ST_COUNT);

  function automatic logic [STATS-1:0] stat_span(input stat_e first, input stat_e last);
    logic [STATS-1:0] span;
    for (int unsigned index = 0; index < STATS; index++) begin
      span[index] = (index >= int'(first)) && (index <= int'(last));
    end
    return span;
  endfunction

  // Counters that each build moves. The register block holds only these, and
  // the others read 0.
  localparam logic [STATS-1:0] SOURCE_STATS = stat_span(ST_TX_DATA, ST_TX_REPAIR) |
      stat_span(ST_TX_CONFIRM, ST_TX_SYNC) | stat_span(ST_RX_NACK, ST_RX_ACK) |
      stat_span(ST_DROP_MAC_STATUS, ST_DROP_NO_BUFFER) | stat_span(ST_REPAIR_HELD, ST_AXI_ERROR);
  localparam logic [STATS-1:0] RECEIVER_STATS = stat_span(ST_TX_NACK, ST_TX_ACK) |
      stat_span(ST_RX_DATA, ST_ACK_IGNORED) | stat_span(ST_UNALIGNED, ST_UNALIGNED) |
      stat_span(ST_AXI_ERROR, ST_AXI_ERROR);

  // INTERRUPT CAUSES
  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_CHILD_DROP = 2;
  localparam int unsigned IRQ_CAUSES = 3;

  // BUILDS
  localparam int unsigned BUILD_SOURCE = 1;
  localparam int unsigned BUILD_RECEIVER = 2;

endpackage
