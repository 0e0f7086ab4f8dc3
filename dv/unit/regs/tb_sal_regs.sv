// Unit test of the register block, driven through the C register header.
module tb_sal_regs #(
    parameter int unsigned BUILD = sal_pkg::BUILD_SOURCE,
    parameter int unsigned SEED = 1,
    parameter int unsigned TRANSFERS = 6000
) (
    input bit run  // chosen by the test top
);
  import sal_pkg::*;

  // HEADER LOOKUPS
  import "DPI-C" function int sal_reg_count();
  import "DPI-C" function int sal_reg_find(input string name);
  import "DPI-C" function string sal_reg_name(input int id);
  import "DPI-C" function int unsigned sal_reg_offset(
    input int id,
    input int group
  );
  import "DPI-C" function int unsigned sal_reg_mask(input int id);
  import "DPI-C" function int unsigned sal_reg_kept(
    input int id,
    input int build
  );
  import "DPI-C" function int unsigned sal_reg_reset(
    input int id,
    input int build
  );
  import "DPI-C" function int sal_reg_access(input int id);
  import "DPI-C" function int sal_reg_in_group(input int id);
  import "DPI-C" function int sal_field_known(input string name);
  import "DPI-C" function int unsigned sal_field_mask(input string name);
  import "DPI-C" function int sal_field_shift(input string name);
  import "DPI-C" function int sal_field_in_build(
    input string name,
    input int build
  );
  import "DPI-C" function int sal_field_count();
  import "DPI-C" function string sal_field_name(input int index);
  import "DPI-C" function string sal_field_register(input int index);
  import "DPI-C" function int sal_const_known(input string name);
  import "DPI-C" function int unsigned sal_const(input string name);
  import "DPI-C" function int unsigned sal_child_offset(
    input int group,
    input int child
  );
  import "DPI-C" function int unsigned sal_stat_offset(input int index);
  import "DPI-C" function int sal_stat_index(input string name);
  import "DPI-C" function int sal_stat_names();

  localparam int LAG = 2;  // cycles an input pulse or status may take to show in a read
  localparam int OPEN_LAG = 2;  // cycles from init_done to the first answer
  localparam int EVENT_WINDOW = 2;  // cycles after a write within which open and close pulse
  localparam int STUCK_CYCLES = 200;
  localparam int INIT_MAX = 300;
  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int ERRORS_SHOWN = 5;  // of each kind
  localparam int MAX_REGS = 64;
  localparam int CHILD_SLOTS = GROUPS * CHILDREN;
  localparam int RING_LO_W = 32 - SLOT_SHIFT;
  localparam int RECORD_LO_W = 32 - RECORD_SHIFT;
  localparam int RESET_HITS = 5;
  localparam int NEVER = -1_000_000;
  localparam logic [STATS-1:0] PRESENT = (BUILD == BUILD_SOURCE) ? SOURCE_STATS : RECEIVER_STATS;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_GLOBAL,
    KIND_GROUP,
    KIND_STAT,
    KIND_CHILD
  } kind_e;

  typedef struct {
    kind_e kind;
    int    id;     // register, counter or child slot
    int    group;
  } decode_t;

  typedef struct {
    logic [31:0] mask;
    int          shift;
  } field_t;

  // A header field with its register and whether this build holds it
  typedef struct {
    string  name;
    int     id;
    field_t field;
    bit     held;
  } build_field_t;

  typedef struct packed {
    psn_t [GROUPS-1:0] psn_a;
    psn_t [GROUPS-1:0] psn_b;
    psn_t [GROUPS-1:0] psn_c;
    logic [GROUPS-1:0] disable_done;
    logic [GROUPS-1:0] group_error;
  } status_t;

  typedef struct {
    int          due;
    logic [31:0] data;
  } response_t;

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          gap;
  } request_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic init_done = 1'b0;
  int   cycle = 0;

  always #5 if (run) clk = ~clk;

  // DUT PORTS
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic     [APB_ADDR_W-1:0] paddr = '0;
  logic     [APB_DATA_W-1:0] pwdata = '0;
  logic     [           3:0] pstrb = '0;
  logic     [APB_DATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  gcfg_t                     gcfg;
  grp_cfg_t [    GROUPS-1:0] grp_cfg;
  grp_ctl_t [    GROUPS-1:0] grp_ctl;
  logic     [    GROUPS-1:0] grp_open;
  logic     [    GROUPS-1:0] grp_close;
  status_t                   status_in;
  logic     [     STATS-1:0] stat = '0;
  logic     [IRQ_CAUSES-1:0] irq = '0;
  logic                      req_valid;
  logic                      req_write;
  logic     [          11:0] req_addr;
  logic     [APB_DATA_W-1:0] req_wdata;
  logic                      rsp_valid = 1'b0;
  logic     [APB_DATA_W-1:0] rsp_data = '0;
  logic                      host_irq;

  sal_regs #(
      .BUILD        (BUILD),
      .STATS_PRESENT(PRESENT)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_regs_psel         (psel),
      .apb_regs_penable      (penable),
      .apb_regs_pwrite       (pwrite),
      .apb_regs_paddr        (paddr),
      .apb_regs_pwdata       (pwdata),
      .apb_regs_pstrb        (pstrb),
      .regs_apb_prdata       (prdata),
      .regs_apb_pready       (pready),
      .regs_apb_pslverr      (pslverr),
      .unit_regs_init_done   (init_done),
      .regs_unit_gcfg        (gcfg),
      .regs_unit_grp_cfg     (grp_cfg),
      .regs_unit_grp_ctl     (grp_ctl),
      .regs_unit_grp_open    (grp_open),
      .regs_unit_grp_close   (grp_close),
      .unit_regs_psn_a       (status_in.psn_a),
      .unit_regs_psn_b       (status_in.psn_b),
      .unit_regs_psn_c       (status_in.psn_c),
      .unit_regs_disable_done(status_in.disable_done),
      .unit_regs_group_error (status_in.group_error),
      .unit_regs_stat        (stat),
      .unit_regs_irq         (irq),
      .regs_unit_req_valid   (req_valid),
      .regs_unit_req_write   (req_write),
      .regs_unit_req_addr    (req_addr),
      .regs_unit_req_wdata   (req_wdata),
      .unit_regs_rsp_valid   (rsp_valid),
      .unit_regs_rsp_data    (rsp_data),
      .regs_host_irq         (host_irq)
  );

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned failures[string];  // by the words of the message without numbers

  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(input string what);
    string kind;
    string word;
    bit    number;
    kind   = "";
    word   = "";
    number = 1'b0;
    for (int index = 0; index <= what.len(); index++) begin
      if (index == what.len() || what[index] == " ") begin
        if (!number && word.len() != 0) kind = kind.len() == 0 ? word : {kind, " ", word};
        word   = "";
        number = 1'b0;
      end else begin
        word = {word, string'(what[index])};
        if (what[index] >= "0" && what[index] <= "9") number = 1'b1;
      end
    end
    failed++;
    if (!failures.exists(kind)) failures[kind] = 0;
    failures[kind]++;
    if (failures[kind] <= ERRORS_SHOWN) $display("FAIL: %s (cycle %0d)", what, cycle);
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) pass();
    else fail(what);
  endfunction

  // HEADER TABLES
  int             reg_count;
  string          reg_name      [   MAX_REGS];
  logic    [31:0] reg_mask      [   MAX_REGS];
  logic    [31:0] reg_kept      [   MAX_REGS];  // bits this build holds
  logic    [31:0] reg_reset     [   MAX_REGS];
  access_e        reg_access    [   MAX_REGS];
  bit             reg_in_group  [   MAX_REGS];
  int             global_ids    [          $];
  int             group_ids     [          $];
  decode_t        address_map   [int];
  build_field_t   build_fields  [          $];
  string          stat_name     [      STATS];
  logic    [15:0] stat_addr     [      STATS];
  logic    [15:0] child_addr    [CHILD_SLOTS];
  logic    [31:0] id_value;
  logic    [31:0] irq_all;
  logic    [31:0] ring_log2_min;
  logic    [31:0] ring_log2_max;
  logic    [31:0] seg_len_max;
  logic    [31:0] child_reset;

  // Register ids
  int r_id, r_status, r_irq_status, r_irq_enable, r_node_mac_lo, r_node_mac_hi, r_node_ip;
  int r_udp_port, r_ip_ttl, r_prescale, r_supp_interval, r_retry_delay, r_holdoff;
  int r_ack_interval, r_ack_quiet, r_missed_limit, r_tail_interval, r_pace_rate, r_park_limit;
  int r_group_enable, r_group_join, r_group_disable_done, r_group_error, r_stats_clear;
  int r_group_ip, r_parent_ip, r_parent_mac_lo, r_parent_mac_hi, r_tree, r_ring_base_lo;
  int r_ring_base_hi, r_ring_log2, r_record_base_lo, r_record_base_hi, r_seg_len, r_start_psn;
  int r_doorbell, r_status_a, r_status_b, r_status_c;

  // Fields
  field_t f_init_done, f_stats_clear, f_node_mac_lo, f_node_mac_hi, f_node_ip, f_udp_port;
  field_t f_ip_ttl, f_prescale, f_supp_interval, f_retry_delay, f_holdoff, f_ack_interval;
  field_t f_ack_quiet, f_missed_limit, f_tail_interval, f_pace_rate, f_park_limit;
  field_t f_group_enable, f_group_join, f_group_ip, f_parent_ip, f_parent_mac_lo;
  field_t f_parent_mac_hi, f_child_index, f_level, f_child_mask, f_share, f_ring_base_lo;
  field_t f_ring_base_hi, f_ring_log2, f_record_base_lo, f_record_base_hi, f_seg_len;
  field_t f_start_psn, f_doorbell, f_id_build, f_id_version, f_id_magic;
  field_t f_irq[IRQ_CAUSES];

  function automatic int find_reg(input string name);
    int id;
    id = sal_reg_find(name);
    if (id < 0 || id >= reg_count) begin
      $fatal(1, "register %s is missing from the header tables", name);
    end
    return id;
  endfunction

  function automatic field_t find_field(input string name);
    field_t field;
    if (sal_field_known(name) == 0) $fatal(1, "field %s is missing from the header tables", name);
    field.mask  = sal_field_mask(name);
    field.shift = sal_field_shift(name);
    check(field.mask != 0 && field.shift >= 0 && field.shift < 32 && field.mask[field.shift],
          $sformatf("field %s has mask 0x%08h and shift %0d", name, field.mask, field.shift));
    return field;
  endfunction

  function automatic logic [31:0] find_const(input string name);
    if (sal_const_known(name) == 0) $fatal(1, "constant %s is missing from the header", name);
    return sal_const(name);
  endfunction

  function automatic logic [31:0] get(input field_t field, input logic [31:0] value);
    return (value & field.mask) >> field.shift;
  endfunction

  function automatic logic [31:0] put(input field_t field, input logic [31:0] value);
    return (value << field.shift) & field.mask;
  endfunction

  function automatic void map_address(input logic [31:0] offset, input kind_e kind, input int id,
                                      input int group);
    decode_t entry;
    if (offset > 32'h0000_FFFC || offset[1:0] != 2'b00) begin
      fail($sformatf("header offset 0x%0h is outside the APB window", offset));
      return;
    end
    if (address_map.exists(int'(offset))) begin
      fail($sformatf("header puts two registers at 0x%04h", offset));
      return;
    end
    entry.kind = kind;
    entry.id = id;
    entry.group = group;
    address_map[int'(offset)] = entry;
  endfunction

  task automatic load_header();
    stat_e stat_index;
    string name;

    reg_count = sal_reg_count();
    if (reg_count <= 0 || reg_count > MAX_REGS) $fatal(1, "header lists %0d registers", reg_count);
    for (int id = 0; id < reg_count; id++) begin
      reg_name[id] = sal_reg_name(id);
      reg_mask[id] = sal_reg_mask(id);
      reg_kept[id] = sal_reg_kept(id, int'(BUILD));
      reg_reset[id] = sal_reg_reset(id, int'(BUILD));
      reg_access[id] = access_e'(sal_reg_access(id));
      reg_in_group[id] = sal_reg_in_group(id) != 0;
      check((reg_reset[id] & ~reg_mask[id]) == 0, $sformatf(
            "reset 0x%08h of %s sets bits outside its mask", reg_reset[id], reg_name[id]));
      check((reg_kept[id] & ~reg_mask[id]) == 0, $sformatf(
            "%s keeps bits 0x%08h outside its mask", reg_name[id], reg_kept[id]));
      if (reg_in_group[id]) begin
        group_ids.push_back(id);
        for (int group = 0; group < GROUPS; group++) begin
          map_address(sal_reg_offset(id, group), KIND_GROUP, id, group);
        end
      end else begin
        global_ids.push_back(id);
        map_address(sal_reg_offset(id, 0), KIND_GLOBAL, id, 0);
      end
    end

    // Counters follow the order of the statistics table
    check(sal_stat_names() == STATS && find_const("STAT_COUNT") == STATS, $sformatf(
          "header has %0d counters, the block %0d", sal_stat_names(), STATS));
    stat_index = stat_index.first();
    for (int index = 0; index < STATS; index++) begin
      name = stat_index.name();
      name = name.substr(3, name.len() - 1);
      stat_name[index] = name;
      check(sal_stat_index(name) == index, $sformatf(
            "header numbers counter %s %0d, the table %0d", name, sal_stat_index(name), index));
      stat_addr[index] = 16'(sal_stat_offset(sal_stat_index(name)));
      map_address(sal_stat_offset(sal_stat_index(name)), KIND_STAT, index, 0);
      stat_index = stat_index.next();
    end

    check(find_const("GROUPS") == GROUPS && find_const("CHILDREN") == CHILDREN,
          "header group and child counts");
    for (int group = 0; group < GROUPS; group++) begin
      for (int child = 0; child < CHILDREN; child++) begin
        child_addr[group*CHILDREN+child] = 16'(sal_child_offset(group, child));
        if (BUILD == BUILD_RECEIVER) begin
          map_address(sal_child_offset(group, child), KIND_CHILD, group * CHILDREN + child, group);
        end
      end
    end

    r_id = find_reg("ID");
    r_status = find_reg("STATUS");
    r_irq_status = find_reg("IRQ_STATUS");
    r_irq_enable = find_reg("IRQ_ENABLE");
    r_node_mac_lo = find_reg("NODE_MAC_LO");
    r_node_mac_hi = find_reg("NODE_MAC_HI");
    r_node_ip = find_reg("NODE_IP");
    r_udp_port = find_reg("UDP_PORT");
    r_ip_ttl = find_reg("IP_TTL");
    r_prescale = find_reg("PRESCALE");
    r_supp_interval = find_reg("SUPP_INTERVAL");
    r_retry_delay = find_reg("RETRY_DELAY");
    r_holdoff = find_reg("HOLDOFF");
    r_ack_interval = find_reg("ACK_INTERVAL");
    r_ack_quiet = find_reg("ACK_QUIET");
    r_missed_limit = find_reg("MISSED_LIMIT");
    r_tail_interval = find_reg("TAIL_INTERVAL");
    r_pace_rate = find_reg("PACE_RATE");
    r_park_limit = find_reg("PARK_LIMIT");
    r_group_enable = find_reg("GROUP_ENABLE");
    r_group_join = find_reg("GROUP_JOIN");
    r_group_disable_done = find_reg("GROUP_DISABLE_DONE");
    r_group_error = find_reg("GROUP_ERROR");
    r_stats_clear = find_reg("STATS_CLEAR");
    r_group_ip = find_reg("GROUP_IP");
    r_parent_ip = find_reg("PARENT_IP");
    r_parent_mac_lo = find_reg("PARENT_MAC_LO");
    r_parent_mac_hi = find_reg("PARENT_MAC_HI");
    r_tree = find_reg("TREE");
    r_ring_base_lo = find_reg("RING_BASE_LO");
    r_ring_base_hi = find_reg("RING_BASE_HI");
    r_ring_log2 = find_reg("RING_LOG2");
    r_record_base_lo = find_reg("RECORD_BASE_LO");
    r_record_base_hi = find_reg("RECORD_BASE_HI");
    r_seg_len = find_reg("SEG_LEN");
    r_start_psn = find_reg("START_PSN");
    r_doorbell = find_reg("DOORBELL");
    r_status_a = find_reg("STATUS_A");
    r_status_b = find_reg("STATUS_B");
    r_status_c = find_reg("STATUS_C");

    f_init_done = find_field("STATUS_INIT_DONE");
    f_stats_clear = find_field("STATS_CLEAR_ALL");
    f_node_mac_lo = find_field("NODE_MAC_LO");
    f_node_mac_hi = find_field("NODE_MAC_HI");
    f_node_ip = find_field("NODE_IP");
    f_udp_port = find_field("UDP_PORT");
    f_ip_ttl = find_field("IP_TTL");
    f_prescale = find_field("PRESCALE");
    f_supp_interval = find_field("SUPP_INTERVAL");
    f_retry_delay = find_field("RETRY_DELAY");
    f_holdoff = find_field("HOLDOFF");
    f_ack_interval = find_field("ACK_INTERVAL");
    f_ack_quiet = find_field("ACK_QUIET");
    f_missed_limit = find_field("MISSED_LIMIT");
    f_tail_interval = find_field("TAIL_INTERVAL");
    f_pace_rate = find_field("PACE_RATE");
    f_park_limit = find_field("PARK_LIMIT");
    f_group_enable = find_field("GROUP_ENABLE");
    f_group_join = find_field("GROUP_JOIN");
    f_group_ip = find_field("GROUP_IP");
    f_parent_ip = find_field("PARENT_IP");
    f_parent_mac_lo = find_field("PARENT_MAC_LO");
    f_parent_mac_hi = find_field("PARENT_MAC_HI");
    f_child_index = find_field("TREE_CHILD_INDEX");
    f_level = find_field("TREE_LEVEL");
    f_child_mask = find_field("TREE_CHILD_MASK");
    f_share = find_field("TREE_SHARE");
    f_ring_base_lo = find_field("RING_BASE_LO");
    f_ring_base_hi = find_field("RING_BASE_HI");
    f_ring_log2 = find_field("RING_LOG2");
    f_record_base_lo = find_field("RECORD_BASE_LO");
    f_record_base_hi = find_field("RECORD_BASE_HI");
    f_seg_len = find_field("SEG_LEN");
    f_start_psn = find_field("START_PSN");
    f_doorbell = find_field("DOORBELL");
    f_id_build = find_field("ID_BUILD");
    f_id_version = find_field("ID_VERSION");
    f_id_magic = find_field("ID_MAGIC");
    f_irq[IRQ_COMPLETION] = find_field("IRQ_COMPLETION");
    f_irq[IRQ_ERROR] = find_field("IRQ_ERROR");
    f_irq[IRQ_CHILD_DROP] = find_field("IRQ_CHILD_DROP");

    // Every field of the header with the build that holds it
    for (int index = 0; index < sal_field_count(); index++) begin
      build_field_t entry;
      entry.name  = sal_field_name(index);
      entry.id    = find_reg(sal_field_register(index));
      entry.field = find_field(entry.name);
      entry.held  = sal_field_in_build(entry.name, int'(BUILD)) != 0;
      check((entry.field.mask & ~reg_mask[entry.id]) == 0 || reg_access[entry.id] == ACCESS_RO
            || reg_access[entry.id] == ACCESS_WO, $sformatf(
            "field %s lies outside register %s", entry.name, reg_name[entry.id]));
      check(((reg_kept[entry.id] & entry.field.mask) == entry.field.mask) == entry.held, $sformatf(
            "register %s keeps 0x%08h, field %s held %b", reg_name[entry.id], reg_kept[entry.id],
            entry.name, entry.held));
      build_fields.push_back(entry);
    end

    irq_all = find_const("IRQ_ALL");
    ring_log2_min = find_const("RING_LOG2_MIN");
    ring_log2_max = find_const("RING_LOG2_MAX");
    seg_len_max = find_const("SEG_LEN_MAX");
    child_reset = find_const("CHILD_ADDR_RESET");
    id_value = reg_reset[r_id];

    // The header against the shared package
    check(find_const(BUILD == BUILD_SOURCE ? "BUILD_SOURCE" : "BUILD_RECEIVER") == BUILD,
          "header build number");
    check(get(f_id_build, id_value) == BUILD && get(f_id_version, id_value) == find_const(
          "ID_VERSION") && get(f_id_magic, id_value) == find_const("ID_MAGIC"), $sformatf(
          "header ID value 0x%08h", id_value));
    check(
        ring_log2_min == RING_LOG2_MIN && ring_log2_max == RING_LOG2_MAX
          && seg_len_max == SEG_BYTES_MAX,
        "header ring and segment limits");
    check(irq_all == (f_irq[0].mask | f_irq[1].mask | f_irq[2].mask), "header interrupt bits");
  endtask

  // MODEL
  bit in_reset = 1'b0;
  logic [31:0] last_read;  // prdata of the last read that completed
  int reads_completed = 0;
  bit init_prev = 1'b0;
  bit open_prev = 1'b0;  // the slave must answer
  int init_edge = NEVER;
  int reset_edge = 0;
  logic [31:0] m_value[MAX_REGS][GROUPS];
  logic [IRQ_CAUSES-1:0] m_irq;
  logic [IRQ_CAUSES-1:0] m_irq_unknown;
  int m_irq_guard[IRQ_CAUSES];
  longint m_stat_lo[STATS];
  longint m_stat_hi[STATS];
  int m_stat_guard = NEVER;
  logic [31:0] m_child[CHILD_SLOTS];
  int m_open_due[GROUPS][$];
  int m_close_due[GROUPS][$];
  int last_irq_write = NEVER;
  response_t responses[$];
  status_t status_hist[$];  // newest first
  logic [STATS-1:0] stat_hist[$];  // pulses of the last edges, newest first
  logic [IRQ_CAUSES-1:0] irq_hist[$];

  // Access in progress
  bit in_access = 1'b0;
  int access_start;
  decode_t access_decode;
  string access_where;
  bit access_write;
  logic [15:0] access_addr;
  logic [31:0] access_wdata;
  logic [3:0] access_strb;
  int access_reads;
  int access_writes;
  int access_answers;
  int last_answer;
  logic [31:0] child_before;
  bit stuck_reported;

  // Coverage
  int read_seen[MAX_REGS][GROUPS] = '{default: '{default: 0}};
  int stat_counted[STATS] = '{default: 0};
  int stat_reads[STATS] = '{default: 0};
  int stat_driven[STATS] = '{default: 0};
  int opens_seen[GROUPS] = '{default: 0};
  int closes_seen[GROUPS] = '{default: 0};
  int errors_seen = 0;
  int resets_seen = 0;
  int child_requests = 0;
  int child_partial = 0;
  int irq_high_checks = 0;
  int irq_low_checks = 0;
  int ring_clamps_low = 0;
  int ring_clamps_high = 0;
  int seg_clamps = 0;
  int held_over_init = 0;
  int enable_held = 0;  // GROUP_ENABLE writes that waited for the slave to open
  int after_init[5] = '{default: 0};
  int stat_clears = 0;

  // Units report every group disabled and idle after reset
  function automatic status_t status_reset();
    status_t value;
    value.psn_a = '0;
    value.psn_b = '0;
    value.psn_c = '0;
    value.disable_done = '1;
    value.group_error = '0;
    return value;
  endfunction

  function automatic void model_reset();
    for (int id = 0; id < reg_count; id++) begin
      for (int group = 0; group < GROUPS; group++) m_value[id][group] = reg_reset[id];
    end
    m_irq = '0;
    m_irq_unknown = '0;
    for (int cause = 0; cause < IRQ_CAUSES; cause++) m_irq_guard[cause] = NEVER;
    for (int index = 0; index < STATS; index++) begin
      m_stat_lo[index] = 0;
      m_stat_hi[index] = 0;
    end
    m_stat_guard = NEVER;
    for (int slot = 0; slot < CHILD_SLOTS; slot++) m_child[slot] = child_reset;
    for (int group = 0; group < GROUPS; group++) begin
      m_open_due[group].delete();
      m_close_due[group].delete();
    end
    last_irq_write = NEVER;
    responses.delete();
    status_hist.delete();
    stat_hist.delete();
    irq_hist.delete();
    in_access = 1'b0;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function automatic logic [31:0] global_field(input int id, input field_t field);
    return get(field, m_value[id][0]);
  endfunction

  function automatic logic [31:0] group_field(input int id, input int group, input field_t field);
    return get(field, m_value[id][group]);
  endfunction

  function automatic string describe(input decode_t entry, input logic [15:0] addr);
    case (entry.kind)
      KIND_GLOBAL: return $sformatf("%s (0x%03h)", reg_name[entry.id], addr);
      KIND_GROUP:
      return $sformatf("%s of group %0d (0x%03h)", reg_name[entry.id], entry.group, addr);
      KIND_STAT: return $sformatf("counter %s (0x%03h)", stat_name[entry.id], addr);
      KIND_CHILD:
      return $sformatf("child %0d of group %0d (0x%03h)", entry.id % CHILDREN, entry.group, addr);
      default: return $sformatf("unmapped 0x%04h", addr);
    endcase
  endfunction

  function automatic decode_t decode(input logic [15:0] addr);
    decode_t entry;
    if (address_map.exists(int'(addr))) return address_map[int'(addr)];
    entry.kind = KIND_UNMAPPED;
    entry.id = -1;
    entry.group = 0;
    return entry;
  endfunction

  // EXPECTED CONFIGURATION
  function automatic gcfg_t expected_gcfg();
    gcfg_t value;
    value.node_mac = {
      16'(global_field(r_node_mac_hi, f_node_mac_hi)), global_field(r_node_mac_lo, f_node_mac_lo)
    };
    value.node_ip = global_field(r_node_ip, f_node_ip);
    value.udp_port = 16'(global_field(r_udp_port, f_udp_port));
    value.ip_ttl = 8'(global_field(r_ip_ttl, f_ip_ttl));
    value.prescale = PRESCALE_W'(global_field(r_prescale, f_prescale));
    value.supp_interval_us = TIMER_W'(global_field(r_supp_interval, f_supp_interval));
    value.retry_us = TIMER_W'(global_field(r_retry_delay, f_retry_delay));
    value.holdoff_us = TIMER_W'(global_field(r_holdoff, f_holdoff));
    value.ack_interval_us = LONG_TIMER_W'(global_field(r_ack_interval, f_ack_interval));
    value.ack_quiet_us = TIMER_W'(global_field(r_ack_quiet, f_ack_quiet));
    value.missed_limit = 4'(global_field(r_missed_limit, f_missed_limit));
    value.tail_interval_us = LONG_TIMER_W'(global_field(r_tail_interval, f_tail_interval));
    value.pace_rate = PACE_W'(global_field(r_pace_rate, f_pace_rate));
    value.park_limit = 3'(global_field(r_park_limit, f_park_limit));
    return value;
  endfunction

  function automatic grp_cfg_t expected_grp_cfg(input int group);
    grp_cfg_t value;
    value.group_ip = group_field(r_group_ip, group, f_group_ip);
    value.parent_ip = group_field(r_parent_ip, group, f_parent_ip);
    value.parent_mac = {
      16'(group_field(r_parent_mac_hi, group, f_parent_mac_hi)),
      group_field(r_parent_mac_lo, group, f_parent_mac_lo)
    };
    value.child_index = CHILD_W'(group_field(r_tree, group, f_child_index));
    value.level = LEVEL_W'(group_field(r_tree, group, f_level));
    value.ring_base = {
      16'(group_field(r_ring_base_hi, group, f_ring_base_hi)),
      RING_LO_W'(group_field(r_ring_base_lo, group, f_ring_base_lo))
    };
    value.ring_log2 = RING_LOG2_W'(group_field(r_ring_log2, group, f_ring_log2));
    value.record_base = {
      16'(group_field(r_record_base_hi, group, f_record_base_hi)),
      RECORD_LO_W'(group_field(r_record_base_lo, group, f_record_base_lo))
    };
    value.seg_len = LEN_W'(group_field(r_seg_len, group, f_seg_len));
    return value;
  endfunction

  function automatic grp_ctl_t expected_grp_ctl(input int group);
    grp_ctl_t value;
    logic [31:0] enable;
    logic [31:0] join_mode;
    enable = global_field(r_group_enable, f_group_enable);
    join_mode = global_field(r_group_join, f_group_join);
    value.enable = enable[group];
    value.join_mode = join_mode[group];
    value.share = 4'(group_field(r_tree, group, f_share));
    value.child_mask = CHILDREN'(group_field(r_tree, group, f_child_mask));
    value.start_psn = PSN_W'(group_field(r_start_psn, group, f_start_psn));
    value.doorbell_psn = PSN_W'(group_field(r_doorbell, group, f_doorbell));
    return value;
  endfunction

  function automatic string differ(input string name, input logic [63:0] seen,
                                   input logic [63:0] expected);
    if (seen === expected) return "";
    return $sformatf(" %s seen 0x%0h expected 0x%0h;", name, seen, expected);
  endfunction

  function automatic string gcfg_diff(input gcfg_t seen, input gcfg_t expected);
    return {
      differ("node_mac", 64'(seen.node_mac), 64'(expected.node_mac)),
      differ("node_ip", 64'(seen.node_ip), 64'(expected.node_ip)),
      differ("udp_port", 64'(seen.udp_port), 64'(expected.udp_port)),
      differ("ip_ttl", 64'(seen.ip_ttl), 64'(expected.ip_ttl)),
      differ("prescale", 64'(seen.prescale), 64'(expected.prescale)),
      differ("supp_interval_us", 64'(seen.supp_interval_us), 64'(expected.supp_interval_us)),
      differ("retry_us", 64'(seen.retry_us), 64'(expected.retry_us)),
      differ("holdoff_us", 64'(seen.holdoff_us), 64'(expected.holdoff_us)),
      differ("ack_interval_us", 64'(seen.ack_interval_us), 64'(expected.ack_interval_us)),
      differ("ack_quiet_us", 64'(seen.ack_quiet_us), 64'(expected.ack_quiet_us)),
      differ("missed_limit", 64'(seen.missed_limit), 64'(expected.missed_limit)),
      differ("tail_interval_us", 64'(seen.tail_interval_us), 64'(expected.tail_interval_us)),
      differ("pace_rate", 64'(seen.pace_rate), 64'(expected.pace_rate)),
      differ("park_limit", 64'(seen.park_limit), 64'(expected.park_limit))
    };
  endfunction

  function automatic string grp_cfg_diff(input grp_cfg_t seen, input grp_cfg_t expected);
    return {
      differ("group_ip", 64'(seen.group_ip), 64'(expected.group_ip)),
      differ("parent_ip", 64'(seen.parent_ip), 64'(expected.parent_ip)),
      differ("parent_mac", 64'(seen.parent_mac), 64'(expected.parent_mac)),
      differ("child_index", 64'(seen.child_index), 64'(expected.child_index)),
      differ("level", 64'(seen.level), 64'(expected.level)),
      differ("ring_base", 64'(seen.ring_base), 64'(expected.ring_base)),
      differ("ring_log2", 64'(seen.ring_log2), 64'(expected.ring_log2)),
      differ("record_base", 64'(seen.record_base), 64'(expected.record_base)),
      differ("seg_len", 64'(seen.seg_len), 64'(expected.seg_len))
    };
  endfunction

  function automatic string grp_ctl_diff(input grp_ctl_t seen, input grp_ctl_t expected);
    return {
      differ("enable", 64'(seen.enable), 64'(expected.enable)),
      differ("join_mode", 64'(seen.join_mode), 64'(expected.join_mode)),
      differ("share", 64'(seen.share), 64'(expected.share)),
      differ("child_mask", 64'(seen.child_mask), 64'(expected.child_mask)),
      differ("start_psn", 64'(seen.start_psn), 64'(expected.start_psn)),
      differ("doorbell_psn", 64'(seen.doorbell_psn), 64'(expected.doorbell_psn))
    };
  endfunction

  function automatic void check_outputs();
    gcfg_t    gcfg_expected;
    grp_cfg_t cfg_expected;
    grp_ctl_t ctl_expected;
    gcfg_expected = expected_gcfg();
    if (gcfg !== gcfg_expected) begin
      fail({"regs_unit_gcfg:", gcfg_diff(gcfg, gcfg_expected)});
    end else begin
      pass();
    end
    for (int group = 0; group < GROUPS; group++) begin
      cfg_expected = expected_grp_cfg(group);
      ctl_expected = expected_grp_ctl(group);
      if (grp_cfg[group] !== cfg_expected) begin
        fail({
             $sformatf("regs_unit_grp_cfg of group %0d:", group),
             grp_cfg_diff(grp_cfg[group], cfg_expected)
             });
      end
      if (grp_ctl[group] !== ctl_expected) begin
        fail({
             $sformatf("regs_unit_grp_ctl of group %0d:", group),
             grp_ctl_diff(grp_ctl[group], ctl_expected)
             });
      end
    end
    pass();
  endfunction

  // INTERRUPTS
  function automatic logic [IRQ_CAUSES-1:0] irq_causes(input logic [31:0] value);
    logic [IRQ_CAUSES-1:0] causes;
    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      causes[cause] = (value & f_irq[cause].mask) != 0;
    end
    return causes;
  endfunction

  function automatic logic [IRQ_CAUSES-1:0] irq_recent();
    logic [IRQ_CAUSES-1:0] recent = '0;
    foreach (irq_hist[age]) recent |= irq_hist[age];
    return recent;
  endfunction

  function automatic void check_irq_output();
    logic [IRQ_CAUSES-1:0] enable;
    logic                  expected;
    if (irq_recent() != '0 || cycle - last_irq_write <= LAG) return;
    enable = irq_causes(m_value[r_irq_enable][0]);
    if ((m_irq_unknown & enable) != '0) return;
    expected = (m_irq & enable) != '0;
    if (host_irq !== expected) begin
      fail($sformatf(
           "regs_host_irq %b with IRQ_STATUS %b and IRQ_ENABLE %b", host_irq, m_irq, enable));
    end else begin
      pass();
      if (expected) irq_high_checks++;
      else if (m_irq != '0) irq_low_checks++;
    end
  endfunction

  function automatic void irq_clear(input logic [IRQ_CAUSES-1:0] causes);
    logic [IRQ_CAUSES-1:0] recent;
    recent = irq_recent();
    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      if (causes[cause]) begin
        // A cause that pulsed around the write may land on either side of it
        if (recent[cause]) begin
          m_irq_unknown[cause] = 1'b1;
        end else begin
          m_irq[cause] = 1'b0;
          m_irq_unknown[cause] = 1'b0;
        end
        m_irq_guard[cause] = cycle + 1;
      end
    end
  endfunction

  function automatic void check_irq_read(input logic [31:0] value);
    logic [IRQ_CAUSES-1:0] seen;
    logic [IRQ_CAUSES-1:0] recent;
    bit                    good;
    seen   = irq_causes(value);
    recent = irq_recent();
    good   = (value & ~reg_kept[r_irq_status]) == 0;
    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      if (!m_irq_unknown[cause] && !(m_irq[cause] && recent[cause])) begin
        good &= seen[cause] == m_irq[cause];
      end
    end
    check(good, $sformatf(
          "IRQ_STATUS reads 0x%08h, model %b (unknown %b, recent %b)",
          value,
          m_irq,
          m_irq_unknown,
          recent
          ));
    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      if (m_irq_unknown[cause] && !recent[cause]) begin
        m_irq[cause] = seen[cause];
        m_irq_unknown[cause] = 1'b0;
      end
    end
  endfunction

  // STATISTICS
  function automatic int stat_recent(input int index);
    int count = 0;
    foreach (stat_hist[age]) count += int'(stat_hist[age][index]);
    return count;
  endfunction

  function automatic void stats_clear();
    stat_clears++;
    for (int index = 0; index < STATS; index++) begin
      m_stat_lo[index] = 0;
      m_stat_hi[index] = longint'(stat_recent(index));
    end
    m_stat_guard = cycle + 1;
  endfunction

  function automatic void check_stat_read(input int index, input logic [31:0] value);
    longint low;
    longint seen;
    int     recent;
    recent = stat_recent(index);
    seen = longint'(value);
    low = m_stat_lo[index] - longint'(recent);
    if (low < 0) low = 0;
    if (seen < low || seen > m_stat_hi[index]) begin
      fail(
          $sformatf(
          "counter %s reads %0d, expected %0d to %0d", stat_name[index], seen, low, m_stat_hi[index]
          ));
      return;
    end
    pass();
    stat_reads[index]++;
    if (seen != 0) stat_counted[index]++;
    if (seen > m_stat_lo[index]) m_stat_lo[index] = seen;
    if (seen + longint'(recent) < m_stat_hi[index]) m_stat_hi[index] = seen + longint'(recent);
  endfunction

  // STATUS INPUTS
  function automatic bit status_resting();
    foreach (status_hist[age]) begin
      if (status_hist[age] !== status_reset()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit status_match(input int id, input int group, input logic [31:0] value);
    logic [31:0] candidate;
    foreach (status_hist[age]) begin
      if (id == r_status_a) candidate = 32'(status_hist[age].psn_a[group]);
      else if (id == r_status_b) candidate = 32'(status_hist[age].psn_b[group]);
      else if (id == r_status_c) candidate = 32'(status_hist[age].psn_c[group]);
      else if (id == r_group_disable_done) candidate = 32'(status_hist[age].disable_done);
      else candidate = 32'(status_hist[age].group_error);
      if (value === (candidate & reg_mask[id])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // READS AND WRITES
  function automatic void check_read(input decode_t entry, input logic [31:0] value);
    logic [31:0] expected;
    int          id;
    id = entry.id;
    case (entry.kind)
      KIND_GLOBAL, KIND_GROUP: begin
        read_seen[id][entry.group]++;
        if (id == r_irq_status) begin
          check_irq_read(value);
          return;
        end
        if (id == r_status_a || id == r_status_b || id == r_status_c
            || id == r_group_disable_done || id == r_group_error) begin
          check(status_match(id, entry.group, value), $sformatf(
                "%s reads 0x%08h, not a recent input value", access_where, value));
          if (status_resting()) begin
            check(value === reg_reset[id], $sformatf(
                  "%s reads 0x%08h with the units at reset, header reset 0x%08h",
                  access_where,
                  value,
                  reg_reset[id]
                  ));
          end
          return;
        end
        if (id == r_id) expected = id_value;
        else if (id == r_status) expected = put(f_init_done, 1);
        else if (reg_access[id] == ACCESS_WO) expected = '0;
        else expected = m_value[id][entry.group];
      end
      KIND_STAT: begin
        check_stat_read(id, value);
        return;
      end
      KIND_CHILD: begin
        check(access_reads == 1 && access_writes == 0, $sformatf(
              "read of %s made %0d read and %0d write requests",
              access_where,
              access_reads,
              access_writes
              ));
        expected = m_child[id];
      end
      default: return;
    endcase
    if (value !== expected) begin
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", access_where, value, expected));
    end else begin
      pass();
    end
  endfunction

  function automatic logic [31:0] clamp(input int id, input logic [31:0] value,
                                        input bit counted = 1'b1);
    logic [31:0] field;
    if (id == r_ring_log2) begin
      field = get(f_ring_log2, value);
      if (field < ring_log2_min) begin
        if (counted) ring_clamps_low++;
        return put(f_ring_log2, ring_log2_min);
      end
      if (field > ring_log2_max) begin
        if (counted) ring_clamps_high++;
        return put(f_ring_log2, ring_log2_max);
      end
    end
    if (id == r_seg_len) begin
      field = get(f_seg_len, value);
      if (field > seg_len_max) begin
        if (counted) seg_clamps++;
        return put(f_seg_len, seg_len_max);
      end
    end
    return value;
  endfunction

  function automatic void apply_write(input decode_t entry, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] merged;
    logic [31:0] enable_old;
    logic [31:0] enable_new;
    int          id;
    int          group;
    mask  = byte_mask(strb);
    id    = entry.id;
    group = entry.group;
    if (entry.kind != KIND_GLOBAL && entry.kind != KIND_GROUP) return;
    case (reg_access[id])
      ACCESS_RW: begin
        merged = (m_value[id][group] & ~mask) | (data & mask);
        merged = clamp(id, merged & reg_kept[id]);
        if (id == r_group_enable) begin
          enable_old = get(f_group_enable, m_value[id][group]);
          enable_new = get(f_group_enable, merged);
          for (int bit_group = 0; bit_group < GROUPS; bit_group++) begin
            if (!enable_old[bit_group] && enable_new[bit_group]) begin
              m_open_due[bit_group].push_back(cycle);
            end
            if (enable_old[bit_group] && !enable_new[bit_group]) begin
              m_close_due[bit_group].push_back(cycle);
            end
          end
        end
        if (id == r_irq_enable) last_irq_write = cycle;
        m_value[id][group] = merged;
      end
      ACCESS_W1C: begin
        irq_clear(irq_causes(data & mask & reg_mask[id]));
        last_irq_write = cycle;
      end
      ACCESS_WO: begin
        if (get(f_stats_clear, data & mask) != 0) stats_clear();
      end
      default: ;
    endcase
  endfunction

  function automatic void finish_child_write(input decode_t entry);
    logic [31:0] expected;
    expected = (child_before & ~byte_mask(access_strb)) | (access_wdata & byte_mask(access_strb));
    if (access_strb != 4'hF) child_partial++;
    check(m_child[entry.id] === expected, $sformatf(
          "%s holds 0x%08h after a write of 0x%08h with strobes %b, expected 0x%08h",
          access_where,
          m_child[entry.id],
          access_wdata,
          access_strb,
          expected
          ));
    check(access_reads <= 1 && access_writes <= 1 && (access_strb == 4'h0 || access_writes == 1),
          $sformatf(
          "write of %s made %0d read and %0d write requests",
          access_where,
          access_reads,
          access_writes
          ));
  endfunction

  function automatic void complete_access();
    bit error_expected;
    case (access_decode.kind)
      KIND_UNMAPPED: error_expected = 1'b1;
      KIND_STAT: error_expected = access_write;
      KIND_GLOBAL, KIND_GROUP:
      error_expected = access_write && reg_access[access_decode.id] == ACCESS_RO;
      // A child address is written whole or not at all
      KIND_CHILD: error_expected = access_write && access_strb != 4'hF;
      default: error_expected = 1'b0;
    endcase

    if (access_decode.kind == KIND_CHILD) begin
      check(access_answers == access_reads + access_writes, $sformatf(
            "pready on %s with %0d of %0d requests answered",
            access_where,
            access_answers,
            access_reads + access_writes
            ));
    end

    if (error_expected) errors_seen++;
    if (error_expected && access_decode.kind == KIND_CHILD) child_partial++;
    if (pslverr !== error_expected) begin
      if (access_write) fail($sformatf("pslverr %b on a write of %s", pslverr, access_where));
      else fail($sformatf("pslverr %b on a read of %s", pslverr, access_where));
      // A byte address taken as its word register is followed, so the fault is counted once
      if (access_decode.kind == KIND_UNMAPPED && access_addr[1:0] != 2'b00 && access_write
          && pslverr === 1'b0) begin
        apply_write(decode({access_addr[15:2], 2'b00}), access_wdata, access_strb);
      end
    end else begin
      pass();
    end

    if (access_start <= init_edge && access_start > reset_edge) held_over_init++;
    if (access_write && access_decode.kind == KIND_GLOBAL && access_decode.id == r_group_enable
        && access_start > reset_edge && access_start - init_edge < OPEN_LAG) begin
      enable_held++;
    end
    if (access_start - init_edge >= -1 && access_start - init_edge <= 3) begin
      after_init[access_start-init_edge+1]++;
    end

    if (!access_write) begin
      last_read = prdata;
      reads_completed++;
    end
    if (error_expected) return;
    if (!access_write) check_read(access_decode, prdata);
    else if (access_decode.kind == KIND_CHILD) finish_child_write(access_decode);
    else apply_write(access_decode, access_wdata, access_strb);
  endfunction

  // MONITOR
  function automatic void track_access();
    if (!(psel && penable)) begin
      in_access = 1'b0;
      return;
    end
    if (!in_access) begin
      in_access = 1'b1;
      access_start = cycle;
      access_addr = paddr;
      access_write = pwrite;
      access_wdata = pwdata;
      access_strb = pstrb;
      access_decode = decode(paddr);
      access_where = describe(access_decode, paddr);
      access_reads = 0;
      access_writes = 0;
      access_answers = 0;
      last_answer = NEVER;
      stuck_reported = 1'b0;
      child_before = access_decode.kind == KIND_CHILD ? m_child[access_decode.id] : '0;
    end
  endfunction

  function automatic void observe_unit();
    int slot;
    int delay;
    if (rsp_valid && in_access && access_decode.kind == KIND_CHILD) begin
      access_answers++;
      last_answer = cycle;
    end
    if (req_valid !== 1'b1) return;
    child_requests++;
    slot = int'(req_addr[6:0]);
    if (BUILD != BUILD_RECEIVER) begin
      fail("child request in the source build");
    end else if (!(in_access && access_decode.kind == KIND_CHILD)) begin
      fail($sformatf("child request for slot %0d outside a child access", slot));
    end else begin
      check(req_addr == 12'(access_decode.id), $sformatf(
            "child request address 0x%03h for %s", req_addr, access_where));
      check(access_write || !req_write, "write request during a read");
      if (req_write) access_writes++;
      else access_reads++;
    end
    if (req_write) m_child[slot] = req_wdata;
    delay = $urandom_range(0, 9) < 7 ? $urandom_range(0, 3) : $urandom_range(4, 24);
    responses.push_back('{due: cycle + delay, data: m_child[slot]});
  endfunction

  function automatic void observe_apb();
    int asked;
    if (!in_access) return;
    if (pready === 1'b1) begin
      complete_access();
      in_access = 1'b0;
      return;
    end
    if (pready !== 1'b0) begin
      fail("pready unknown in an access");
      return;
    end
    if (!open_prev) return;
    if (access_decode.kind != KIND_CHILD) begin
      if (!stuck_reported) begin
        fail($sformatf("wait state on %s", access_where));
      end
      stuck_reported = 1'b1;
    end else if (!stuck_reported) begin
      asked = access_reads + access_writes;
      if ((asked != 0 && access_answers == asked && cycle > last_answer + LAG)
          || cycle - access_start > STUCK_CYCLES) begin
        fail($sformatf("no pready on %s, %0d of %0d answered", access_where, access_answers, asked
             ));
        stuck_reported = 1'b1;
      end
    end
  endfunction

  function automatic void check_group_events();
    for (int group = 0; group < GROUPS; group++) begin
      if (grp_open[group] === 1'b1) begin
        if (m_open_due[group].size() != 0 && cycle >= m_open_due[group][0]) begin
          void'(m_open_due[group].pop_front());
          opens_seen[group]++;
          pass();
        end else begin
          fail($sformatf("open pulse of group %0d without an enabling write", group));
        end
      end
      if (m_open_due[group].size() != 0 && cycle >= m_open_due[group][0] + EVENT_WINDOW) begin
        fail($sformatf(
             "no open pulse of group %0d after the write at cycle %0d", group, m_open_due[group][0]
             ));
        void'(m_open_due[group].pop_front());
      end
      if (grp_close[group] === 1'b1) begin
        if (m_close_due[group].size() != 0 && cycle >= m_close_due[group][0]) begin
          void'(m_close_due[group].pop_front());
          closes_seen[group]++;
          pass();
        end else begin
          fail($sformatf("close pulse of group %0d without a disabling write", group));
        end
      end
      if (m_close_due[group].size() != 0 && cycle >= m_close_due[group][0] + EVENT_WINDOW) begin
        fail(
            $sformatf(
            "no close pulse of group %0d after the write at cycle %0d", group, m_close_due[group][0]
            ));
        void'(m_close_due[group].pop_front());
      end
    end
  endfunction

  function automatic void apply_pulses();
    // A counter that the build leaves out ignores its input
    for (int index = 0; index < STATS; index++) begin
      if (stat[index]) stat_driven[index]++;
      if (stat[index] && PRESENT[index]) begin
        m_stat_hi[index]++;
        if (cycle > m_stat_guard) m_stat_lo[index]++;
      end
    end
    stat_hist.push_front(stat & PRESENT);
    if (stat_hist.size() > LAG + 1) void'(stat_hist.pop_back());

    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      if (irq[cause] && (reg_kept[r_irq_status] & f_irq[cause].mask) != 0) begin
        if (cycle <= m_irq_guard[cause]) begin
          m_irq_unknown[cause] = 1'b1;
        end else begin
          m_irq[cause] = 1'b1;
          m_irq_unknown[cause] = 1'b0;
        end
      end
    end
    irq_hist.push_front(irq & irq_causes(reg_kept[r_irq_status]));
    if (irq_hist.size() > LAG + 1) void'(irq_hist.pop_back());
  endfunction

  function automatic void monitor_edge();
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "no end after %0d cycles", CYCLE_LIMIT);

    if (!rst_n) begin
      if (!in_reset) resets_seen++;
      in_reset   = 1'b1;
      reset_edge = cycle;
      model_reset();
      check(
          pready === 1'b0 && req_valid === 1'b0 && grp_open === '0 && grp_close === '0
            && host_irq === 1'b0,
          "block outputs in reset");
      check_outputs();
      init_prev = 1'b0;
      open_prev = 1'b0;
      return;
    end
    in_reset = 1'b0;
    if (!init_prev && init_done) init_edge = cycle;
    open_prev = init_prev && cycle - init_edge >= OPEN_LAG;

    status_hist.push_front(status_in);
    if (status_hist.size() > LAG + 1) void'(status_hist.pop_back());

    check_outputs();
    check_irq_output();
    if (!init_prev && pready !== 1'b0) fail("pready before the initialisation was seen");

    track_access();
    observe_unit();
    observe_apb();
    check_group_events();
    apply_pulses();
    init_prev = init_done;
  endfunction

  always @(posedge clk) monitor_edge();

  // UNIT RESPONSES
  always @(negedge clk) begin
    if (!rst_n) begin
      rsp_valid = 1'b0;
      rsp_data  = $urandom;
    end else if (responses.size() != 0 && responses[0].due <= cycle) begin
      rsp_valid = 1'b1;
      rsp_data  = responses[0].data;
      void'(responses.pop_front());
    end else begin
      rsp_valid = 1'b0;
      rsp_data  = $urandom;
    end
  end

  // INPUT DRIVERS
  bit                       stim_stat = 1'b0;
  bit                       stim_irq = 1'b0;
  bit                       stim_status = 1'b0;
  logic    [     STATS-1:0] stat_force = '0;
  logic    [IRQ_CAUSES-1:0] irq_force = '0;
  status_t                  status_target;
  status_t                  status_random;

  function automatic status_t status_change(input status_t value);
    int group;
    group = $urandom_range(0, GROUPS - 1);
    case ($urandom_range(
        0, 4
    ))
      0: value.psn_a[group] = PSN_W'($urandom);
      1: value.psn_b[group] = PSN_W'($urandom);
      2: value.psn_c[group] = PSN_W'($urandom);
      3: value.disable_done[group] = ~value.disable_done[group];
      default: value.group_error[group] = ~value.group_error[group];
    endcase
    return value;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      stat = '0;
      irq = '0;
      status_random = status_reset();
      status_in = status_target;
    end else begin
      stat = '0;
      irq  = '0;
      if (init_done) begin
        stat = stat_force;
        irq  = irq_force;
        for (int index = 0; index < STATS; index++) begin
          if (stim_stat && $urandom_range(0, 7) == 0) stat[index] = 1'b1;
        end
        for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
          if (stim_irq && $urandom_range(0, 63) == 0) irq[cause] = 1'b1;
        end
      end
      if (stim_status) begin
        if ($urandom_range(0, 3) == 0) status_random = status_change(status_random);
        status_in = status_random;
      end else begin
        status_random = status_target;
        status_in = status_target;
      end
    end
  end

  task automatic pulse_stat(input logic [STATS-1:0] pulses);
    @(posedge clk);
    stat_force = pulses;
    @(posedge clk);
    stat_force = '0;
  endtask

  task automatic pulse_irq(input logic [IRQ_CAUSES-1:0] pulses);
    @(posedge clk);
    irq_force = pulses;
    @(posedge clk);
    irq_force = '0;
  endtask

  // APB MASTER
  request_t requests              [$];
  request_t current;
  int       requests_issued = 0;
  int       requests_finished = 0;
  bit       apb_busy = 1'b0;
  bit       apb_setup = 1'b0;
  int       gap_left = -1;

  initial begin
    forever begin
      @(posedge clk);
      if (apb_busy && (!rst_n || (!apb_setup && pready === 1'b1))) begin
        apb_busy = 1'b0;
        requests_finished++;
      end
      if (!rst_n) begin
        requests_finished += requests.size();
        requests.delete();
        gap_left = -1;
      end
      @(negedge clk);
      if (!rst_n || !apb_busy) begin
        psel    = 1'b0;
        penable = 1'b0;
        pwrite  = 1'($urandom);
        paddr   = APB_ADDR_W'($urandom);
        pwdata  = $urandom;
        pstrb   = 4'($urandom);
      end
      if (rst_n && !apb_busy && requests.size() != 0) begin
        if (gap_left < 0) gap_left = requests[0].gap;
        if (gap_left == 0) begin
          current   = requests.pop_front();
          gap_left  = -1;
          apb_busy  = 1'b1;
          apb_setup = 1'b1;
          psel      = 1'b1;
          penable   = 1'b0;
          pwrite    = current.write;
          paddr     = current.addr;
          pwdata    = current.write ? current.data : $urandom;
          pstrb     = current.write ? current.strb : 4'h0;
        end else begin
          gap_left--;
        end
      end else if (apb_busy && apb_setup) begin
        apb_setup = 1'b0;
        penable   = 1'b1;
      end
    end
  end

  function automatic int random_gap();
    return $urandom_range(0, 9) < 4 ? 0 : $urandom_range(1, 3);
  endfunction

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data = '0,
                     input logic [3:0] strb = 4'hF, input int gap = -1);
    request_t request;
    int       ticket;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.gap = gap < 0 ? random_gap() : gap;
    ticket = requests_issued++;
    requests.push_back(request);
    wait (requests_finished > ticket);
  endtask

  function automatic logic [15:0] reg_addr(input int id, input int group);
    return 16'(sal_reg_offset(id, group));
  endfunction

  task automatic write_reg(input int id, input int group, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    apb(1'b1, reg_addr(id, group), data, strb);
  endtask

  task automatic read_reg(input int id, input int group);
    apb(1'b0, reg_addr(id, group));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // STIMULUS HELPERS
  function automatic logic [31:0] random_data();
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2: return '1;
      3, 4: return '0;
      5, 6: return $urandom_range(0, 40);
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [3:0] random_strb();
    return $urandom_range(0, 9) < 7 ? 4'hF : 4'($urandom);
  endfunction

  function automatic logic [15:0] random_unmapped();
    logic [15:0] addr;
    do begin
      if ($urandom_range(0, 1) == 0) addr = {4'h0, 12'($urandom)};
      else addr = 16'($urandom);
      if ($urandom_range(0, 3) != 0) addr[1:0] = 2'b00;
    end while (address_map.exists(
        int'(addr)
    ));
    return addr;
  endfunction

  task automatic read_everything();
    foreach (global_ids[index]) read_reg(global_ids[index], 0);
    for (int group = 0; group < GROUPS; group++) begin
      foreach (group_ids[index]) read_reg(group_ids[index], group);
    end
    for (int index = 0; index < STATS; index++) apb(1'b0, stat_addr[index]);
    for (int slot = 0; slot < CHILD_SLOTS; slot++) begin
      if (BUILD == BUILD_RECEIVER || slot % 37 == 0) apb(1'b0, child_addr[slot]);
    end
  endtask

  // RESET
  task automatic reset_hit();
    repeat ($urandom_range(0, 3)) @(posedge clk);
    @(posedge clk);
    if ($urandom_range(0, 1) == 0) #3;
    else #7;
    rst_n = 1'b0;
    init_done = 1'b0;
  endtask

  // An access whose setup phase comes OFFSET cycles after init_done rises.
  // At offset 0 it is a GROUP_ENABLE write, whose pulses then follow an
  // access that waits for the slave to open.
  task automatic first_access(input int offset);
    int id;
    if (offset == 0) begin
      apb(1'b1, reg_addr(r_group_enable, 0), $urandom, 4'hF, 0);
      return;
    end
    case ($urandom_range(
        0, 2
    ))
      0: apb(1'b0, reg_addr(r_status, 0), '0, 4'h0, 0);
      1: begin
        id = group_ids[$urandom_range(0, group_ids.size()-1)];
        apb(1'b1, reg_addr(id, $urandom_range(0, GROUPS - 1)), $urandom, 4'hF, 0);
      end
      default: begin
        id = global_ids[$urandom_range(0, global_ids.size()-1)];
        apb(1'b0, reg_addr(id, 0), '0, 4'h0, 0);
      end
    endcase
  endtask

  task automatic reset_recover(input int offset, input int init_delay);
    repeat ($urandom_range(1, 4)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        repeat (init_delay) @(negedge clk);
        init_done = 1'b1;
      end
      begin
        repeat (init_delay + offset - 1) @(negedge clk);
        @(posedge clk);
        first_access(offset);
      end
    join
  endtask

  // PHASES
  task automatic phase_init();
    #1 rst_n = 1'b0;
    init_done = 1'b0;
    idle(4);

    // Reset again while the initialisation runs
    @(negedge clk);
    rst_n = 1'b1;
    idle(10);
    #3 rst_n = 1'b0;
    idle(3);

    // A STATUS read waits across the initialisation
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        repeat (INIT_MAX) @(negedge clk);
        init_done = 1'b1;
      end
      read_reg(r_status, 0);
    join
  endtask

  task automatic phase_masks();
    logic [31:0] values[4];
    foreach (global_ids[index]) begin
      if (reg_access[global_ids[index]] != ACCESS_RW) continue;
      values = '{32'hFFFF_FFFF, 32'h0, $urandom, $urandom};
      foreach (values[value]) begin
        write_reg(global_ids[index], 0, values[value]);
        read_reg(global_ids[index], 0);
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      foreach (group_ids[index]) begin
        if (reg_access[group_ids[index]] != ACCESS_RW) continue;
        values = '{32'hFFFF_FFFF, 32'h0, $urandom, $urandom};
        foreach (values[value]) begin
          write_reg(group_ids[index], group, values[value]);
          read_reg(group_ids[index], group);
        end
      end
    end
  endtask

  // FIELDS OF EACH BUILD
  // Every field of the header, in every group: after reset, after all ones and
  // after a random word. A field of the other build reads 0 each time, and a
  // field of this build reads what was written, clamped where the header says.
  int build_checks[string];

  task automatic read_value(input int id, input int group, output logic [31:0] value);
    int reads_before;
    reads_before = reads_completed;
    read_reg(id, group);
    wait (reads_completed > reads_before);
    value = last_read;
  endtask

  function automatic void check_fields(input int id, input int group, input logic [31:0] value,
                                       input logic [31:0] written, input string when);
    logic [31:0] expected;
    foreach (build_fields[index]) begin
      if (build_fields[index].id != id) continue;
      expected = build_fields[index].held ? get(build_fields[index].field, written) : '0;
      check(get(build_fields[index].field, value) === expected, $sformatf(
            "field %s of %s in group %0d reads 0x%0h %s, expected 0x%0h (%s build)",
            build_fields[index].name,
            reg_name[id],
            group,
            get(build_fields[index].field, value),
            when,
            expected,
            build_fields[index].held ? "this" : "other"
            ));
      if (!build_fields[index].held) begin
        if (!build_checks.exists(build_fields[index].name)) build_checks[build_fields[index].name] = 0;
        build_checks[build_fields[index].name]++;
      end
    end
  endfunction

  task automatic phase_builds();
    logic [31:0] value;
    logic [31:0] data;
    foreach (reg_name[id]) begin
      if (id >= reg_count || reg_access[id] != ACCESS_RW) continue;
      for (int group = 0; group < (reg_in_group[id] ? GROUPS : 1); group++) begin
        read_value(id, group, value);
        check_fields(id, group, value, sal_reg_reset(id, int'(BUILD)), "after reset");
        write_reg(id, group, '1);
        read_value(id, group, value);
        check_fields(id, group, value, clamp(id, reg_mask[id], 1'b0), "after all ones");
        data = $urandom;
        write_reg(id, group, data);
        read_value(id, group, value);
        check_fields(id, group, value, clamp(id, data & reg_mask[id], 1'b0), "after a random word");
        write_reg(id, group, reg_reset[id]);
      end
    end
  endtask

  task automatic phase_clamp();
    int          group;
    logic [31:0] values[$];
    for (int round = 0; round < 2; round++) begin
      group = $urandom_range(0, GROUPS - 1);
      for (int value = 0; value < 32; value++) begin
        write_reg(r_ring_log2, group, value);
        read_reg(r_ring_log2, group);
      end
      values = '{0, 1, 4095, 4096, 4097, 'h1FFF, 'h1000, $urandom_range(4097, 'h1FFF)};
      foreach (values[index]) begin
        write_reg(r_seg_len, group, values[index]);
        read_reg(r_seg_len, group);
      end
    end
  endtask

  task automatic phase_strobes();
    int ids[$];
    int group;
    ids = '{
        r_node_mac_lo,
        r_node_ip,
        r_udp_port,
        r_ack_interval,
        r_pace_rate,
        r_group_join,
        r_group_ip,
        r_tree,
        r_ring_base_lo,
        r_record_base_lo,
        r_ring_log2,
        r_seg_len,
        r_start_psn,
        r_doorbell
    };
    foreach (ids[index]) begin
      group = reg_in_group[ids[index]] ? $urandom_range(0, GROUPS - 1) : 0;
      for (int strb = 0; strb < 16; strb++) begin
        write_reg(ids[index], group, $urandom, 4'(strb));
        read_reg(ids[index], group);
      end
    end
  endtask

  task automatic phase_read_only();
    foreach (global_ids[index]) begin
      if (reg_access[global_ids[index]] != ACCESS_RO) continue;
      write_reg(global_ids[index], 0, $urandom, random_strb());
      write_reg(global_ids[index], 0, '1);
      read_reg(global_ids[index], 0);
    end
    for (int group = 0; group < GROUPS; group++) begin
      foreach (group_ids[index]) begin
        if (reg_access[group_ids[index]] != ACCESS_RO) continue;
        write_reg(group_ids[index], group, $urandom);
        read_reg(group_ids[index], group);
      end
    end
    for (int index = 0; index < STATS; index++) begin
      apb(1'b1, stat_addr[index], $urandom);
      apb(1'b0, stat_addr[index]);
    end
  endtask

  task automatic phase_unmapped();
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      if (address_map.exists(addr)) continue;
      apb(1'b1, 16'(addr), random_data(), random_strb());
      apb(1'b0, 16'(addr));
    end
    repeat (300) begin
      apb(1'b1, random_unmapped(), random_data(), random_strb());
      apb(1'b0, random_unmapped());
    end

    // Byte addresses inside a register decode to no register
    foreach (global_ids[index]) begin
      apb(1'b1, reg_addr(global_ids[index], 0) | 16'($urandom_range(1, 3)), random_data());
      apb(1'b0, reg_addr(global_ids[index], 0) | 16'($urandom_range(1, 3)));
    end
    foreach (global_ids[index]) read_reg(global_ids[index], 0);
  endtask

  task automatic phase_irq();
    logic [31:0] all;
    all = irq_all;
    write_reg(r_irq_enable, 0, '0);
    write_reg(r_irq_status, 0, all);
    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      pulse_irq(IRQ_CAUSES'(1 << cause));
      idle(LAG + 1);
      read_reg(r_irq_status, 0);
      write_reg(r_irq_enable, 0, all & ~f_irq[cause].mask);
      idle(LAG + 2);
      write_reg(r_irq_enable, 0, f_irq[cause].mask);
      idle(LAG + 2);
      write_reg(r_irq_status, 0, all & ~f_irq[cause].mask);
      write_reg(r_irq_status, 0, f_irq[cause].mask, 4'h0);
      idle(LAG + 2);
      read_reg(r_irq_status, 0);
      write_reg(r_irq_status, 0, f_irq[cause].mask);
      idle(LAG + 2);
      read_reg(r_irq_status, 0);
      pulse_irq(IRQ_CAUSES'(1 << cause));
      idle(LAG + 2);
      write_reg(r_irq_enable, 0, '0);
      idle(LAG + 2);
      read_reg(r_irq_status, 0);
      write_reg(r_irq_enable, 0, all);
      idle(LAG + 2);
      write_reg(r_irq_status, 0, '1);
      idle(LAG + 2);
    end
    pulse_irq('1);
    idle(LAG + 2);
    for (int cause = 0; cause < IRQ_CAUSES; cause++) begin
      read_reg(r_irq_status, 0);
      write_reg(r_irq_status, 0, f_irq[cause].mask);
      idle(LAG + 2);
    end
    read_reg(r_irq_status, 0);
    write_reg(r_irq_enable, 0, '0);
  endtask

  task automatic phase_enable();
    logic [31:0] patterns[$];
    patterns = '{32'hFFFF_FFFF, 32'h0, 'hA5A5, 'hA5A5, 'h5A5A, 'hFFFF_0000, 'h0000_FFFF, '0};
    foreach (patterns[index]) begin
      write_reg(r_group_enable, 0, patterns[index]);
      idle(EVENT_WINDOW);
    end
    for (int group = 0; group < GROUPS; group++) begin
      write_reg(r_group_enable, 0, 1 << group);
      read_reg(r_group_enable, 0);
    end
    write_reg(r_group_enable, 0, '1, 4'b0001);
    write_reg(r_group_enable, 0, '1, 4'b0010);
    write_reg(r_group_enable, 0, '0, 4'b1100);
    write_reg(r_group_enable, 0, '0, 4'b0001);
    read_reg(r_group_enable, 0);
    repeat (40) begin
      write_reg(r_group_enable, 0, $urandom, random_strb());
      if ($urandom_range(0, 3) == 0) write_reg(r_group_join, 0, $urandom);
    end
    write_reg(r_group_enable, 0, '0);
    idle(EVENT_WINDOW + 1);
  endtask

  task automatic phase_status_inputs();
    for (int round = 0; round < 3; round++) begin
      for (int group = 0; group < GROUPS; group++) begin
        status_target.psn_a[group] = PSN_W'($urandom);
        status_target.psn_b[group] = PSN_W'($urandom);
        status_target.psn_c[group] = PSN_W'($urandom);
      end
      status_target.disable_done = GROUPS'($urandom);
      status_target.group_error  = GROUPS'($urandom);
      idle(1);
      read_reg(r_group_disable_done, 0);
      read_reg(r_group_error, 0);
      for (int group = 0; group < GROUPS; group++) begin
        read_reg(r_status_a, group);
        read_reg(r_status_b, group);
        read_reg(r_status_c, group);
      end
    end
    stim_status = 1'b1;
    repeat (400) begin
      case ($urandom_range(
          0, 4
      ))
        0: read_reg(r_group_disable_done, 0);
        1: read_reg(r_group_error, 0);
        2: read_reg(r_status_a, $urandom_range(0, GROUPS - 1));
        3: read_reg(r_status_b, $urandom_range(0, GROUPS - 1));
        default: read_reg(r_status_c, $urandom_range(0, GROUPS - 1));
      endcase
    end
    stim_status   = 1'b0;
    status_target = status_reset();
  endtask

  task automatic phase_stats();
    logic [31:0] clear;
    clear = put(f_stats_clear, 1);

    // Each counter alone, a different number of times
    for (int index = 0; index < STATS; index++) begin
      repeat (index % 3 + 1) pulse_stat(STATS'(1) << index);
    end
    idle(LAG + 1);
    for (int index = 0; index < STATS; index++) apb(1'b0, stat_addr[index]);

    // Writes that must not clear
    write_reg(r_stats_clear, 0, clear, 4'b1110);
    write_reg(r_stats_clear, 0, ~clear);
    write_reg(r_stats_clear, 0, '1, 4'h0);
    for (int index = 0; index < STATS; index++) apb(1'b0, stat_addr[index]);
    write_reg(r_stats_clear, 0, clear);
    for (int index = 0; index < STATS; index++) apb(1'b0, stat_addr[index]);
    read_reg(r_stats_clear, 0);

    // Random pulses with reads and clears among them
    stim_stat = 1'b1;
    repeat (600) begin
      if ($urandom_range(0, 59) == 0) write_reg(r_stats_clear, 0, clear | $urandom);
      else apb(1'b0, stat_addr[$urandom_range(0, STATS-1)]);
    end
    stim_stat = 1'b0;
    idle(LAG + 1);
    for (int index = 0; index < STATS; index++) apb(1'b0, stat_addr[index]);
  endtask

  // COUNTER CARRY
  // Several counters are filled to a full lower half together, and each then
  // takes its carrying pulse at its own distance from a read. The lead is the
  // setup edge of the read minus the edge that takes the pulse, so lead 0 puts
  // the carry in the access phase and lead 1 in the setup phase.
  localparam int HALF_SPAN = 65_536;
  localparam int SETUP_LAG = 2;  // edges from a taken pulse to a setup edge that reads it
  localparam int LEADS[5] = '{-1, 0, 1, 2, 3};

  int carry_reads = 0;

  function automatic logic [31:0] stat_made(input int index);
    check(m_stat_lo[index] == m_stat_hi[index], $sformatf(
          "counter %s has no settled count, %0d to %0d",
          stat_name[index],
          m_stat_lo[index],
          m_stat_hi[index]
          ));
    return 32'(m_stat_hi[index]);
  endfunction

  // The master and the monitor both act on the edge of pready, so the read
  // value is taken only once the monitor has seen the access end.
  task automatic read_stat(input int index, input int gap);
    int reads_before;
    reads_before = reads_completed;
    apb(1'b0, stat_addr[index], '0, 4'hF, gap);
    wait (reads_completed > reads_before);
  endtask

  task automatic read_exact(input int index, input logic [31:0] expected, input string when);
    read_stat(index, -1);
    check(last_read === expected, $sformatf(
          "counter %s reads 0x%08h %s, the bench made 0x%08h",
          stat_name[index],
          last_read,
          when,
          expected
          ));
  endtask

  task automatic count_run(input logic [STATS-1:0] counters, input int events);
    @(posedge clk);
    stat_force = counters;
    repeat (events) @(posedge clk);
    stat_force = '0;
    idle(LAG + 1);
  endtask

  task automatic carry_read(input int index, input int lead);
    logic [31:0] count_before;
    logic [31:0] expected;
    count_before = stat_made(index);
    expected = (lead >= SETUP_LAG) ? count_before + 1 : count_before;
    check(count_before[15:0] == 16'hFFFF, $sformatf(
          "counter %s is at 0x%08h before its carry", stat_name[index], count_before));

    // The master is idle, so a request made at this edge with gap g has its
    // setup edge g + 1 edges later
    @(posedge clk);
    fork
      begin
        if (lead < 0) @(posedge clk);
        stat_force[index] = 1'b1;
        @(posedge clk);
        stat_force[index] = 1'b0;
      end
    join_none
    read_stat(index, lead < 0 ? 0 : lead);
    carry_reads++;
    check(last_read === expected, $sformatf(
          "counter %s reads 0x%08h with the carry at lead %0d, the bench made 0x%08h",
          stat_name[index],
          last_read,
          lead,
          expected
          ));

    idle(LAG + 1);
    read_exact(index, stat_made(index), "after the carry");
    check(stat_made(index) == count_before + 1, $sformatf(
          "counter %s took no carrying pulse", stat_name[index]));
  endtask

  task automatic phase_carry();
    int               counters[$];
    int               start;
    int               index;
    logic [STATS-1:0] mask;

    // Present counters from a random start, one for each lead
    start = $urandom_range(0, STATS - 1);
    mask  = '0;
    for (int step = 0; step < STATS && counters.size() < $size(LEADS); step++) begin
      index = (start + step) % STATS;
      if (PRESENT[index]) begin
        counters.push_back(index);
        mask[index] = 1'b1;
      end
    end
    write_reg(r_stats_clear, 0, put(f_stats_clear, 1));
    idle(LAG + 1);

    // Past 65,535 and then past 131,071
    for (int round = 1; round <= 2; round++) begin
      count_run(mask, HALF_SPAN - 1);
      foreach (counters[position]) begin
        index = counters[position];
        check(stat_made(index) == 32'(round * HALF_SPAN - 1), $sformatf(
              "the bench made %0d events of counter %s", stat_made(index), stat_name[index]));
        read_exact(index, stat_made(index), "with a full lower half");
      end
      foreach (counters[position]) begin
        carry_read(counters[position], LEADS[(position+round)%$size(LEADS)]);
      end
    end

    write_reg(r_stats_clear, 0, put(f_stats_clear, 1));
    idle(LAG + 1);
    foreach (counters[position]) read_exact(counters[position], '0, "after a clear");
  endtask

  task automatic phase_children();
    int slot;
    for (int index = 0; index < CHILD_SLOTS; index++) apb(1'b1, child_addr[index], $urandom);
    for (int index = 0; index < CHILD_SLOTS; index++) apb(1'b0, child_addr[index]);
    repeat (200) begin
      slot = $urandom_range(0, CHILD_SLOTS - 1);
      if ($urandom_range(0, 1) == 0) apb(1'b1, child_addr[slot], random_data(), 4'($urandom));
      else apb(1'b0, child_addr[slot]);
    end
  endtask

  task automatic random_transfer();
    int          pick;
    int          id;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    pick  = $urandom_range(0, 99);
    write = $urandom_range(0, 1) == 1;
    data  = random_data();
    if (pick < 25) begin
      id   = global_ids[$urandom_range(0, global_ids.size()-1)];
      addr = reg_addr(id, 0);
    end else if (pick < 55) begin
      id   = group_ids[$urandom_range(0, group_ids.size()-1)];
      addr = reg_addr(id, $urandom_range(0, GROUPS - 1));
    end else if (pick < 68) begin
      addr = stat_addr[$urandom_range(0, STATS-1)];
    end else if (pick < 78) begin
      addr = child_addr[$urandom_range(0, CHILD_SLOTS-1)];
    end else if (pick < 86) begin
      addr = random_unmapped();
    end else if (pick < 93) begin
      addr  = reg_addr(r_group_enable, 0);
      write = 1'b1;
    end else if (pick < 98) begin
      addr = reg_addr($urandom_range(0, 1) == 0 ? r_irq_status : r_irq_enable, 0);
    end else begin
      addr = reg_addr(r_stats_clear, 0);
    end
    apb(write, addr, data, random_strb());
  endtask

  task automatic phase_random();
    int offsets[$];
    int hits   [$];
    offsets = '{-2, -1, 0, 1, 2};
    offsets.shuffle();
    for (int hit = 0; hit < RESET_HITS; hit++) begin
      hits.push_back((hit + 1) * int'(TRANSFERS) / (RESET_HITS + 1) + int'($urandom_range(0, 20)));
    end
    stim_stat   = 1'b1;
    stim_irq    = 1'b1;
    stim_status = 1'b1;
    for (int transfer = 0; transfer < int'(TRANSFERS); transfer++) begin
      if (hits.size() != 0 && transfer == hits[0]) begin
        void'(hits.pop_front());
        fork
          reset_hit();
        join_none
        random_transfer();
        wait (!rst_n);
        reset_recover(offsets.pop_front(), $urandom_range(0, 3) == 0 ? $urandom_range(200, INIT_MAX
                      ) : $urandom_range(4, 40));
      end else begin
        random_transfer();
      end
    end
    stim_stat   = 1'b0;
    stim_irq    = 1'b0;
    stim_status = 1'b0;
    idle(LAG + 2);
  endtask

  // COVERAGE
  task automatic check_coverage();
    foreach (build_fields[index]) begin
      if (reg_access[build_fields[index].id] != ACCESS_RW || build_fields[index].held) continue;
      check(build_checks.exists(build_fields[index].name), $sformatf(
            "field %s of the other build was never checked", build_fields[index].name));
    end
    foreach (global_ids[index]) begin
      check(read_seen[global_ids[index]][0] != 0, $sformatf(
            "%s was never read", reg_name[global_ids[index]]));
    end
    for (int group = 0; group < GROUPS; group++) begin
      foreach (group_ids[index]) begin
        check(read_seen[group_ids[index]][group] != 0, $sformatf(
              "%s of group %0d was never read", reg_name[group_ids[index]], group));
      end
      check(opens_seen[group] != 0 && closes_seen[group] != 0, $sformatf(
            "group %0d saw %0d opens and %0d closes", group, opens_seen[group], closes_seen[group]
            ));
    end
    for (int index = 0; index < STATS; index++) begin
      if (PRESENT[index]) begin
        check(stat_counted[index] != 0, $sformatf("counter %s never read nonzero", stat_name[index]
              ));
      end else begin
        check(stat_driven[index] != 0 && stat_reads[index] != 0, $sformatf(
              "absent counter %s driven %0d times and read %0d times",
              stat_name[index],
              stat_driven[index],
              stat_reads[index]
              ));
      end
    end
    check(carry_reads == 2 * $size(LEADS), $sformatf("%0d reads met a carry", carry_reads));
    for (int offset = 0; offset < 5; offset++) begin
      check(after_init[offset] != 0, $sformatf(
            "no access phase %0d cycles after init_done rose", offset - 1));
    end
    check(held_over_init != 0, "no access held across the initialisation");
    check(enable_held != 0, "no GROUP_ENABLE write waited for the slave to open");
    check(resets_seen >= RESET_HITS + 2, $sformatf("%0d resets", resets_seen));
    check(errors_seen >= 500, $sformatf("%0d pslverr cases", errors_seen));
    check(irq_high_checks != 0 && irq_low_checks != 0, $sformatf(
          "interrupt seen high %0d and masked %0d times", irq_high_checks, irq_low_checks));
    check(ring_clamps_low != 0 && ring_clamps_high != 0 && (seg_clamps != 0) == (reg_kept[r_seg_len] != 0),
          $sformatf(
          "clamps: RING_LOG2 %0d low, %0d high, SEG_LEN %0d",
          ring_clamps_low,
          ring_clamps_high,
          seg_clamps
          ));
    check(stat_clears >= 3, $sformatf("%0d statistics clears", stat_clears));
    if (BUILD == BUILD_RECEIVER) begin
      check(child_requests >= 2 * CHILD_SLOTS && child_partial != 0, $sformatf(
            "%0d child requests, %0d partial writes refused", child_requests, child_partial));
    end else begin
      check(child_requests == 0, "child requests in the source build");
    end
  endtask

  initial begin
    wait (run);
    void'($urandom(SEED));
    load_header();
    status_target = status_reset();
    status_random = status_target;
    status_in = status_target;

    phase_init();
    read_everything();
    phase_builds();
    phase_masks();
    phase_clamp();
    phase_strobes();
    phase_read_only();
    phase_unmapped();
    phase_irq();
    phase_enable();
    phase_status_inputs();
    phase_stats();
    phase_carry();
    if (BUILD == BUILD_RECEIVER) phase_children();
    phase_random();
    read_everything();
    idle(4);
    check_coverage();

    foreach (failures[kind]) $display("%0d failures of the kind \"%s\"", failures[kind], kind);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
