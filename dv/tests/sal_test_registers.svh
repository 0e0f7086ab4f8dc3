// Every register and statistics counter of both builds, reached through the C register header.
localparam int unsigned REGISTERS_LENGTH = 256;
localparam int unsigned REGISTERS_ROOT = 1;
localparam int unsigned REGISTERS_LEAF = 2;
localparam int unsigned REGISTERS_SILENT = 3;
localparam int unsigned REGISTERS_INTERVAL_US = 30;
localparam int unsigned REGISTERS_MISSED = 2;
localparam int unsigned REGISTERS_LOSS_PPM = 5000;
localparam int unsigned REGISTERS_QUIET_US = 120;
localparam int unsigned REGISTERS_STATS_MAX = 64;

// Access kinds as the DPI file numbers them
localparam int REGISTERS_RO = 0;
localparam int REGISTERS_RW = 1;
localparam int REGISTERS_W1C = 2;
localparam int REGISTERS_WO = 3;

// HEADER FUNCTIONS
import "DPI-C" function int sal_header_register_count();
import "DPI-C" function string sal_header_register_name(input int index);
import "DPI-C" function int sal_header_register_find(input string name);
import "DPI-C" function int sal_header_register_in_group(input int index);
import "DPI-C" function int sal_header_register_access(input int index);
import "DPI-C" function int unsigned sal_header_register_address(input int index, input int group);
import "DPI-C" function int unsigned sal_header_register_mask(input int index);
import "DPI-C" function int unsigned sal_header_register_kept(input int index, input int build);
import "DPI-C" function int unsigned sal_header_register_reset(input int index, input int build);
import "DPI-C" function int unsigned sal_header_register_written(input int index, input int build,
                                                               input int unsigned old_value,
                                                               input int unsigned data,
                                                               input int unsigned strobe);
import "DPI-C" function int sal_header_field_count();
import "DPI-C" function string sal_header_field_name(input int index);
import "DPI-C" function int sal_header_field_register(input int index);
import "DPI-C" function int unsigned sal_header_field_mask(input int index);
import "DPI-C" function int sal_header_field_shift(input int index);
import "DPI-C" function int sal_header_field_in_build(input int index, input int build);
import "DPI-C" function int unsigned sal_header_field_value(input int index, input int unsigned value);
import "DPI-C" function int sal_header_constant_known(input string name);
import "DPI-C" function int unsigned sal_header_constant(input string name);
import "DPI-C" function int sal_header_stat_names();
import "DPI-C" function string sal_header_stat_name(input int position);
import "DPI-C" function int sal_header_stat_index(input string name);
import "DPI-C" function int unsigned sal_header_stat_address(input int index);
import "DPI-C" function int unsigned sal_header_child_address(input int group, input int child);
import "DPI-C" function int unsigned sal_header_group_bit(input int group);

// EXPECTED COUNTS
// A counter is checked for low <= value <= high, so an exact count has low equal to high.
int unsigned registers_low[NODES_MAX][REGISTERS_STATS_MAX];
int unsigned registers_high[NODES_MAX][REGISTERS_STATS_MAX];
string       registers_rule[NODES_MAX][REGISTERS_STATS_MAX];
int unsigned registers_injected[NODES_MAX][REGISTERS_STATS_MAX];
int unsigned registers_rx_slack[NODES_MAX][REGISTERS_STATS_MAX];  // frames that may or may not count as accepted
int unsigned registers_values[NODES_MAX][REGISTERS_STATS_MAX];
int unsigned registers_ok_before[NODES_MAX];
int unsigned registers_lost_before[NODES_MAX];
int unsigned registers_child_waits_min;
int unsigned registers_child_waits_max;

// HEADER LOOKUPS
function automatic int unsigned registers_const(input string name);
  if (sal_header_constant_known(name) == 0) begin
    fail($sformatf("the header gives no %s", name));
    $fatal(1, "TEST FAILED");
  end
  return sal_header_constant(name);
endfunction

function automatic int registers_find(input string name);
  int index;
  index = sal_header_register_find(name);
  if (index < 0) begin
    fail($sformatf("the header has no register %s", name));
    $fatal(1, "TEST FAILED");
  end
  return index;
endfunction

function automatic logic [15:0] registers_addr(input string name, input int group = 0);
  return 16'(sal_header_register_address(registers_find(name), group));
endfunction

function automatic int registers_stat(input string name);
  int index;
  index = sal_header_stat_index(name);
  if (index < 0) begin
    fail($sformatf("the header has no counter %s", name));
    $fatal(1, "TEST FAILED");
  end
  return index;
endfunction

function automatic int unsigned registers_build(input int node);
  return node == 0 ? registers_const("BUILD_SOURCE") : registers_const("BUILD_RECEIVER");
endfunction

function automatic int unsigned registers_copies(input int index);
  return sal_header_register_in_group(index) != 0 ? registers_const("GROUPS") : 1;
endfunction

function automatic string registers_label(input int index, input int group);
  if (sal_header_register_in_group(index) == 0) return sal_header_register_name(index);
  return $sformatf("group %0d %s", group, sal_header_register_name(index));
endfunction

