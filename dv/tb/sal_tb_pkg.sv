// Shared testbench classes: frames, host memory, network, capture and the reference model.
package sal_tb_pkg;
  import sal_pkg::*;

  // Tests set class fields through handles, which lint does not follow
  /* verilator lint_off UNDRIVEN */

  // SIZES
  localparam int unsigned NODES_MAX = 22;  // the source and a three-level tree of 21
  localparam int unsigned VIRTUAL_CHILDREN = 8;
  localparam int unsigned CYCLES_PER_US = 96;
  localparam longint unsigned CYCLE_PS = 10417;
  localparam int unsigned LINE_CREDIT_PER_CYCLE = 1250;  // 10 Gb/s in bytes per cycle times 96
  localparam int unsigned LINE_COST_PER_BYTE = 96;
  localparam int unsigned FRAME_BYTES_MIN = 64;
  localparam int unsigned FRAME_BYTES_MAX = 4160;
  localparam int unsigned PSN_MOD = 1 << PSN_W;

  // OPCODES AS NUMBERS
  localparam int unsigned OPC_DATA = 1;
  localparam int unsigned OPC_REPAIR = 2;
  localparam int unsigned OPC_NACK = 3;
  localparam int unsigned OPC_ACK = 4;
  localparam int unsigned OPC_CONFIRM = 5;
  localparam int unsigned OPC_SYNC = 6;

  // GLOBAL REGISTERS
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_STATUS = 16'h004;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h008;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h00C;
  localparam logic [15:0] REG_NODE_MAC_LO = 16'h010;
  localparam logic [15:0] REG_NODE_MAC_HI = 16'h014;
  localparam logic [15:0] REG_NODE_IP = 16'h018;
  localparam logic [15:0] REG_UDP_PORT = 16'h01C;
  localparam logic [15:0] REG_IP_TTL = 16'h020;
  localparam logic [15:0] REG_PRESCALE = 16'h024;
  localparam logic [15:0] REG_SUPP_INTERVAL = 16'h028;
  localparam logic [15:0] REG_RETRY_DELAY = 16'h02C;
  localparam logic [15:0] REG_HOLDOFF = 16'h030;
  localparam logic [15:0] REG_ACK_INTERVAL = 16'h034;
  localparam logic [15:0] REG_ACK_QUIET = 16'h038;
  localparam logic [15:0] REG_MISSED_LIMIT = 16'h03C;
  localparam logic [15:0] REG_TAIL_INTERVAL = 16'h040;
  localparam logic [15:0] REG_PACE_RATE = 16'h044;
  localparam logic [15:0] REG_PARK_LIMIT = 16'h048;
  localparam logic [15:0] REG_GROUP_ENABLE = 16'h04C;
  localparam logic [15:0] REG_GROUP_JOIN = 16'h050;
  localparam logic [15:0] REG_GROUP_DISABLE_DONE = 16'h054;
  localparam logic [15:0] REG_GROUP_ERROR = 16'h058;
  localparam logic [15:0] REG_STATS_CLEAR = 16'h05C;

  // GROUP REGISTERS
  localparam logic [15:0] GROUP_BASE = 16'h400;
  localparam logic [15:0] GROUP_STRIDE = 16'h040;
  localparam logic [15:0] G_GROUP_IP = 16'h00;
  localparam logic [15:0] G_PARENT_IP = 16'h04;
  localparam logic [15:0] G_PARENT_MAC_LO = 16'h08;
  localparam logic [15:0] G_PARENT_MAC_HI = 16'h0C;
  localparam logic [15:0] G_TREE = 16'h10;
  localparam logic [15:0] G_RING_BASE_LO = 16'h14;
  localparam logic [15:0] G_RING_BASE_HI = 16'h18;
  localparam logic [15:0] G_RING_LOG2 = 16'h1C;
  localparam logic [15:0] G_RECORD_BASE_LO = 16'h20;
  localparam logic [15:0] G_RECORD_BASE_HI = 16'h24;
  localparam logic [15:0] G_SEG_LEN = 16'h28;
  localparam logic [15:0] G_START_PSN = 16'h2C;
  localparam logic [15:0] G_DOORBELL = 16'h30;
  localparam logic [15:0] G_STATUS_A = 16'h34;
  localparam logic [15:0] G_STATUS_B = 16'h38;
  localparam logic [15:0] G_STATUS_C = 16'h3C;

  localparam logic [31:0] RING_LOG2_RESET = 32'd9;

  localparam logic [15:0] CHILD_ADDR_BASE = 16'hC00;
  localparam logic [15:0] STATS_BASE = 16'h800;

  localparam logic [31:0] ID_VALUE = 32'h5341_0100;
  localparam logic [15:0] UDP_PORT_DEFAULT = 16'hD5A0;

  // IRQ bits
  localparam int unsigned IRQ_BIT_COMPLETION = 0;
  localparam int unsigned IRQ_BIT_ERROR = 1;
  localparam int unsigned IRQ_BIT_CHILD_DROP = 2;

  function automatic logic [15:0] group_reg(input int unsigned group, input logic [15:0] offset);
    return GROUP_BASE + 16'(group) * GROUP_STRIDE + offset;
  endfunction

  function automatic logic [15:0] stat_reg(input stat_e stat);
    return STATS_BASE + 16'(4 * int'(stat));
  endfunction

  function automatic logic [15:0] child_reg(input int unsigned group, input int unsigned child);
    return CHILD_ADDR_BASE + 16'((group * CHILDREN + child) * 4);
  endfunction

  // Global register table for the reset and access checks. A register or field
  // of the other build reads 0 and keeps nothing.
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset_value;
    logic [31:0] mask;        // bits that read back what was written
    bit          read_only;
  } reg_info_t;

  function automatic void global_regs(input int unsigned build, ref reg_info_t regs[$]);
    bit source;
    bit receiver;
    source   = build == BUILD_SOURCE;
    receiver = build == BUILD_RECEIVER;
    regs.delete();
    regs.push_back('{REG_ID, ID_VALUE | 32'(build), 32'h0, 1'b1});
    regs.push_back('{REG_STATUS, 32'h1, 32'h0, 1'b1});
    regs.push_back('{REG_IRQ_STATUS, 32'h0, 32'h0, 1'b0});
    regs.push_back('{REG_IRQ_ENABLE, 32'h0, receiver ? 32'h7 : 32'h3, 1'b0});
    regs.push_back('{REG_NODE_MAC_LO, 32'h0, 32'hFFFF_FFFF, 1'b0});
    regs.push_back('{REG_NODE_MAC_HI, 32'h0, 32'h0000_FFFF, 1'b0});
    regs.push_back('{REG_NODE_IP, 32'h0, 32'hFFFF_FFFF, 1'b0});
    regs.push_back('{REG_UDP_PORT, 32'(UDP_PORT_DEFAULT), 32'h0000_FFFF, 1'b0});
    regs.push_back('{REG_IP_TTL, 32'd64, 32'h0000_00FF, 1'b0});
    regs.push_back('{REG_PRESCALE, 32'd95, 32'h0000_007F, 1'b0});
    regs.push_back('{REG_SUPP_INTERVAL, receiver ? 32'd16 : 32'h0, receiver ? 32'h0000_00FF : 32'h0, 1'b0});
    regs.push_back('{REG_RETRY_DELAY, receiver ? 32'd80 : 32'h0, receiver ? 32'h0000_00FF : 32'h0, 1'b0});
    regs.push_back('{REG_HOLDOFF, 32'd24, 32'h0000_00FF, 1'b0});
    regs.push_back('{REG_ACK_INTERVAL, 32'd256, 32'h0000_0FFF, 1'b0});
    regs.push_back('{REG_ACK_QUIET, receiver ? 32'd8 : 32'h0, receiver ? 32'h0000_00FF : 32'h0, 1'b0});
    regs.push_back('{REG_MISSED_LIMIT, receiver ? 32'd4 : 32'h0, receiver ? 32'h0000_000F : 32'h0, 1'b0});
    regs.push_back('{REG_TAIL_INTERVAL, source ? 32'd50 : 32'h0, source ? 32'h0000_0FFF : 32'h0, 1'b0});
    regs.push_back('{REG_PACE_RATE, source ? 32'h0CDD : 32'h0, source ? 32'h0000_FFFF : 32'h0, 1'b0});
    regs.push_back('{REG_PARK_LIMIT, source ? 32'd2 : 32'h0, source ? 32'h0000_0007 : 32'h0, 1'b0});
    regs.push_back('{REG_GROUP_ENABLE, 32'h0, 32'h0000_FFFF, 1'b0});
    regs.push_back('{REG_GROUP_JOIN, 32'h0, receiver ? 32'h0000_FFFF : 32'h0, 1'b0});
    regs.push_back('{REG_GROUP_DISABLE_DONE, 32'h0000_FFFF, 32'h0, 1'b1});
    regs.push_back('{REG_GROUP_ERROR, 32'h0, 32'h0, 1'b1});
  endfunction

  // Bits of a group register that a build holds
  function automatic logic [31:0] group_bits(input int unsigned build, input logic [15:0] offset);
    bit receiver;
    receiver = build == BUILD_RECEIVER;
    case (offset)
      G_GROUP_IP: return 32'hFFFF_FFFF;
      G_PARENT_IP, G_PARENT_MAC_LO: return receiver ? 32'hFFFF_FFFF : 32'h0;
      G_PARENT_MAC_HI: return receiver ? 32'h0000_FFFF : 32'h0;
      G_TREE: return receiver ? 32'h00FF_0F07 : 32'h0F00_0F07;
      G_RING_BASE_LO: return 32'hFFFF_F000;
      G_RING_BASE_HI, G_RECORD_BASE_HI: return 32'h0000_FFFF;
      G_RING_LOG2: return 32'h0000_001F;
      G_RECORD_BASE_LO: return 32'hFFFF_FFF0;
      G_SEG_LEN: return receiver ? 32'h0 : 32'h0000_1FFF;
      G_START_PSN, G_DOORBELL, G_STATUS_A, G_STATUS_B, G_STATUS_C: return 32'h00FF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  // ERRORS
  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // PSN ARITHMETIC
  function automatic int unsigned psn_offset(input psn_t from, input psn_t to);
    psn_t diff;
    diff = to - from;
    return 32'(diff);
  endfunction

  function automatic psn_t psn_add(input psn_t psn, input int unsigned count);
    return psn + psn_t'(count);
  endfunction

  // ADDRESSES
  function automatic mac_t node_mac(input int unsigned node);
    return {40'h02_00_00_00_01, 8'(node + 1)};
  endfunction

  function automatic ip_t node_ip(input int unsigned node);
    return {8'd10, 8'd0, 8'd0, 8'(node + 1)};
  endfunction

  function automatic ip_t virtual_child_ip(input int unsigned child);
    return {8'd10, 8'd0, 8'd1, 8'(child + 1)};
  endfunction

  function automatic ip_t group_ip(input int unsigned group);
    return {8'd239, 8'd1, 8'(group), 8'(100 + group)};
  endfunction

  function automatic addr_t ring_base(input int unsigned group);
    return 48'h1000_0000_0000 + addr_t'(group) * 48'h0010_0000_0000;
  endfunction

  function automatic addr_t record_base(input int unsigned group);
    return 48'h2000_0000_0000 + addr_t'(group) * 48'h0000_0100_0000 + 48'h30;
  endfunction

  // PAYLOAD GENERATOR
  function automatic logic [31:0] mix32(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // One 16-byte beat of the segment with this salt, group and PSN
  function automatic logic [127:0] payload_beat(input logic [31:0] salt, input int unsigned group,
                                                input psn_t psn, input int unsigned beat);
    logic [31:0] key;
    logic [127:0] value;
    key = mix32(salt ^ {4'(group), 4'h0, psn}) + 32'(beat * 4);
    for (int word = 0; word < 4; word++) value[32*word+:32] = mix32(key + 32'(word));
    return value;
  endfunction

  // Filler for host memory that was never written, so stale reads show up
  function automatic logic [127:0] unwritten_beat(input addr_t addr);
    logic [31:0] key;
    logic [127:0] value;
    key = mix32(32'(addr >> 4) ^ 32'hDEAD_0000 ^ 32'(addr >> 36));
    for (int word = 0; word < 4; word++) value[32*word+:32] = mix32(key ^ 32'(word + 77));
    return value;
  endfunction

  `include "sal_tb_random.svh"
  `include "sal_tb_frame.svh"
  `include "sal_tb_memory.svh"
  `include "sal_tb_pcap.svh"
  `include "sal_tb_model.svh"
  `include "sal_tb_network.svh"
  `include "sal_tb_stats.svh"

  // SINGLETONS
  sal_tb_model model;
  sal_tb_network network;
  sal_tb_memory memory[NODES_MAX];
  sal_tb_pcap pcap;

  // PORT SETTINGS
  int unsigned mac_ready_percent[NODES_MAX];  // transmit backpressure from the MAC

  /* verilator lint_on UNDRIVEN */

endpackage