// APB THROUGH THE ENVIRONMENT
// Registers in flops answer in the access phase, so flop_only asks for no wait state.
task automatic registers_read(input int node, input logic [15:0] addr, input bit flop_only, input string what,
                              output logic [31:0] data);
  bit error;
  apb_access(node, 1'b0, addr, 32'h0, 4'h0, data, error);
  checks++;
  if (error) fail($sformatf("node %0d read of %s at 0x%03x answered pslverr", node, what, addr));
  if (flop_only) begin
    checks++;
    if (apb_waits[node] != 0) begin
      fail($sformatf("node %0d read of %s at 0x%03x took %0d wait states", node, what, addr, apb_waits[node]));
    end
  end
endtask

task automatic registers_write(input int node, input logic [15:0] addr, input logic [31:0] data,
                               input logic [3:0] strobe, input bit flop_only, input string what);
  logic [31:0] unused;
  bit error;
  apb_access(node, 1'b1, addr, data, strobe, unused, error);
  checks++;
  if (error) fail($sformatf("node %0d write of 0x%08x to %s at 0x%03x answered pslverr", node, data, what, addr));
  if (flop_only) begin
    checks++;
    if (apb_waits[node] != 0) begin
      fail($sformatf("node %0d write to %s at 0x%03x took %0d wait states", node, what, addr, apb_waits[node]));
    end
  end
endtask

task automatic registers_expect(input int node, input logic [15:0] addr, input logic [31:0] expected,
                                input bit flop_only, input string what);
  logic [31:0] data;
  registers_read(node, addr, flop_only, what, data);
  checks++;
  if (data != expected) begin
    fail($sformatf("node %0d %s at 0x%03x reads 0x%08x, expected 0x%08x", node, what, addr, data, expected));
  end
endtask

task automatic registers_refused(input int node, input bit write, input logic [15:0] addr, input logic [31:0] data,
                                 input logic [3:0] strobe, input string what);
  logic [31:0] unused;
  bit error;
  apb_access(node, write, addr, data, write ? strobe : 4'h0, unused, error);
  checks++;
  if (!error) begin
    fail($sformatf("node %0d %s of %s at 0x%04x completes without pslverr", node, write ? "write" : "read", what,
                   addr));
  end
endtask

// HEADER AGAINST THE REGISTER TABLES
// Counter names in table order, so index n sits at 0x800 + 4n
task automatic registers_header_check();
  string spec_stats[];
  int unsigned mapped[int unsigned];
  spec_stats = '{"TX_DATA", "TX_REPAIR", "TX_NACK", "TX_ACK", "TX_CONFIRM", "TX_SYNC", "RX_DATA", "RX_REPAIR",
                 "RX_NACK", "RX_ACK", "RX_CONFIRM", "RX_SYNC", "DROP_MAC_STATUS", "DROP_RUNT", "DROP_OVERSIZE",
                 "DROP_ETHERTYPE", "DROP_IP_VERSION", "DROP_FRAGMENT", "DROP_IP_CHECKSUM", "DROP_PROTOCOL",
                 "DROP_LENGTH", "DROP_UDP_PORT", "DROP_DST_MAC", "DROP_DST_IP", "DROP_GROUP", "DROP_OPCODE",
                 "DROP_BAD_LEN", "DROP_NO_BUFFER", "DUPLICATE", "OUT_OF_WINDOW", "RING_FULL", "LOST", "NACK_SENT",
                 "NACK_FORWARDED", "NACK_ABSORBED", "CHILD_DROP", "CHILD_READMIT", "CHILD_BAD_IP", "ACK_IGNORED",
                 "REPAIR_HELD", "RELEASED_ERROR", "BEYOND_NEXT_ERROR", "UNALIGNED", "ACK_ERROR", "ACK_OLD",
                 "TAIL_PROBE", "AXI_ERROR"};

  // counters
  check(registers_const("STAT_COUNT") == spec_stats.size() && sal_header_stat_names() == spec_stats.size(),
        $sformatf("the header has %0d counters and names %0d, the specification has %0d",
                  registers_const("STAT_COUNT"), sal_header_stat_names(), spec_stats.size()));
  foreach (spec_stats[n]) begin
    check(sal_header_stat_index(spec_stats[n]) == n,
          $sformatf("the header numbers %s %0d, the specification %0d", spec_stats[n],
                    sal_header_stat_index(spec_stats[n]), n));
    check(sal_header_stat_address(n) == 32'(STATS_BASE) + 4 * n,
          $sformatf("the header puts counter %0d at 0x%03x", n, sal_header_stat_address(n)));
  end

  // register offsets against the testbench's own table
  check(registers_addr("ID") == REG_ID && registers_addr("STATUS") == REG_STATUS &&
        registers_addr("IRQ_STATUS") == REG_IRQ_STATUS && registers_addr("IRQ_ENABLE") == REG_IRQ_ENABLE &&
        registers_addr("NODE_MAC_LO") == REG_NODE_MAC_LO && registers_addr("NODE_MAC_HI") == REG_NODE_MAC_HI &&
        registers_addr("NODE_IP") == REG_NODE_IP && registers_addr("UDP_PORT") == REG_UDP_PORT &&
        registers_addr("IP_TTL") == REG_IP_TTL && registers_addr("PRESCALE") == REG_PRESCALE &&
        registers_addr("SUPP_INTERVAL") == REG_SUPP_INTERVAL && registers_addr("RETRY_DELAY") == REG_RETRY_DELAY &&
        registers_addr("HOLDOFF") == REG_HOLDOFF && registers_addr("ACK_INTERVAL") == REG_ACK_INTERVAL &&
        registers_addr("ACK_QUIET") == REG_ACK_QUIET && registers_addr("MISSED_LIMIT") == REG_MISSED_LIMIT &&
        registers_addr("TAIL_INTERVAL") == REG_TAIL_INTERVAL && registers_addr("PACE_RATE") == REG_PACE_RATE &&
        registers_addr("PARK_LIMIT") == REG_PARK_LIMIT && registers_addr("GROUP_ENABLE") == REG_GROUP_ENABLE &&
        registers_addr("GROUP_JOIN") == REG_GROUP_JOIN &&
        registers_addr("GROUP_DISABLE_DONE") == REG_GROUP_DISABLE_DONE &&
        registers_addr("GROUP_ERROR") == REG_GROUP_ERROR && registers_addr("STATS_CLEAR") == REG_STATS_CLEAR,
        "a global register offset of the header differs from the specification");
  for (int g = 0; g < GROUPS; g++) begin
    check(registers_addr("GROUP_IP", g) == group_reg(g, G_GROUP_IP) &&
          registers_addr("PARENT_IP", g) == group_reg(g, G_PARENT_IP) &&
          registers_addr("PARENT_MAC_LO", g) == group_reg(g, G_PARENT_MAC_LO) &&
          registers_addr("PARENT_MAC_HI", g) == group_reg(g, G_PARENT_MAC_HI) &&
          registers_addr("TREE", g) == group_reg(g, G_TREE) &&
          registers_addr("RING_BASE_LO", g) == group_reg(g, G_RING_BASE_LO) &&
          registers_addr("RING_BASE_HI", g) == group_reg(g, G_RING_BASE_HI) &&
          registers_addr("RING_LOG2", g) == group_reg(g, G_RING_LOG2) &&
          registers_addr("RECORD_BASE_LO", g) == group_reg(g, G_RECORD_BASE_LO) &&
          registers_addr("RECORD_BASE_HI", g) == group_reg(g, G_RECORD_BASE_HI) &&
          registers_addr("SEG_LEN", g) == group_reg(g, G_SEG_LEN) &&
          registers_addr("START_PSN", g) == group_reg(g, G_START_PSN) &&
          registers_addr("DOORBELL", g) == group_reg(g, G_DOORBELL) &&
          registers_addr("STATUS_A", g) == group_reg(g, G_STATUS_A) &&
          registers_addr("STATUS_B", g) == group_reg(g, G_STATUS_B) &&
          registers_addr("STATUS_C", g) == group_reg(g, G_STATUS_C),
          $sformatf("a group %0d register offset of the header differs from the specification", g));
    for (int c = 0; c < CHILDREN; c++) begin
      check(sal_header_child_address(g, c) == 32'(child_reg(g, c)),
            $sformatf("the header puts child %0d of group %0d at 0x%03x", c, g, sal_header_child_address(g, c)));
    end
  end

  // reset values and writable bits against the testbench's own table
  check(registers_const("BUILD_SOURCE") == BUILD_SOURCE && registers_const("BUILD_RECEIVER") == BUILD_RECEIVER,
        "the header numbers the builds differently from the specification");
  for (int build = int'(BUILD_SOURCE); build <= int'(BUILD_RECEIVER); build++) begin
    reg_info_t regs[$];
    global_regs(build, regs);
    foreach (regs[i]) begin
      int index;
      index = -1;
      for (int r = 0; r < sal_header_register_count(); r++) begin
        if (sal_header_register_in_group(r) == 0 && sal_header_register_address(r, 0) == 32'(regs[i].addr)) index = r;
      end
      check(index >= 0, $sformatf("the header has no register at 0x%03x", regs[i].addr));
      if (index < 0) continue;
      check(sal_header_register_reset(index, build) == regs[i].reset_value,
            $sformatf("the header resets %s to 0x%08x, the specification to 0x%08x", sal_header_register_name(index),
                      sal_header_register_reset(index, build), regs[i].reset_value));
      if (!regs[i].read_only && regs[i].addr != REG_IRQ_STATUS) begin
        check(sal_header_register_kept(index, build) == regs[i].mask,
              $sformatf("the header gives %s the bits 0x%08x in build %0d, the specification 0x%08x",
                        sal_header_register_name(index), sal_header_register_kept(index, build), build,
                        regs[i].mask));
      end
    end
  end
  for (int r = 0; r < sal_header_register_count(); r++) begin
    logic [15:0] offset;
    if (sal_header_register_in_group(r) == 0) continue;
    offset = 16'(sal_header_register_address(r, 0)) - GROUP_BASE;
    check(sal_header_register_reset(r, int'(BUILD_SOURCE)) == (offset == G_RING_LOG2 ? RING_LOG2_RESET : 32'h0),
          $sformatf("the header resets %s to 0x%08x", sal_header_register_name(r),
                    sal_header_register_reset(r, int'(BUILD_SOURCE))));
    for (int build = int'(BUILD_SOURCE); build <= int'(BUILD_RECEIVER); build++) begin
      check(sal_header_register_kept(r, build) == group_bits(build, offset),
            $sformatf("the header gives %s the bits 0x%08x in build %0d, the specification 0x%08x",
                      sal_header_register_name(r), sal_header_register_kept(r, build), build,
                      group_bits(build, offset)));
    end
  end

  // every field is one run of bits that starts at its shift and lies in its register
  for (int f = 0; f < sal_header_field_count(); f++) begin
    logic [31:0] mask;
    int shift;
    int reg_index;
    mask = sal_header_field_mask(f);
    shift = sal_header_field_shift(f);
    reg_index = sal_header_field_register(f);
    check(mask != 0 && shift >= 0 && shift < 32 && mask[shift] && ((mask >> shift) & ((mask >> shift) + 1)) == 0 &&
          sal_header_field_value(f, '1) == mask,
          $sformatf("field %s has mask 0x%08x and shift %0d", sal_header_field_name(f), mask, shift));
    if (sal_header_register_access(reg_index) != REGISTERS_WO && reg_index != registers_find("ID") &&
        reg_index != registers_find("STATUS")) begin
      check((mask & ~sal_header_register_mask(reg_index)) == 0,
            $sformatf("field %s lies outside register %s", sal_header_field_name(f),
                      sal_header_register_name(reg_index)));
    end
  end

  // no two header entries share an address
  for (int r = 0; r < sal_header_register_count(); r++) begin
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      int unsigned addr;
      addr = sal_header_register_address(r, g);
      check(!mapped.exists(addr), $sformatf("the header puts %s on an address already taken", registers_label(r, g)));
      mapped[addr] = 1;
    end
  end
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) begin
    check(!mapped.exists(sal_header_stat_address(s)), $sformatf("counter %0d shares an address", s));
    mapped[sal_header_stat_address(s)] = 1;
  end
endtask

// Word addresses that the header decodes in a build
function automatic void registers_map(input int node, ref bit mapped[int unsigned]);
  mapped.delete();
  for (int r = 0; r < sal_header_register_count(); r++) begin
    for (int g = 0; g < int'(registers_copies(r)); g++) mapped[sal_header_register_address(r, g)] = 1'b1;
  end
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) mapped[sal_header_stat_address(s)] = 1'b1;
  if (node != 0) begin
    for (int g = 0; g < int'(registers_const("GROUPS")); g++) begin
      for (int c = 0; c < int'(registers_const("CHILDREN")); c++) mapped[sal_header_child_address(g, c)] = 1'b1;
    end
  end
endfunction

// RESET VALUES
// STATS_CLEAR is write-only and has no reset value to read. Once a group has been
// enabled and disabled, its STATUS_A to STATUS_C are left out with skip_status.
// Their value after a group disable is not defined beyond "its state is cleared",
// and a receiver's STATUS_B then reads START_PSN - 1.
task automatic registers_reset_values(input int node, input string when, input bit skip_status = 1'b0);
  int unsigned build;
  build = registers_build(node);
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) == REGISTERS_WO) continue;
    if (skip_status && sal_header_register_in_group(r) != 0 && sal_header_register_access(r) == REGISTERS_RO) continue;
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      registers_expect(node, 16'(sal_header_register_address(r, g)), sal_header_register_reset(r, int'(build)), 1'b1,
                       $sformatf("%s %s", registers_label(r, g), when));
    end
  end
  registers_counters_zero(node, when);
  if (node != 0) begin
    for (int g = 0; g < int'(registers_const("GROUPS")); g++) begin
      for (int c = 0; c < int'(registers_const("CHILDREN")); c++) begin
        registers_expect(node, 16'(sal_header_child_address(g, c)), registers_const("CHILD_ADDR_RESET"), 1'b0,
                         $sformatf("group %0d child %0d address %s", g, c, when));
        registers_note_child_waits();
      end
    end
  end
endtask

task automatic registers_counters_zero(input int node, input string when);
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) begin
    registers_expect(node, 16'(sal_header_stat_address(s)), registers_const("STAT_RESET"), 1'b1,
                     $sformatf("counter %s %s", sal_header_stat_name(s), when));
  end
endtask

function automatic void registers_note_child_waits();
  int unsigned waits;
  waits = apb_waits[1];
  if (waits < registers_child_waits_min) registers_child_waits_min = waits;
  if (waits > registers_child_waits_max) registers_child_waits_max = waits;
endfunction

// READ-ONLY REGISTERS
task automatic registers_read_only(input int node);
  int unsigned build;
  build = registers_build(node);
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) != REGISTERS_RO) continue;
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      logic [15:0] addr;
      addr = 16'(sal_header_register_address(r, g));
      registers_refused(node, 1'b1, addr, '1, 4'hF, registers_label(r, g));
      registers_refused(node, 1'b1, addr, '0, 4'hF, registers_label(r, g));
      registers_expect(node, addr, sal_header_register_reset(r, int'(build)), 1'b1,
                       $sformatf("%s after a refused write", registers_label(r, g)));
    end
  end
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) begin
    registers_refused(node, 1'b1, 16'(sal_header_stat_address(s)), '1, 4'hF,
                      $sformatf("counter %s", sal_header_stat_name(s)));
  end
  registers_counters_zero(node, "after refused writes");

  // W1C with nothing pending, and STATS_CLEAR without its bit
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) != REGISTERS_W1C) continue;
    registers_write(node, 16'(sal_header_register_address(r, 0)), '1, 4'hF, 1'b1, sal_header_register_name(r));
    registers_expect(node, 16'(sal_header_register_address(r, 0)), sal_header_register_reset(r, int'(build)), 1'b1,
                     $sformatf("%s after ones written with no cause", sal_header_register_name(r)));
  end
  registers_write(node, registers_addr("STATS_CLEAR"), ~registers_const("STATS_CLEAR_ALL"), 4'hF, 1'b1,
                  "STATS_CLEAR");
endtask

// WRITABLE FIELDS
// Each field alone takes ones, both alternating patterns and zeros over the reset
// value of its register, in every group. A field of the other build reads 0 after
// each of them.
task automatic registers_fields(input int node);
  int unsigned build;
  int unsigned other_fields;
  int unsigned other_reads;
  logic [31:0] patterns[4];
  build = registers_build(node);
  other_fields = 0;
  other_reads = 0;
  patterns = '{32'hFFFF_FFFF, 32'h5555_5555, 32'hAAAA_AAAA, 32'h0};
  for (int f = 0; f < sal_header_field_count(); f++) begin
    int reg_index;
    bit other;
    reg_index = sal_header_field_register(f);
    if (sal_header_register_access(reg_index) != REGISTERS_RW) continue;
    other = sal_header_field_in_build(f, int'(build)) == 0;
    if (other) other_fields++;
    for (int g = 0; g < int'(registers_copies(reg_index)); g++) begin
      logic [15:0] addr;
      logic [31:0] reset_value;
      logic [31:0] data;
      logic [31:0] value;
      logic [31:0] expected;
      string what;
      addr = 16'(sal_header_register_address(reg_index, g));
      reset_value = sal_header_register_reset(reg_index, int'(build));
      what = $sformatf("%s field %s", registers_label(reg_index, g), sal_header_field_name(f));
      foreach (patterns[p]) begin
        data = (reset_value & ~sal_header_field_mask(f)) |
               sal_header_field_value(f, patterns[p] >> sal_header_field_shift(f));
        expected = sal_header_register_written(reg_index, int'(build), reset_value, data, 32'hF);
        registers_write(node, addr, data, 4'hF, 1'b1, what);
        registers_read(node, addr, 1'b1, what, value);
        check(value == expected, $sformatf("node %0d %s at 0x%03x reads 0x%08x, expected 0x%08x", node, what, addr,
                                           value, expected));
        if (other) begin
          check((value & sal_header_field_mask(f)) == 0,
                $sformatf("node %0d %s of the other build reads 0x%08x after 0x%08x was written", node, what, value,
                          data));
          other_reads++;
        end
      end
      registers_write(node, addr, reset_value, 4'hF, 1'b1, what);
      registers_expect(node, addr, reset_value, 1'b1, $sformatf("%s restored", what));
    end
  end
  $display("registers: node %0d read %0d fields of the other build as 0 in %0d reads after writes", node,
           other_fields, other_reads);
  check(other_fields != 0, $sformatf("node %0d has no field of the other build in the header", node));
  registers_settle_groups(node);
endtask

// Reserved bits and byte strobes
task automatic registers_strobes(input int node);
  int unsigned build;
  build = registers_build(node);
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) != REGISTERS_RW) continue;
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      logic [15:0] addr;
      logic [31:0] reset_value;
      string what;
      addr = 16'(sal_header_register_address(r, g));
      reset_value = sal_header_register_reset(r, int'(build));
      what = registers_label(r, g);
      registers_write(node, addr, '1, 4'hF, 1'b1, what);
      registers_expect(node, addr, sal_header_register_written(r, int'(build), reset_value, '1, 32'hF), 1'b1,
                       $sformatf("%s with every bit written", what));
      for (int lane = 0; lane < 4; lane++) begin
        logic [31:0] data;
        logic [3:0] strobe;
        strobe = 4'(1 << lane);
        data = sal_header_register_mask(r);
        registers_write(node, addr, reset_value, 4'hF, 1'b1, what);
        registers_write(node, addr, data, strobe, 1'b1, what);
        registers_expect(node, addr, sal_header_register_written(r, int'(build), reset_value, data, 32'(strobe)), 1'b1,
                         $sformatf("%s with pstrb 0x%0x", what, strobe));
      end
      registers_write(node, addr, reset_value, 4'hF, 1'b1, what);
      registers_write(node, addr, '1, 4'h0, 1'b1, what);
      registers_expect(node, addr, reset_value, 1'b1, $sformatf("%s after a write with pstrb 0", what));
    end
  end
  registers_settle_groups(node);
endtask

// Disabled groups drain
task automatic registers_settle_groups(input int node);
  logic [31:0] done;
  int unsigned polls;
  polls = 0;
  do begin
    registers_read(node, registers_addr("GROUP_DISABLE_DONE"), 1'b1, "GROUP_DISABLE_DONE", done);
    polls++;
  end while (done != sal_header_register_reset(registers_find("GROUP_DISABLE_DONE"), int'(registers_build(node))) &&
             polls < 200);
  check(polls < 200, $sformatf("node %0d GROUP_DISABLE_DONE reads 0x%08x after its groups were disabled", node,
                               done));
endtask

// DISTINCT VALUES IN EVERY REGISTER
// Catches two addresses that decode to one register.
function automatic logic [31:0] registers_pattern(input int node, input int index, input int group);
  return mix32(32'h5EED_0000 ^ (32'(node) << 16) ^ (32'(index) << 8) ^ 32'(group));
endfunction

task automatic registers_distinct(input int node);
  int unsigned build;
  logic [31:0] held[int unsigned];
  int enable_index;
  build = registers_build(node);
  enable_index = registers_find("GROUP_ENABLE");
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) != REGISTERS_RW || r == enable_index) continue;
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      logic [31:0] data;
      data = registers_pattern(node, r, g);
      registers_write(node, 16'(sal_header_register_address(r, g)), data, 4'hF, 1'b1, registers_label(r, g));
      held[sal_header_register_address(r, g)] =
          sal_header_register_written(r, int'(build), sal_header_register_reset(r, int'(build)), data, 32'hF);
    end
  end
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) == REGISTERS_WO) continue;
    if (sal_header_register_in_group(r) != 0 && sal_header_register_access(r) == REGISTERS_RO) continue;
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      int unsigned addr;
      addr = sal_header_register_address(r, g);
      registers_expect(node, 16'(addr), held.exists(addr) ? held[addr] : sal_header_register_reset(r, int'(build)),
                       1'b1, $sformatf("%s among distinct values", registers_label(r, g)));
    end
  end
  registers_counters_zero(node, "among distinct values");
  for (int r = 0; r < sal_header_register_count(); r++) begin
    if (sal_header_register_access(r) != REGISTERS_RW || r == enable_index) continue;
    for (int g = 0; g < int'(registers_copies(r)); g++) begin
      registers_write(node, 16'(sal_header_register_address(r, g)), sal_header_register_reset(r, int'(build)), 4'hF,
                      1'b1, registers_label(r, g));
    end
  end
endtask

// CHILD ADDRESSES
// They sit in RAM, so pready may come late. A write with pstrb other than 0xF is refused.
task automatic registers_children(input int node);
  int unsigned groups;
  int unsigned children;
  groups = registers_const("GROUPS");
  children = registers_const("CHILDREN");
  for (int g = 0; g < int'(groups); g++) begin
    for (int c = 0; c < int'(children); c++) begin
      registers_write(node, 16'(sal_header_child_address(g, c)), registers_pattern(node, 100 + c, g), 4'hF, 1'b0,
                      $sformatf("group %0d child %0d address", g, c));
      registers_note_child_waits();
    end
  end
  for (int g = 0; g < int'(groups); g++) begin
    for (int c = 0; c < int'(children); c++) begin
      registers_expect(node, 16'(sal_header_child_address(g, c)), registers_pattern(node, 100 + c, g), 1'b0,
                       $sformatf("group %0d child %0d address", g, c));
      registers_note_child_waits();
    end
  end
  for (int s = 0; s < 16; s++) begin
    logic [3:0] strobe;
    strobe = 4'(s);
    if (strobe == 4'hF) continue;
    registers_refused(node, 1'b1, 16'(sal_header_child_address(s % int'(groups), s % int'(children))), '1, strobe,
                      $sformatf("child address with pstrb 0x%0x", strobe));
    registers_expect(node, 16'(sal_header_child_address(s % int'(groups), s % int'(children))),
                     registers_pattern(node, 100 + s % int'(children), s % int'(groups)), 1'b0,
                     $sformatf("child address after a refused write with pstrb 0x%0x", strobe));
  end
  for (int g = 0; g < int'(groups); g++) begin
    for (int c = 0; c < int'(children); c++) begin
      registers_write(node, 16'(sal_header_child_address(g, c)), registers_const("CHILD_ADDR_RESET"), 4'hF, 1'b0,
                      $sformatf("group %0d child %0d address", g, c));
    end
  end
endtask

// UNMAPPED AND UNALIGNED ADDRESSES
// Every word of the 16-bit APB space that the header does not decode in the build.
task automatic registers_unmapped(input int node);
  bit mapped[int unsigned];
  int unsigned refused;
  registers_map(node, mapped);
  refused = 0;
  for (int unsigned addr = 0; addr < 32'h1_0000; addr += 4) begin
    if (mapped.exists(addr)) continue;
    registers_refused(node, 1'b0, 16'(addr), '0, 4'h0, "an unmapped address");
    registers_refused(node, 1'b1, 16'(addr), '1, 4'hF, "an unmapped address");
    refused++;
  end
  foreach (mapped[addr]) begin
    if (addr % 64 != 0 && addr >= 32'(GROUP_BASE)) continue;
    for (int low = 1; low < 4; low++) begin
      registers_refused(node, 1'b0, 16'(addr + low), '0, 4'h0, "an unaligned address");
      registers_refused(node, 1'b1, 16'(addr + low), '1, 4'hF, "an unaligned address");
    end
  end
  $display("registers: node %0d refused every access to its %0d unmapped words and to unaligned addresses", node,
           refused);
endtask

// COUNTER CLEAR AND RESET
task automatic registers_counter_clear(input int node);
  int drop;
  sal_tb_frame frame;
  drop = registers_stat("DROP_ETHERTYPE");
  frame = registers_unicast(node, node == 0 ? OPC_ACK : OPC_SYNC, 0, 0);
  frame.put(12, 2, 64'h86DD);
  frame.corrupt = 1'b1;
  network.inject(node, frame, 0);
  wait_cycles(400);
  registers_expect(node, 16'(sal_header_stat_address(drop)), 32'd1, 1'b1, "DROP_ETHERTYPE after one frame");
  registers_write(node, registers_addr("STATS_CLEAR"), ~registers_const("STATS_CLEAR_ALL"), 4'hF, 1'b1,
                  "STATS_CLEAR");
  registers_expect(node, 16'(sal_header_stat_address(drop)), 32'd1, 1'b1,
                   "DROP_ETHERTYPE after STATS_CLEAR without its bit");
  registers_write(node, registers_addr("STATS_CLEAR"), registers_const("STATS_CLEAR_ALL"), 4'hF, 1'b1,
                  "STATS_CLEAR");
  registers_counters_zero(node, "after STATS_CLEAR");
  network.inject(node, frame, 0);
  wait_cycles(400);
  registers_expect(node, 16'(sal_header_stat_address(drop)), 32'd1, 1'b1, "DROP_ETHERTYPE before reset");
endtask

// FRAMES BUILT BY THE TEST
// A unicast frame to the node from its peer: node 1 for the source, the source otherwise
function automatic sal_tb_frame registers_unicast(input int node, input int unsigned opcode, input int unsigned group,
                                                  input int unsigned payload_bytes, input psn_t psn = '0,
                                                  input bitmap_t bitmap = '0);
  byte unsigned payload[$];
  int peer;
  peer = node == 0 ? REGISTERS_ROOT : 0;
  for (int unsigned i = 0; i < payload_bytes; i++) payload.push_back(8'(i));
  return sal_tb_frame::build(node_mac(peer), node_mac(node), node_ip(peer), node_ip(node), UDP_PORT_DEFAULT, 8'd64,
                             opcode, 0, group, peer == 0 ? 0 : child_of[peer], peer == 0 ? 0 : level_of[peer], psn,
                             bitmap, payload);
endfunction

function automatic void registers_count(input int node, input string counter);
  int index;
  index = registers_stat(counter);
  registers_injected[node][index]++;
endfunction

// Frames later dropped as UNALIGNED or CHILD_BAD_IP may or may not count as accepted.
function automatic void registers_slack(input int node, input string counter);
  int index;
  index = registers_stat(counter);
  registers_rx_slack[node][index]++;
endfunction

task automatic registers_inject(input int node, input sal_tb_frame frame, input string counter);
  frame.corrupt = 1'b1;
  network.inject(node, frame, 0);
  registers_count(node, counter);
  wait_cycles(300);
endtask

// One frame per validation drop
task automatic registers_drops(input int node);
  sal_tb_frame frame;
  int unsigned base_opcode;
  base_opcode = node == 0 ? OPC_ACK : OPC_SYNC;

  frame = registers_unicast(node, base_opcode, 0, 0, psn_t'(1));
  frame.bad_status = 1'b1;
  registers_inject(node, frame, "DROP_MAC_STATUS");
  if (node != 0) begin
    frame = source_frame(0, OPC_DATA, psn_add(model.start[0], 5), '0, 0);
    frame.bad_status = 1'b1;
    registers_inject(node, frame, "DROP_MAC_STATUS");
  end

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.bytes = frame.bytes[0:62];
  registers_inject(node, frame, "DROP_RUNT");

  frame = registers_unicast(node, OPC_DATA, 0, 4112);
  registers_inject(node, frame, "DROP_OVERSIZE");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(12, 2, 64'h86DD);
  registers_inject(node, frame, "DROP_ETHERTYPE");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(14, 1, 64'h46);
  frame.fix_checksum();
  registers_inject(node, frame, "DROP_IP_VERSION");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(20, 2, 64'h2000);
  frame.fix_checksum();
  registers_inject(node, frame, "DROP_FRAGMENT");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(24, 2, 64'(frame.get(24, 2) ^ 32'h0100));
  registers_inject(node, frame, "DROP_IP_CHECKSUM");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(23, 1, 64'd6);
  frame.fix_checksum();
  registers_inject(node, frame, "DROP_PROTOCOL");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(16, 2, 64'(frame.get(16, 2) + 16));
  frame.fix_checksum();
  registers_inject(node, frame, "DROP_LENGTH");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(36, 2, 64'h1235);
  registers_inject(node, frame, "DROP_UDP_PORT");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(0, 6, 64'h02_00_00_00_01_63);
  registers_inject(node, frame, "DROP_DST_MAC");

  frame = registers_unicast(node, base_opcode, 0, 0);
  frame.put(30, 4, 64'(node_ip(9)));
  frame.fix_checksum();
  registers_inject(node, frame, "DROP_DST_IP");

  frame = registers_unicast(node, base_opcode, 5, 0);
  registers_inject(node, frame, "DROP_GROUP");

  frame = registers_unicast(node, 7, 0, 0);
  registers_inject(node, frame, "DROP_OPCODE");
  if (node == 0) begin
    frame = registers_unicast(node, OPC_DATA, 0, 64);
    registers_inject(node, frame, "DROP_OPCODE");
  end

  frame = registers_unicast(node, base_opcode, 0, 16);
  registers_inject(node, frame, "DROP_BAD_LEN");
endtask

// Valid frames, which the model counts as received
task automatic registers_protocol_frame(input int node, input sal_tb_frame frame);
  network.inject(node, frame, 0);
  wait_cycles(20 * CYCLES_PER_US);
endtask

// INTERRUPTS
task automatic registers_irq_expect(input int node, input logic [31:0] expected, input string what);
  registers_expect(node, registers_addr("IRQ_STATUS"), expected, 1'b1, what);
  wait_cycles(2);
  checks++;
  if (host_irq[node] !== |(expected & registers_const("IRQ_ALL"))) begin
    fail($sformatf("node %0d sal_host_irq is %b with IRQ_STATUS 0x%08x and every cause enabled: %s", node,
                   host_irq[node], expected, what));
  end
endtask

// The cause is set, stays on a write of zeros or of the other causes, follows its
// enable bit onto sal_host_irq, and clears when written as one.
task automatic registers_irq_cause(input int node, input string cause, input logic [31:0] others);
  logic [31:0] bit_mask;
  logic [31:0] all;
  bit_mask = registers_const({"IRQ_", cause});
  all = registers_const("IRQ_ALL");
  registers_irq_expect(node, bit_mask | others, $sformatf("%s set", cause));
  registers_write(node, registers_addr("IRQ_STATUS"), '0, 4'hF, 1'b1, "IRQ_STATUS");
  registers_write(node, registers_addr("IRQ_STATUS"), all & ~bit_mask & ~others, 4'hF, 1'b1, "IRQ_STATUS");
  registers_irq_expect(node, bit_mask | others, $sformatf("%s after writes of zeros and of other causes", cause));
  registers_write(node, registers_addr("IRQ_ENABLE"), all & ~bit_mask, 4'hF, 1'b1, "IRQ_ENABLE");
  wait_cycles(2);
  check(host_irq[node] === (others != 0), $sformatf("node %0d sal_host_irq with %s masked is %b", node, cause,
                                                   host_irq[node]));
  registers_write(node, registers_addr("IRQ_ENABLE"), bit_mask, 4'hF, 1'b1, "IRQ_ENABLE");
  wait_cycles(2);
  check(host_irq[node] === 1'b1, $sformatf("node %0d sal_host_irq low with only %s enabled and set", node, cause));
  registers_write(node, registers_addr("IRQ_STATUS"), bit_mask, 4'hF, 1'b1, "IRQ_STATUS");
  wait_cycles(2);
  check(host_irq[node] === 1'b0, $sformatf("node %0d sal_host_irq high after %s was cleared", node, cause));
  registers_write(node, registers_addr("IRQ_ENABLE"), all, 4'hF, 1'b1, "IRQ_ENABLE");
  registers_irq_expect(node, others, $sformatf("%s cleared", cause));
endtask

// QUIET NETWORK
// Counters are compared only once no frame has moved for a while.
function automatic int unsigned registers_frame_total();
  int unsigned total;
  total = 0;
  for (int n = 0; n < int'(nodes); n++) begin
    for (int op = 0; op < 8; op++) total += model.sent[n][op] + model.received[n][op];
  end
  return total;
endfunction

task automatic registers_quiet(input string what);
  int unsigned total_before;
  int unsigned rounds;
  rounds = 0;
  do begin
    total_before = registers_frame_total();
    wait_cycles(REGISTERS_QUIET_US * CYCLES_PER_US);
    rounds++;
  end while ((registers_frame_total() != total_before || !network.idle()) && rounds < 100);
  check(rounds < 100, $sformatf("%s: frames still moving after %0d us", what, rounds * REGISTERS_QUIET_US));
endtask

// COUNTER BOOKKEEPING
function automatic void registers_expect_count(input int node, input string counter, input int unsigned low,
                                               input int unsigned high, input string rule);
  int s;
  s = registers_stat(counter);
  registers_low[node][s] = low;
  registers_high[node][s] = high;
  registers_rule[node][s] = rule;
endfunction

function automatic void registers_exact(input int node, input string counter, input int unsigned count,
                                        input string rule);
  registers_expect_count(node, counter, count, count, rule);
endfunction

// Expected counts of one node
function automatic void registers_expectations(input int node);
  int unsigned ok_records;
  int unsigned rx_nack;
  int unsigned rx_ack;
  string opcodes[6];
  opcodes = '{"DATA", "REPAIR", "NACK", "ACK", "CONFIRM", "SYNC"};
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) begin
    registers_low[node][s] = registers_injected[node][s];
    registers_high[node][s] = registers_injected[node][s];
    registers_rule[node][s] = registers_injected[node][s] != 0 ? "injected frames" : "never moved in this run";
  end

  // frames sent and accepted
  for (int op = 1; op <= 6; op++) begin
    int s;
    registers_exact(node, {"TX_", opcodes[op-1]}, model.sent[node][op], "model");
    s = registers_stat({"RX_", opcodes[op-1]});
    registers_expect_count(node, {"RX_", opcodes[op-1]}, model.received[node][op] - registers_rx_slack[node][s],
                           model.received[node][op],
                           registers_rx_slack[node][s] != 0 ?
                               "model, less frames later dropped as UNALIGNED or CHILD_BAD_IP" : "model");
  end
  registers_exact(node, "DROP_GROUP",
                  model.dropped_group[node] + registers_injected[node][registers_stat("DROP_GROUP")],
                  "model and injected frames");
  rx_nack = model.received[node][OPC_NACK] - registers_rx_slack[node][registers_stat("RX_NACK")];
  rx_ack = model.received[node][OPC_ACK] - registers_rx_slack[node][registers_stat("RX_ACK")];

  if (node == 0) begin
    registers_exact(node, "TAIL_PROBE", model.sent[0][OPC_SYNC], "every SYNC of the source is a tail probe");
    registers_exact(node, "ACK_OLD", model.acks_old[0], "model");
    registers_expect_count(node, "REPAIR_HELD", 0, rx_nack, "at most the aligned NACKs taken");
    return;
  end

  // receiver segments: without buffer drops every accepted segment is placed once or discarded
  ok_records = model.records_ok[node] - registers_ok_before[node];
  registers_exact(node, "LOST", model.records_lost[node] - registers_lost_before[node], "model");
  registers_exact(node, "DUPLICATE", model.received[node][OPC_DATA] + model.received[node][OPC_REPAIR] - ok_records,
                  "segments accepted less the OK records");
  registers_exact(node, "NACK_SENT", model.sent[node][OPC_NACK], "NACK frames sent");
  if (node == REGISTERS_ROOT) begin
    registers_exact(node, "CHILD_DROP", 1, "the silent leaf");
    registers_exact(node, "CHILD_READMIT", 1, "the silent leaf");
    registers_expect_count(node, "NACK_FORWARDED", 0, rx_nack, "at most the child NACKs taken");
    registers_expect_count(node, "NACK_ABSORBED", 0, 32'hFFFF_FFFF, "with NACK_SENT at least the child NACKs taken");
    registers_expect_count(node, "ACK_IGNORED", registers_injected[node][registers_stat("ACK_IGNORED")], rx_ack,
                           "at least the injected ACK, at most the child ACKs taken");
  end else begin
    registers_exact(node, "NACK_FORWARDED", 0, "a leaf has no child");
    registers_expect_count(node, "NACK_ABSORBED", 0, 32'hFFFF_FFFF, "own NACKs absorbed, no bound");
  end
endfunction

task automatic registers_compare(input int node);
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) begin
    logic [31:0] data;
    registers_read(node, 16'(sal_header_stat_address(s)), 1'b1, sal_header_stat_name(s), data);
    registers_values[node][s] = data;
  end
  for (int s = 0; s < int'(registers_const("STAT_COUNT")); s++) begin
    int unsigned value;
    value = registers_values[node][s];
    checks++;
    if (value < registers_low[node][s] || value > registers_high[node][s]) begin
      fail($sformatf("node %0d counter %s is %0d, expected %0d to %0d (%s)", node, sal_header_stat_name(s), value,
                     registers_low[node][s], registers_high[node][s], registers_rule[node][s]));
    end
    if (value != 0 || registers_low[node][s] != registers_high[node][s]) begin
      $display("registers: node %0d %s %0d, %s %0d..%0d, %s", node, sal_header_stat_name(s), value,
               registers_low[node][s] == registers_high[node][s] ? "exact" : "bound", registers_low[node][s],
               registers_high[node][s], registers_rule[node][s]);
    end
  end

  // relations between counters of one node
  if (node == REGISTERS_ROOT) begin
    int unsigned sent;
    int unsigned forwarded;
    int unsigned absorbed;
    int unsigned taken;
    sent = registers_values[node][registers_stat("NACK_SENT")];
    forwarded = registers_values[node][registers_stat("NACK_FORWARDED")];
    absorbed = registers_values[node][registers_stat("NACK_ABSORBED")];
    taken = registers_values[node][registers_stat("RX_NACK")] - registers_injected[node][registers_stat("UNALIGNED")];
    check(forwarded <= sent, $sformatf("root forwarded %0d child NACKs in %0d NACKs sent", forwarded, sent));
    check(sent + absorbed >= taken, $sformatf("root took %0d child NACKs, sent %0d and absorbed %0d", taken, sent,
                                              absorbed));
  end
endtask

// TRAFFIC
task automatic registers_traffic(output psn_t first);
  int unsigned readmits;
  logic [31:0] status;
  sal_tb_rule silence;
  sal_tb_rule late;
  longint unsigned limit;
  int unsigned span;

  // root 1 with leaves 2 and 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  for (int n = 1; n < int'(nodes); n++) begin
    registers_write(n, registers_addr("ACK_INTERVAL"), REGISTERS_INTERVAL_US, 4'hF, 1'b1, "ACK_INTERVAL");
    registers_write(n, registers_addr("MISSED_LIMIT"), REGISTERS_MISSED, 4'hF, 1'b1, "MISSED_LIMIT");
  end
  for (int n = 0; n < int'(nodes); n++) begin
    registers_write(n, registers_addr("IRQ_ENABLE"), registers_const("IRQ_ALL"), 4'hF, 1'b1, "IRQ_ENABLE");
    registers_write(n, registers_addr("STATS_CLEAR"), registers_const("STATS_CLEAR_ALL"), 4'hF, 1'b1, "STATS_CLEAR");
    registers_write(n, registers_addr("IRQ_STATUS"), registers_const("IRQ_ALL"), 4'hF, 1'b1, "IRQ_STATUS");
    for (int op = 0; op < 8; op++) begin
      model.sent[n][op] = 0;
      model.received[n][op] = 0;
    end
    model.dropped_group[n] = 0;
    registers_ok_before[n] = model.records_ok[n];
    registers_lost_before[n] = model.records_lost[n];
  end
  for (int g = 0; g < GROUPS; g++) model.acks_old[g] = 0;

  // LOSSES, DUPLICATES AND A LATE SEGMENT
  first = psn_t'(random.next32());
  void'(network.add_rule(sal_tb_rule::DROP, 0, -1, OPC_DATA, 0, longint'(psn_add(first, 20)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, REGISTERS_LEAF, OPC_DATA, 0, longint'(psn_add(first, 45)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, REGISTERS_SILENT, OPC_DATA, 0, longint'(psn_add(first, 46)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, REGISTERS_LEAF, OPC_DATA, 0, longint'(psn_add(first, 100)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DROP, 0, REGISTERS_LEAF, OPC_REPAIR, 0, longint'(psn_add(first, 100)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DUPLICATE, 0, REGISTERS_SILENT, OPC_DATA, 0, longint'(psn_add(first, 60)), 1,
                         1));
  void'(network.add_rule(sal_tb_rule::DUPLICATE, 0, REGISTERS_ROOT, OPC_DATA, 0, longint'(psn_add(first, 61)), 1, 1));
  void'(network.add_rule(sal_tb_rule::DUPLICATE, REGISTERS_LEAF, REGISTERS_ROOT, OPC_ACK, 0, -1, 2, 1));
  late = network.add_rule(sal_tb_rule::DELAY, 0, REGISTERS_LEAF, OPC_DATA, 0, longint'(psn_add(first, 70)), 1, 1);
  late.delay = 64'd1200;
  // no random loss at the leaf that falls silent, whose NACKs could not reach the source
  network.set_loss(seed ^ 64'h5EED, 1, 2, REGISTERS_LOSS_PPM);

  open_group(0, first, REGISTERS_LENGTH, 1);
  stream(0, 160);

  // SILENT LEAF
  // The root drops it after MISSED_LIMIT intervals and admits it again once it speaks.
  wait_prefix(REGISTERS_SILENT, 0, psn_add(first, 100));
  silence = network.add_rule(sal_tb_rule::DROP, REGISTERS_SILENT, -1, -1, -1, -1, 1, 0);
  model.live[REGISTERS_SILENT][0] = 1'b0;
  stream(0, 160);
  span = (REGISTERS_MISSED + 2) * REGISTERS_INTERVAL_US * CYCLES_PER_US;
  limit = cycle + 64'(span) + 64'd4000;
  do begin
    wait_cycles(4 * CYCLES_PER_US);
    registers_read(REGISTERS_ROOT, registers_addr("IRQ_STATUS"), 1'b1, "IRQ_STATUS", status);
  end while ((status & registers_const("IRQ_CHILD_DROP")) == 0 && cycle < limit);
  check((status & registers_const("IRQ_CHILD_DROP")) != 0, "the root raised no child-drop cause for the silent leaf");
  silence.active = 1'b0;
  stream(0, 200);
  limit = cycle + 64'd400_000;
  do begin
    wait_cycles(4 * CYCLES_PER_US);
    registers_read(REGISTERS_ROOT, 16'(sal_header_stat_address(registers_stat("CHILD_READMIT"))), 1'b1,
                   "CHILD_READMIT", status);
    readmits = status;
  end while (readmits == 0 && cycle < limit);
  check(readmits == 1, $sformatf("the root admitted the silent leaf %0d times", readmits));
  model.live[REGISTERS_SILENT][0] = 1'b1;

  wait_done(0, 64'd2_000_000);
  network.clear_loss();
  limit = cycle + 64'd1_500_000;
  while (network.partial_at_source[0] && cycle < limit) wait_cycles(10 * CYCLES_PER_US);
  check(!network.partial_at_source[0], "the root still reports PARTIAL after the leaf was admitted again");
  registers_quiet("after the stream");
  model.final_check(0, 0);
endtask

// PROTOCOL ERRORS
task automatic registers_protocol_errors(input psn_t first);
  psn_t next;
  psn_t acked;
  sal_tb_frame frame;
  byte unsigned empty[$];
  logic [31:0] error_bit;
  next = model.data_next[0];
  acked = model.cum_ack[0];
  error_bit = registers_const("IRQ_ERROR");
  registers_write(0, registers_addr("IRQ_STATUS"), registers_const("IRQ_ALL"), 4'hF, 1'b1, "IRQ_STATUS");
  registers_irq_expect(0, 32'h0, "source at rest after its causes were cleared");

  // ACK beyond the next PSN: ACK_ERROR and the error cause
  registers_protocol_frame(0, registers_unicast(0, OPC_ACK, 0, 0, psn_add(next, 100)));
  registers_count(0, "ACK_ERROR");
  registers_irq_cause(0, "ERROR", 32'h0);

  // NACK for a released PSN: RELEASED_ERROR, the error cause and a RELEASED CONFIRM
  registers_protocol_frame(0, registers_unicast(0, OPC_NACK, 0, 0, block_base(psn_add(first, 10)),
                                                64'h1 << (psn_add(first, 10) - block_base(psn_add(first, 10)))));
  registers_count(0, "RELEASED_ERROR");
  registers_irq_cause(0, "ERROR", 32'h0);

  // NACK beyond the next PSN, NACK with an unaligned base, and an old ACK raise no cause
  registers_protocol_frame(0, registers_unicast(0, OPC_NACK, 0, 0, block_base(next) + psn_t'(BLOCK_PSNS), 64'h1));
  registers_count(0, "BEYOND_NEXT_ERROR");
  frame = registers_unicast(0, OPC_NACK, 0, 0, block_base(acked) + psn_t'(5), 64'h1);
  registers_protocol_frame(0, frame);
  registers_count(0, "UNALIGNED");
  registers_slack(0, "RX_NACK");
  registers_protocol_frame(0, registers_unicast(0, OPC_ACK, 0, 0, acked - psn_t'(5)));
  registers_irq_expect(0, 32'h0, "source after NACKs beyond next and unaligned and an old ACK");

  // At the root: a CONFIRM with an unaligned base, an ACK from an index outside
  // CHILD_MASK, and an ACK of a real child beyond the root's own h + 1
  frame = source_frame(0, OPC_CONFIRM, block_base(acked) + psn_t'(3), 64'h1, 0);
  registers_protocol_frame(REGISTERS_ROOT, frame);
  registers_count(REGISTERS_ROOT, "UNALIGNED");
  registers_slack(REGISTERS_ROOT, "RX_CONFIRM");
  registers_protocol_frame(REGISTERS_ROOT, child_frame(REGISTERS_ROOT, 5, 0, OPC_ACK, acked, '0));
  registers_count(REGISTERS_ROOT, "CHILD_BAD_IP");
  registers_slack(REGISTERS_ROOT, "RX_ACK");
  frame = sal_tb_frame::build(node_mac(REGISTERS_LEAF), node_mac(REGISTERS_ROOT), node_ip(REGISTERS_LEAF),
                              node_ip(REGISTERS_ROOT), UDP_PORT_DEFAULT, 8'd64, OPC_ACK, 0, 0, child_of[REGISTERS_LEAF],
                              level_of[REGISTERS_LEAF], psn_add(next, 50), '0, empty);
  registers_protocol_frame(REGISTERS_ROOT, frame);
  registers_count(REGISTERS_ROOT, "ACK_IGNORED");
endtask

// AXI ERROR
// A read error stops the group at the source. AXI_ERROR counts error responses, but a
// read burst answered in error on every beat may count once or once per beat, so the
// count is checked against both ends.
task automatic registers_axi_error();
  psn_t victim;
  int unsigned index;
  addr_t slot;
  logic [31:0] value;
  logic [31:0] group_bit;
  int unsigned polls;
  group_bit = sal_header_group_bit(0);
  victim = psn_add(target[0], 5);
  index = 32'(victim) % (32'd1 << source_ring_log2[0]);
  slot = ring_base(0) + addr_t'(index) * 48'd4096;
  memory[0].add_error(slot, slot + 48'd4096, 1'b0, 1);
  registers_write(0, registers_addr("IRQ_STATUS"), registers_const("IRQ_ALL"), 4'hF, 1'b1, "IRQ_STATUS");
  stream(0, 20);
  polls = 0;
  do begin
    wait_cycles(200);
    registers_read(0, registers_addr("GROUP_ERROR"), 1'b1, "GROUP_ERROR", value);
    polls++;
  end while ((value & group_bit) == 0 && polls < 2000);
  check(value == group_bit, $sformatf("GROUP_ERROR reads 0x%08x after a read error on group 0", value));
  registers_quiet("after the read error");
  registers_read(0, 16'(sal_header_stat_address(registers_stat("AXI_ERROR"))), 1'b1, "AXI_ERROR", value);
  $display("registers: AXI_ERROR %0d after %0d read bursts answered in error", value, memory[0].reads_failed);
  check(memory[0].reads_failed >= 1 && value >= memory[0].reads_failed && value <= memory[0].reads_failed * BURST_BEATS,
        $sformatf("AXI_ERROR is %0d after %0d read bursts answered in error", value, memory[0].reads_failed));
  registers_read(0, registers_addr("IRQ_STATUS"), 1'b1, "IRQ_STATUS", value);
  check((value & registers_const("IRQ_ERROR")) != 0, $sformatf("IRQ_STATUS reads 0x%08x after the read error", value));
  registers_write(0, registers_addr("IRQ_STATUS"), registers_const("IRQ_ALL"), 4'hF, 1'b1, "IRQ_STATUS");

  // GROUP_ERROR holds through the disable and clears when the group is enabled
  for (int n = 1; n < int'(nodes); n++) close_receiver_group(n, 0);
  close_source_group(0);
  registers_expect(0, registers_addr("GROUP_ERROR"), group_bit, 1'b1, "GROUP_ERROR after the disable");
  producer_on = 1'b0;
  source_group(0, model.producer[0], REGISTERS_LENGTH, 1);
  registers_expect(0, registers_addr("GROUP_ERROR"), 32'h0, 1'b1, "GROUP_ERROR after the enable");
  close_source_group(0);
endtask

// TEST
task automatic test_registers();
  psn_t first;

  setup(3, 64'd4_000_000, 64'd2424);
  start();
  registers_child_waits_min = 32'hFFFF_FFFF;
  registers_child_waits_max = 0;
  for (int n = 0; n < NODES_MAX; n++) begin
    for (int s = 0; s < REGISTERS_STATS_MAX; s++) begin
      registers_injected[n][s] = 0;
      registers_rx_slack[n][s] = 0;
    end
  end
  registers_header_check();
  check(registers_const("STAT_COUNT") <= REGISTERS_STATS_MAX, "the header has more counters than the test holds");

  // REGISTER MAP OF BOTH BUILDS
  // start() wrote the node addresses, so the map is read after a second reset.
  fork
    begin
      reset_node(0, 3);
      registers_reset_values(0, "after reset");
      registers_read_only(0);
      registers_fields(0);
      registers_strobes(0);
      registers_distinct(0);
      registers_unmapped(0);
      registers_reset_values(0, "after the access checks", 1'b1);
    end
    begin
      reset_node(REGISTERS_ROOT, 3);
      registers_reset_values(REGISTERS_ROOT, "after reset");
      registers_read_only(REGISTERS_ROOT);
      registers_fields(REGISTERS_ROOT);
      registers_strobes(REGISTERS_ROOT);
      registers_distinct(REGISTERS_ROOT);
      registers_children(REGISTERS_ROOT);
      registers_unmapped(REGISTERS_ROOT);
      registers_reset_values(REGISTERS_ROOT, "after the access checks", 1'b1);
    end
  join
  $display("registers: child addresses answered with %0d to %0d wait states", registers_child_waits_min,
           registers_child_waits_max);

  // COUNTERS CLEARED BY STATS_CLEAR AND BY RESET
  plan_tree();
  for (int n = 0; n < 2; n++) begin
    registers_counter_clear(n);
    reset_node(n, 3);
    registers_reset_values(n, "after the second reset");
  end
  node_globals(0);
  node_globals(REGISTERS_ROOT);

  // TRAFFIC THROUGH A SMALL TREE
  registers_traffic(first);

  // COMPLETION AND CHILD-DROP CAUSES
  registers_irq_cause(0, "COMPLETION", 32'h0);
  registers_irq_cause(REGISTERS_ROOT, "COMPLETION", registers_const("IRQ_CHILD_DROP"));
  registers_irq_cause(REGISTERS_ROOT, "CHILD_DROP", 32'h0);
  registers_irq_cause(REGISTERS_LEAF, "COMPLETION", 32'h0);
  registers_irq_cause(REGISTERS_SILENT, "COMPLETION", 32'h0);

  // ERROR CAUSE, PROTOCOL ERRORS AND VALIDATION DROPS
  registers_protocol_errors(first);
  for (int n = 0; n < int'(nodes); n++) registers_drops(n);
  registers_quiet("after the injected frames");

  // EVERY COUNTER OF EVERY NODE
  for (int n = 0; n < int'(nodes); n++) begin
    registers_expectations(n);
    registers_compare(n);
  end

  // STATS_CLEAR clears every counter, and only with its bit set. The wrap at 2^32
  // is out of reach of a simulation and is not tested.
  for (int n = 0; n < int'(nodes); n++) begin
    registers_write(n, registers_addr("STATS_CLEAR"), ~registers_const("STATS_CLEAR_ALL"), 4'hF, 1'b1,
                    "STATS_CLEAR");
    registers_compare(n);
    registers_write(n, registers_addr("STATS_CLEAR"), registers_const("STATS_CLEAR_ALL"), 4'hF, 1'b1, "STATS_CLEAR");
    registers_counters_zero(n, "after STATS_CLEAR");
  end

  registers_axi_error();
  finish();
endtask
