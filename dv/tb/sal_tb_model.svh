// Transaction-level model of the source, the tree and the receivers. It follows the
// software actions and what the network delivered, and judges every frame, record and
// release against them.
class sal_tb_model;
  // A read error stops its group two cycles after the first beat answered in error
  localparam longint unsigned ERROR_STOP_CYCLES = 2;
  // A NACK may have been built just before a record was written
  localparam longint unsigned NACK_GRACE_CYCLES = 1024;
  // Timers tick in microseconds and may start when a frame is picked, before it reaches the MAC
  localparam longint unsigned TIMER_SLACK_CYCLES = 8 * 96;
  // Time for the source to see an ACK or a doorbell before its view is judged
  localparam longint unsigned SOURCE_GRACE_CYCLES = 4096;

  int unsigned  nodes;
  sal_tb_memory memories[NODES_MAX];

  // NODE SETTINGS
  logic [15:0]  udp_port;
  logic [7:0]   ttl[NODES_MAX];

  // GROUP SETTINGS AT THE SOURCE
  bit           enabled[GROUPS];
  bit           stopped[GROUPS];
  longint unsigned stop_cycle[GROUPS];
  psn_t         start[GROUPS];
  int unsigned  seg_len[GROUPS];
  int unsigned  source_epoch[GROUPS];

  // TREE AND RECEIVER SETTINGS
  int unsigned  ring_log2[NODES_MAX][GROUPS];
  bit           member[NODES_MAX][GROUPS];
  int           parent[NODES_MAX][GROUPS];
  int unsigned  child_index[NODES_MAX][GROUPS];
  int unsigned  level[NODES_MAX][GROUPS];
  bit           live[NODES_MAX][GROUPS];
  bit           joining[NODES_MAX][GROUPS];
  bit           lost_allowed[NODES_MAX][GROUPS];
  int unsigned  receiver_epoch[NODES_MAX][GROUPS];
  longint unsigned enable_cycle[NODES_MAX][GROUPS];
  longint unsigned disable_cycle[NODES_MAX][GROUPS];

  // VIRTUAL CHILDREN DRIVEN BY THE TESTBENCH
  int           virtual_parent[GROUPS];
  bit           virtual_used[GROUPS][VIRTUAL_CHILDREN];
  bit           virtual_known[GROUPS][VIRTUAL_CHILDREN];
  psn_t         virtual_ack[GROUPS][VIRTUAL_CHILDREN];

  // SOURCE STATE
  psn_t         producer[GROUPS];
  psn_t         data_next[GROUPS];
  psn_t         cum_ack[GROUPS];
  psn_t         released[GROUPS];
  bit           release_seen[GROUPS];
  logic [31:0]  salt_of[longint unsigned];     // ring content by (group, PSN)
  int unsigned  length_of[longint unsigned];
  psn_t         slot_psn[longint unsigned];    // PSN held by (group, slot) of the source ring
  bit           sent_data[longint unsigned];   // by (epoch, group, PSN)
  bit           ever_sent[longint unsigned];   // by (group, PSN), across source restarts
  bit           nacked[longint unsigned];
  bit           poisoned[longint unsigned];
  int unsigned  data_log[$];                   // group of every DATA in send order

  // TAIL PROBES, LAST AND PARTIAL AT THE SOURCE
  // A test that writes the source's TAIL_INTERVAL or ACK_INTERVAL sets these as well.
  int unsigned  tail_interval_us;
  int unsigned  ack_interval_us;
  bit           root_partial[GROUPS];          // PARTIAL as the source took it
  bit           settled[GROUPS];               // c equals n and PARTIAL is clear
  longint unsigned settled_cycle[GROUPS];
  longint unsigned producer_cycle[GROUPS];
  bit           data_seen[GROUPS];
  bit           data_last[GROUPS];             // the last DATA carried LAST
  longint unsigned data_cycle[GROUPS];
  bit           mark_seen[GROUPS];
  longint unsigned mark_cycle[GROUPS];          // last LAST DATA or SYNC
  longint unsigned sync_cycle_log[$];           // every source SYNC, with its group
  int unsigned  sync_group_log[$];
  int unsigned  partial_acks[GROUPS];           // root ACKs with PARTIAL taken by the source

  // RECEIVER STATE
  bit           based[NODES_MAX][GROUPS];
  psn_t         base[NODES_MAX][GROUPS];
  psn_t         prefix[NODES_MAX][GROUPS];
  psn_t         consumer[NODES_MAX][GROUPS];
  byte unsigned delivered[longint unsigned];   // bit 0 DATA, bit 1 REPAIR, by (epoch, node, group, PSN)
  byte unsigned record_status[longint unsigned];
  bit           release_seen_at[longint unsigned];  // PSNs a node was told are released
  bit           lost_floor_valid[NODES_MAX][GROUPS];
  psn_t         lost_floor[NODES_MAX][GROUPS];     // every PSN before it is released at the node
  longint unsigned record_cycle[longint unsigned];
  // Group membership when each completion record's address was taken, by node and address
  bit record_member_at_address[longint unsigned];
  psn_t         slot_holder[longint unsigned];  // last PSN completed in (epoch, node, group, slot)
  bit           delivered_within[longint unsigned];  // delivered while before the ring limit
  psn_t         consumer_before[NODES_MAX][GROUPS];
  longint unsigned consumer_cycle[NODES_MAX][GROUPS];
  bit           ack_sent_valid[NODES_MAX][GROUPS];
  psn_t         ack_sent[NODES_MAX][GROUPS];    // last ACK a node sent upstream

  // TALLIES
  int unsigned  sent[NODES_MAX][8];
  int unsigned  received[NODES_MAX][8];
  int unsigned  dropped_group[NODES_MAX];
  int unsigned  records_ok[NODES_MAX];
  int unsigned  records_old_run;  // written after their group was disabled, address taken before
  int unsigned  records_lost[NODES_MAX];
  int unsigned  records_repair[NODES_MAX];
  int unsigned  lost_delivered[NODES_MAX];     // LOST records of delivered segments where drops are allowed
  int unsigned  releases;
  int unsigned  acks_old[GROUPS];              // ACKs the source took at or before its cumulative ACK

  bit           trace;  // +trace prints every frame

  function new(input int unsigned node_count);
    nodes = node_count;
    trace = $test$plusargs("trace");
    udp_port = UDP_PORT_DEFAULT;
    for (int n = 0; n < NODES_MAX; n++) begin
      ttl[n] = 8'd64;
      for (int g = 0; g < GROUPS; g++) begin
        ring_log2[n][g] = 9;
        parent[n][g] = -1;
        live[n][g] = 1'b1;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      virtual_parent[g] = -1;
      acks_old[g] = 0;
    end
    tail_interval_us = 50;
    ack_interval_us = 256;
  endfunction

  // KEYS
  function longint unsigned key_group(input int unsigned group, input psn_t psn);
    return {32'(group), 8'h0, psn};
  endfunction

  function longint unsigned key_source(input int unsigned group, input psn_t psn);
    return {16'(source_epoch[group]), 8'h0, 8'(group), 8'h0, psn};
  endfunction

  function longint unsigned key_node(input int unsigned node, input int unsigned group,
                                     input psn_t psn);
    return {16'(receiver_epoch[node][group]), 8'(node), 8'(group), 8'h0, psn};
  endfunction

  function int unsigned entries(input int unsigned node, input int unsigned group);
    return 1 << ring_log2[node][group];
  endfunction

  // Offset of a PSN from the group's start, for ordering within a run
  function int unsigned off(input int unsigned group, input psn_t psn);
    return psn_offset(start[group], psn);
  endfunction

  // SOFTWARE ACTIONS
  function void source_enable(input int unsigned group, input psn_t start_psn,
                              input int unsigned length);
    enabled[group] = 1'b1;
    stopped[group] = 1'b0;
    source_epoch[group]++;
    start[group] = start_psn;
    seg_len[group] = length;
    producer[group] = start_psn;
    data_next[group] = start_psn;
    cum_ack[group] = start_psn;
    released[group] = start_psn;
    release_seen[group] = 1'b0;
    root_partial[group] = 1'b0;
    settled[group] = 1'b1;
    settled_cycle[group] = cycle;
    producer_cycle[group] = cycle;
    data_seen[group] = 1'b0;
    mark_seen[group] = 1'b0;
    forget_ring(group);
  endfunction

  // Ring slots of an earlier run hold nothing the new run may read
  function void forget_ring(input int unsigned group);
    longint unsigned key;
    longint unsigned stale[$];
    if (slot_psn.first(key) != 0) begin
      do begin
        if (key[63:32] == 32'(group)) stale.push_back(key);
      end while (slot_psn.next(key) != 0);
    end
    foreach (stale[i]) slot_psn.delete(stale[i]);
  endfunction

  function void source_disable(input int unsigned group, input longint unsigned at_cycle);
    enabled[group] = 1'b0;
    stopped[group] = 1'b1;
    stop_cycle[group] = at_cycle;
  endfunction

  function void receiver_enable(input int unsigned node, input int unsigned group,
                                input psn_t start_psn, input bit join_mode);
    member[node][group] = 1'b1;
    enable_cycle[node][group] = cycle;
    receiver_epoch[node][group]++;
    joining[node][group] = join_mode;
    based[node][group] = !join_mode;
    base[node][group] = start_psn;
    prefix[node][group] = start_psn;
    consumer[node][group] = start_psn;
    consumer_before[node][group] = start_psn;
    consumer_cycle[node][group] = cycle;
    lost_floor_valid[node][group] = 1'b0;
    ack_sent_valid[node][group] = 1'b0;
  endfunction

  function void receiver_disable(input int unsigned node, input int unsigned group);
    member[node][group] = 1'b0;
    disable_cycle[node][group] = cycle;
    receiver_epoch[node][group]++;
  endfunction

  function void set_consumer(input int unsigned node, input int unsigned group, input psn_t psn);
    consumer_before[node][group] = consumer[node][group];
    consumer_cycle[node][group] = cycle;
    consumer[node][group] = psn;
  endfunction

  function void ring_write(input int unsigned group, input psn_t psn, input logic [31:0] salt);
    longint unsigned slot_key;
    slot_key = key_group(group, psn_t'(psn & psn_t'(entries(0, group) - 1)));
    if (slot_psn.exists(slot_key) && off(group, slot_psn[slot_key]) >= off(group, released[group]) &&
        slot_psn[slot_key] != psn) begin
      fail($sformatf("testbench reuses ring slot of group %0d PSN 0x%06x before its release",
                     group, slot_psn[slot_key]));
    end
    slot_psn[slot_key] = psn;
    salt_of[key_group(group, psn)] = salt;
    length_of[key_group(group, psn)] = seg_len[group];
  endfunction

  function void set_producer(input int unsigned group, input psn_t psn);
    if (psn != producer[group]) producer_cycle[group] = cycle;
    producer[group] = psn;
  endfunction

  function void set_virtual_child(input int unsigned group, input int node, input int unsigned child);
    virtual_parent[group] = node;
    virtual_used[group][child] = 1'b1;
  endfunction

  // Source ring contents for host-memory reads of node 0
  function bit ring_beat(input int unsigned node, input addr_t addr, output logic [127:0] value);
    addr_t offset;
    int unsigned group;
    int unsigned slot;
    longint unsigned slot_key;
    value = '0;
    if (node != 0 || addr < ring_base(0)) return 1'b0;
    group = 32'((addr - ring_base(0)) >> 36);
    if (group >= GROUPS) return 1'b0;
    offset = addr - ring_base(group);
    if (offset >= addr_t'(entries(0, group)) * 4096) return 1'b0;
    slot = 32'(offset >> 12);
    slot_key = key_group(group, psn_t'(slot));
    if (!slot_psn.exists(slot_key)) return 1'b0;
    value = payload_beat(salt_of[key_group(group, slot_psn[slot_key])], group, slot_psn[slot_key],
                         32'(offset[11:4]));
    return 1'b1;
  endfunction

  // HOST MEMORY TRAFFIC
  function void on_read_address(input int unsigned node, input addr_t addr, input int unsigned beats,
                                input int unsigned id);
    addr_t offset;
    int unsigned group;
    longint unsigned slot_key;
    psn_t psn;
    if (node != 0) begin
      fail($sformatf("node %0d reads host memory at 0x%012x", node, addr));
      return;
    end
    group = addr >= ring_base(0) ? 32'((addr - ring_base(0)) >> 36) : GROUPS;
    if (group >= GROUPS) begin
      fail($sformatf("source reads outside every ring at 0x%012x", addr));
      return;
    end
    if (id != group) fail($sformatf("source reads group %0d with ARID %0d", group, id));
    offset = addr - ring_base(group);
    if (offset >= addr_t'(entries(0, group)) * 4096) begin
      fail($sformatf("source reads beyond the ring of group %0d at 0x%012x", group, addr));
      return;
    end
    slot_key = key_group(group, psn_t'(offset >> 12));
    if (!slot_psn.exists(slot_key)) begin
      fail($sformatf("source reads ring slot %0d of group %0d that was never filled", offset >> 12, group));
      return;
    end
    psn = slot_psn[slot_key];
    checks++;
    if (enabled[group] && off(group, psn) >= off(group, producer[group])) begin
      fail($sformatf("source reads group %0d PSN 0x%06x at or beyond the producer PSN 0x%06x",
                     group, psn, producer[group]));
    end
    if (int'(offset[11:0]) + int'(beats) * 16 > 4096) fail("read crosses its ring slot");
  endfunction

  function void on_read_error(input int unsigned node, input addr_t addr);
    int unsigned group;
    longint unsigned slot_key;
    if (node != 0 || addr < ring_base(0)) return;
    group = 32'((addr - ring_base(0)) >> 36);
    if (group >= GROUPS) return;
    slot_key = key_group(group, psn_t'((addr - ring_base(group)) >> 12));
    if (slot_psn.exists(slot_key)) poisoned[key_source(group, slot_psn[slot_key])] = 1'b1;
    // The group stops a little after the response; frames it had ready may still start.
    if (enabled[group]) source_disable(group, cycle + ERROR_STOP_CYCLES);
  endfunction

  // Record address of node, or -1 with group GROUPS when it is none
  function int record_slot(input int unsigned node, input addr_t addr, output int unsigned group);
    addr_t offset;
    group = GROUPS;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (addr >= record_base(g)) begin
        offset = addr - record_base(g);
        if (node == 0 && offset < 16) begin
          group = g;
          return 0;
        end
        if (node != 0 && offset < addr_t'(entries(node, g)) * 16) begin
          group = g;
          return int'(offset >> 4);
        end
      end
    end
    return -1;
  endfunction

  function int ring_slot(input int unsigned node, input addr_t addr, output int unsigned group);
    addr_t offset;
    group = addr >= ring_base(0) ? 32'((addr - ring_base(0)) >> 36) : GROUPS;
    if (group >= GROUPS) return -1;
    offset = addr - ring_base(group);
    if (offset >= addr_t'(entries(node, group)) * 4096) begin
      group = GROUPS;
      return -1;
    end
    return int'(offset >> 12);
  endfunction

  function void on_write_address(input int unsigned node, input addr_t addr, input int unsigned beats);
    int unsigned group;
    int slot;
    slot = record_slot(node, addr, group);
    if (slot >= 0) begin
      if (beats != 1) fail($sformatf("node %0d writes a record of %0d beats", node, beats));
      if (node != 0) begin
        record_member_at_address[key_address(node, addr)] = member[node][group];
        checks++;
        if (memories[node].write_open(ring_base(group) + addr_t'(slot) * 4096, 4096)) begin
          fail($sformatf("node %0d writes the record of group %0d slot %0d before the B of its payload",
                         node, group, slot));
        end
      end
      return;
    end
    if (node == 0) begin
      fail($sformatf("source writes host memory at 0x%012x outside its release records", addr));
      return;
    end
    slot = ring_slot(node, addr, group);
    if (slot < 0) fail($sformatf("node %0d writes outside its rings and records at 0x%012x", node, addr));
    else if (int'(addr[11:0]) + int'(beats) * 16 > 4096) fail("write crosses its ring slot");
    else begin
      longint unsigned holder_key;
      holder_key = key_node(node, group, psn_t'(slot));
      checks++;
      if (member[node][group] && slot_holder.exists(holder_key) &&
          !psn_before(slot_holder[holder_key], consumer[node][group])) begin
        fail($sformatf("node %0d group %0d overwrites ring slot %0d of PSN 0x%06x, consumer is at 0x%06x", node,
                       group, slot, slot_holder[holder_key], consumer[node][group]));
      end
    end
  endfunction

  function void on_write_data(input int unsigned node, input addr_t addr, input logic [127:0] data,
                              input logic [15:0] strobe);
    int unsigned group;
    int slot;
    slot = record_slot(node, addr, group);
    if (slot < 0) return;
    if (strobe != '1) fail($sformatf("node %0d writes a record without every strobe", node));
    if (node == 0) begin
      release_record(group, data);
      return;
    end

    // A record whose address was taken before its group was disabled is
    // already on the bus and completes; it belongs to the old run.
    if (!member[node][group] && record_member_at_address.exists(key_address(node, addr)) &&
        record_member_at_address[key_address(node, addr)]) begin
      record_member_at_address.delete(key_address(node, addr));
      records_old_run++;
      return;
    end
    record_member_at_address.delete(key_address(node, addr));
    completion_record(node, group, slot, data);
  endfunction

  function longint unsigned key_address(input int unsigned node, input addr_t addr);
    return (longint'(node) << 48) | longint'(addr);
  endfunction

  function void release_record(input int unsigned group, input logic [127:0] data);
    psn_t psn;
    psn = data[23:0];
    releases++;
    checks++;
    if (data[31:24] != 8'd3 || data[55:32] != '0 || data[63:56] != 8'(group) || data[127:64] != '0) begin
      fail($sformatf("release record of group %0d malformed: %032x", group, data));
    end
    if (!enabled[group]) return;
    if (off(group, psn) < off(group, released[group])) begin
      fail($sformatf("released PSN of group %0d moved back from 0x%06x to 0x%06x", group,
                     released[group], psn));
    end
    if (off(group, psn) > off(group, cum_ack[group])) begin
      fail($sformatf("group %0d released 0x%06x beyond the cumulative ACK 0x%06x", group, psn,
                     cum_ack[group]));
    end
    for (int unsigned n = 1; n < nodes; n++) begin
      if (member[n][group] && live[n][group] && based[n][group] &&
          off(group, prefix[n][group]) < off(group, psn)) begin
        fail($sformatf("group %0d released 0x%06x while node %0d holds only up to 0x%06x", group, psn,
                       n, prefix[n][group]));
      end
    end
    released[group] = psn;
    release_seen[group] = 1'b1;
  endfunction

  function void completion_record(input int unsigned node, input int unsigned group, input int slot,
                                  input logic [127:0] data);
    psn_t psn;
    int unsigned status;
    int unsigned length;
    int unsigned opcode;
    longint unsigned key;
    addr_t slot_addr;
    psn = data[23:0];
    status = 32'(data[31:24]);
    length = 32'(data[47:32]);
    opcode = 32'(data[55:48]);
    key = key_node(node, group, psn);
    checks++;
    if (!member[node][group]) begin
      fail($sformatf("node %0d writes a record for disabled group %0d", node, group));
      return;
    end
    if (data[63:56] != 8'(group) || data[127:64] != '0) begin
      fail($sformatf("node %0d record of group %0d malformed: %032x", node, group, data));
    end
    if (int'(32'(psn & psn_t'(entries(node, group) - 1))) != slot) begin
      fail($sformatf("node %0d record for PSN 0x%06x written to slot %0d", node, psn, slot));
    end
    if (record_status.exists(key)) begin
      fail($sformatf("node %0d group %0d PSN 0x%06x completed twice", node, group, psn));
      return;
    end
    if (!based[node][group]) begin
      fail($sformatf("node %0d group %0d completes PSN 0x%06x before it has a base", node, group, psn));
      return;
    end
    if (psn_offset(base[node][group], psn) >= 32'h80_0000) begin
      fail($sformatf("node %0d group %0d completes PSN 0x%06x before its base 0x%06x", node, group, psn,
                     base[node][group]));
      return;
    end
    if (!ever_sent.exists(key_group(group, psn)) && status != 2) begin
      fail($sformatf("node %0d group %0d completes PSN 0x%06x that was never sent", node, group, psn));
    end
    if (beyond_limit(node, group, psn)) begin
      fail($sformatf("node %0d group %0d completes PSN 0x%06x at or beyond the ring limit 0x%06x", node, group,
                     psn, consumer[node][group] + psn_t'(entries(node, group))));
    end
    record_status[key] = 8'(status);
    record_cycle[key] = cycle;
    slot_holder[key_node(node, group, psn_t'(slot))] = psn;
    slot_addr = ring_base(group) + addr_t'(slot) * 4096;
    if (status == 1) begin
      records_ok[node]++;
      if (opcode == 2) records_repair[node]++;
      if (opcode != 1 && opcode != 2) fail($sformatf("node %0d record opcode %0d", node, opcode));
      else if (!delivered.exists(key) || delivered[key][opcode-1] == 1'b0) begin
        fail($sformatf("node %0d group %0d PSN 0x%06x completed by opcode %0d that it never got",
                       node, group, psn, opcode));
      end
      if (!salt_of.exists(key_group(group, psn))) begin
        fail($sformatf("node %0d group %0d PSN 0x%06x has no ring contents", node, group, psn));
      end else begin
        if (length != length_of[key_group(group, psn)]) begin
          fail($sformatf("node %0d group %0d PSN 0x%06x record length %0d, segment is %0d", node,
                         group, psn, length, length_of[key_group(group, psn)]));
        end
        check_placed(node, group, psn, slot_addr, length_of[key_group(group, psn)]);
      end
    end else if (status == 2) begin
      records_lost[node]++;
      if (length != 0 || opcode != 0) fail($sformatf("node %0d LOST record with length or opcode", node));
      if (delivered_within.exists(key) && !lost_allowed[node][group]) begin
        fail($sformatf("node %0d group %0d PSN 0x%06x completed LOST although it was delivered",
                       node, group, psn));
      end
      if (delivered_within.exists(key) && lost_allowed[node][group]) lost_delivered[node]++;
      if (!proven_released(node, group, psn)) begin
        fail($sformatf("node %0d group %0d completes PSN 0x%06x LOST before any frame proved its release",
                       node, group, psn));
      end
    end else begin
      fail($sformatf("node %0d record status %0d", node, status));
    end
    memories[node].forget(slot_addr, 4096);
    while (record_status.exists(key_node(node, group, prefix[node][group]))) begin
      prefix[node][group] = prefix[node][group] + 1'b1;
    end
  endfunction

  function void check_placed(input int unsigned node, input int unsigned group, input psn_t psn,
                             input addr_t slot_addr, input int unsigned length);
    logic [127:0] expected;
    logic [127:0] seen;
    logic [31:0] salt;
    salt = salt_of[key_group(group, psn)];
    for (int unsigned beat = 0; beat * 16 < length; beat++) begin
      expected = payload_beat(salt, group, psn, beat);
      seen = memories[node].read_beat(slot_addr + addr_t'(beat * 16));
      for (int unsigned i = 0; i < 16 && beat * 16 + i < length; i++) begin
        if (seen[8*i+:8] != expected[8*i+:8]) begin
          fail($sformatf("node %0d group %0d PSN 0x%06x byte %0d placed 0x%02x, expected 0x%02x",
                         node, group, psn, beat * 16 + i, seen[8*i+:8], expected[8*i+:8]));
          return;
        end
      end
    end
  endfunction

  // FRAMES SENT BY A NODE
  function void on_send(input int unsigned node, input sal_tb_frame frame,
                        input longint unsigned start_cycle);
    if (trace) $display("cycle %0d: node %0d sends %s", cycle, node, frame.describe());
    checks++;
    if (!check_header(node, frame)) return;
    begin
      int unsigned opcode;
      opcode = frame.opcode();
      sent[node][opcode] = sent[node][opcode] + 1;
    end
    if (node == 0) source_frame(frame, start_cycle);
    else receiver_frame(node, frame, start_cycle);
  endfunction

  function bit check_header(input int unsigned node, input sal_tb_frame frame);
    int unsigned payload;
    if (frame.size() < HDR_BYTES || frame.size() > FRAME_BYTES_MAX) begin
      fail($sformatf("node %0d sends a frame of %0d bytes", node, frame.size()));
      return 1'b0;
    end
    payload = frame.size() - HDR_BYTES;
    if (frame.src_mac() != node_mac(node) || frame.get(12, 2) != 32'h0800 || frame.get(14, 1) != 32'h45 ||
        frame.get(15, 1) != 0 || frame.get(16, 2) != 50 + payload || frame.get(18, 2) != 0 ||
        frame.get(20, 2) != 32'h4000 || frame.get(22, 1) != 32'(ttl[node]) || frame.get(23, 1) != 17 ||
        frame.get(24, 2) != 32'(frame.ip_checksum()) || frame.src_ip() != node_ip(node) ||
        frame.get(34, 2) != 32'(udp_port) || frame.get(36, 2) != 32'(udp_port) ||
        frame.get(38, 2) != 30 + payload || frame.get(40, 2) != 0) begin
      fail($sformatf("node %0d sends a frame with bad Ethernet, IPv4 or UDP fields: %s", node,
                     frame.describe()));
      return 1'b0;
    end
    if (frame.opcode() < 1 || frame.opcode() > 6 || frame.group() >= GROUPS || frame.get(47, 1) != 0 ||
        frame.get(51, 1) != 0 || frame.get(62, 2) != 0 || frame.length() != payload ||
        frame.child() > 7 || frame.level() > 15) begin
      fail($sformatf("node %0d sends a bad transport header: %s", node, frame.describe()));
      return 1'b0;
    end
    if ((frame.opcode() == OPC_DATA && (frame.flags() & ~32'h2) != 0) ||
        (frame.opcode() == OPC_CONFIRM && (frame.flags() & ~32'h1) != 0) ||
        (frame.opcode() == OPC_ACK && (frame.flags() & ~32'h4) != 0) ||
        (frame.opcode() != OPC_DATA && frame.opcode() != OPC_CONFIRM && frame.opcode() != OPC_ACK &&
         frame.flags() != 0)) begin
      fail($sformatf("node %0d sends bad flags: %s", node, frame.describe()));
    end
    if (frame.opcode() != OPC_NACK && frame.opcode() != OPC_CONFIRM && frame.bitmap() != '0) begin
      fail($sformatf("node %0d sends a bitmap in %s", node, frame.describe()));
    end
    if ((frame.opcode() == OPC_NACK || frame.opcode() == OPC_CONFIRM) &&
        (frame.psn()[5:0] != 0 || frame.bitmap() == '0)) begin
      fail($sformatf("node %0d sends an unaligned or empty block: %s", node, frame.describe()));
    end
    if (frame.opcode() != OPC_DATA && frame.opcode() != OPC_REPAIR && payload != 0) begin
      fail($sformatf("node %0d sends a control frame with payload: %s", node, frame.describe()));
    end
    return 1'b1;
  endfunction

  function void source_frame(input sal_tb_frame frame, input longint unsigned start_cycle);
    int unsigned group;
    psn_t psn;
    group = frame.group();
    psn = frame.psn();
    if (frame.opcode() > 6 || frame.opcode() == OPC_NACK || frame.opcode() == OPC_ACK) begin
      fail($sformatf("source sends %s", frame.describe()));
      return;
    end
    if (frame.dst_ip() != group_ip(group) || frame.dst_mac() != mcast_mac(group_ip(group))) begin
      fail($sformatf("source sends group %0d to the wrong address: %s", group, frame.describe()));
    end
    if (!enabled[group]) begin
      if (!stopped[group] || frame.offer_cycle > stop_cycle[group]) begin
        fail($sformatf("source starts a frame of disabled group %0d: %s", group, frame.describe()));
      end else if (frame.opcode() == OPC_DATA || frame.opcode() == OPC_REPAIR) begin
        // started inside the stop allowance, so it is on the wire and may be placed
        ever_sent[key_group(group, psn)] = 1'b1;
      end
      return;
    end
    case (frame.opcode())
      OPC_DATA: begin
        data_log.push_back(group);
        if (sent_data.exists(key_source(group, psn))) begin
          fail($sformatf("source sends DATA twice: %s", frame.describe()));
        end
        sent_data[key_source(group, psn)] = 1'b1;
        ever_sent[key_group(group, psn)] = 1'b1;
        if (off(group, psn) >= off(group, producer[group])) begin
          fail($sformatf("source sends DATA at or beyond the producer PSN 0x%06x: %s", producer[group],
                         frame.describe()));
        end
        if (psn_offset(block_base(cum_ack[group]), psn) >= WINDOW_PSNS) begin
          fail($sformatf("source sends DATA outside the window of ACK 0x%06x: %s", cum_ack[group],
                         frame.describe()));
        end
        check_last(group, psn, frame.flags()[1], start_cycle);
        if (off(group, psn) >= off(group, data_next[group])) data_next[group] = psn + 1'b1;
        update_settled(group);
        check_payload(frame);
      end
      OPC_REPAIR: begin
        if (!nacked.exists(key_source(group, psn))) begin
          fail($sformatf("source repairs a PSN that no NACK asked for: %s", frame.describe()));
        end
        if (off(group, psn) >= off(group, data_next[group])) begin
          fail($sformatf("source repairs a PSN it never sent: %s", frame.describe()));
        end
        check_payload(frame);
      end
      OPC_CONFIRM: begin
        bitmap_t bitmap;
        bitmap = frame.bitmap();
        for (int i = 0; i < BLOCK_PSNS; i++) begin
          if (bitmap[i] && !nacked.exists(key_source(group, psn + psn_t'(i)))) begin
            fail($sformatf("source confirms PSN 0x%06x that no NACK asked for", psn + psn_t'(i)));
          end
          if (bitmap[i] && frame.flags()[0] && off(group, psn + psn_t'(i)) >= off(group, cum_ack[group])) begin
            fail($sformatf("source confirms PSN 0x%06x as released before the ACK passed it",
                           psn + psn_t'(i)));
          end
        end
      end
      OPC_SYNC: begin
        if (psn != data_next[group]) begin
          fail($sformatf("source SYNC carries 0x%06x, next PSN is 0x%06x", psn, data_next[group]));
        end
        check_probe(group, start_cycle);
      end
      default: ;
    endcase
  endfunction

  // LAST AND TAIL PROBES
  function longint unsigned us_cycles(input int unsigned us);
    return 64'(us) * CYCLES_PER_US;
  endfunction

  function void update_settled(input int unsigned group);
    bit now;
    now = cum_ack[group] == data_next[group] && !root_partial[group];
    if (now && !settled[group]) settled_cycle[group] = cycle;
    settled[group] = now;
  endfunction

  // DATA carries LAST when nothing more is queued and no LAST DATA or SYNC left within
  // ACK_INTERVAL. Close to either edge the source's view may differ, so nothing is judged.
  function void check_last(input int unsigned group, input psn_t psn, input bit last,
                           input longint unsigned start_cycle);
    bit recent;
    bit unsure;
    bit nothing_queued;
    recent = mark_seen[group] && start_cycle + SOURCE_GRACE_CYCLES < mark_cycle[group] + us_cycles(ack_interval_us);
    unsure = mark_seen[group] && !recent && start_cycle < mark_cycle[group] + us_cycles(ack_interval_us) +
             SOURCE_GRACE_CYCLES;
    nothing_queued = producer[group] == psn + 1'b1;
    checks++;
    if (last && recent) begin
      fail($sformatf("group %0d DATA 0x%06x carries LAST %0d cycles after the last LAST DATA or SYNC", group, psn,
                     start_cycle - mark_cycle[group]));
    end
    if (last && !nothing_queued && producer_cycle[group] + SOURCE_GRACE_CYCLES < start_cycle) begin
      fail($sformatf("group %0d DATA 0x%06x carries LAST with the producer at 0x%06x", group, psn,
                     producer[group]));
    end
    if (!last && !recent && !unsure && nothing_queued && producer_cycle[group] + SOURCE_GRACE_CYCLES < start_cycle) begin
      fail($sformatf("group %0d DATA 0x%06x lacks LAST with nothing more queued", group, psn));
    end
    data_seen[group] = 1'b1;
    data_last[group] = last;
    data_cycle[group] = start_cycle;
    if (last) begin
      mark_seen[group] = 1'b1;
      mark_cycle[group] = start_cycle;
    end
  endfunction

  // A tail probe needs PSNs outstanding or PARTIAL, comes TAIL_INTERVAL after the last
  // DATA, and unless that DATA carried LAST, ACK_INTERVAL after the last LAST DATA or SYNC.
  function void check_probe(input int unsigned group, input longint unsigned start_cycle);
    checks++;
    if (settled[group] && settled_cycle[group] + SOURCE_GRACE_CYCLES < start_cycle) begin
      fail($sformatf("group %0d SYNC %0d cycles after it was fully acknowledged without PARTIAL", group,
                     start_cycle - settled_cycle[group]));
    end
    if (data_seen[group] && start_cycle + TIMER_SLACK_CYCLES < data_cycle[group] + us_cycles(tail_interval_us)) begin
      fail($sformatf("group %0d SYNC %0d cycles after its last DATA, TAIL_INTERVAL is %0d us", group,
                     start_cycle - data_cycle[group], tail_interval_us));
    end
    if (data_seen[group] && !data_last[group] && mark_seen[group] &&
        start_cycle + SOURCE_GRACE_CYCLES < mark_cycle[group] + us_cycles(ack_interval_us)) begin
      fail($sformatf("group %0d SYNC %0d cycles after the last LAST DATA or SYNC, ACK_INTERVAL is %0d us", group,
                     start_cycle - mark_cycle[group], ack_interval_us));
    end
    mark_seen[group] = 1'b1;
    mark_cycle[group] = start_cycle;
    sync_cycle_log.push_back(start_cycle);
    sync_group_log.push_back(group);
  endfunction

  // SYNC frames of a group that started in [from, to)
  function int unsigned syncs_between(input int unsigned group, input longint unsigned from,
                                      input longint unsigned to);
    int unsigned count;
    count = 0;
    foreach (sync_cycle_log[i]) begin
      if (sync_group_log[i] == group && sync_cycle_log[i] >= from && sync_cycle_log[i] < to) count++;
    end
    return count;
  endfunction

  function void check_payload(input sal_tb_frame frame);
    int unsigned group;
    psn_t psn;
    logic [31:0] salt;
    logic [127:0] expected;
    group = frame.group();
    psn = frame.psn();
    if (poisoned.exists(key_source(group, psn))) begin
      fail($sformatf("source sends a segment whose read failed: %s", frame.describe()));
    end
    if (!salt_of.exists(key_group(group, psn))) begin
      fail($sformatf("source sends a segment never written to the ring: %s", frame.describe()));
      return;
    end
    if (frame.length() != seg_len[group]) begin
      fail($sformatf("source sends %0d payload bytes, SEG_LEN is %0d: %s", frame.length(), seg_len[group],
                     frame.describe()));
      return;
    end
    salt = salt_of[key_group(group, psn)];
    for (int unsigned i = 0; i < frame.length(); i++) begin
      if (i % 16 == 0) expected = payload_beat(salt, group, psn, i / 16);
      if (frame.bytes[HDR_BYTES+i] != expected[8*(i%16)+:8]) begin
        fail($sformatf("source payload byte %0d is 0x%02x, ring holds 0x%02x: %s", i,
                       frame.bytes[HDR_BYTES+i], expected[8*(i%16)+:8], frame.describe()));
        return;
      end
    end
  endfunction

  function void receiver_frame(input int unsigned node, input sal_tb_frame frame,
                               input longint unsigned start_cycle);
    int unsigned group;
    int up;
    psn_t psn;
    group = frame.group();
    psn = frame.psn();
    if (frame.opcode() != OPC_ACK && frame.opcode() != OPC_NACK) begin
      fail($sformatf("node %0d sends %s", node, frame.describe()));
      return;
    end
    if (!member[node][group]) begin
      // A frame has started once its first beat is offered
      if (frame.offer_cycle > disable_cycle[node][group]) begin
        fail($sformatf("node %0d sends for disabled group %0d: %s", node, group, frame.describe()));
      end
      return;
    end
    up = parent[node][group];
    if (up < 0 || frame.dst_ip() != node_ip(up) || frame.dst_mac() != node_mac(up) ||
        frame.child() != child_index[node][group] || frame.level() != level[node][group]) begin
      fail($sformatf("node %0d sends to the wrong parent or with the wrong tree fields: %s", node,
                     frame.describe()));
    end
    if (frame.opcode() == OPC_ACK) begin
      int unsigned bound;
      bound = ack_bound(node, group, 1'b0);
      if (off(group, psn) > bound && psn_offset(psn, start[group]) != 0) begin
        fail($sformatf("node %0d ACKs 0x%06x, its subtree holds only up to offset %0d from 0x%06x",
                       node, psn, bound, start[group]));
      end
      // Without PARTIAL every input of the subtree is counted
      bound = ack_bound(node, group, 1'b1);
      if (!frame.flags()[2] && off(group, psn) > bound && psn_offset(psn, start[group]) != 0) begin
        fail($sformatf("node %0d ACKs 0x%06x without PARTIAL, its whole subtree holds only up to offset %0d from 0x%06x",
                       node, psn, bound, start[group]));
      end
      if (ack_sent_valid[node][group] && psn_before(psn, ack_sent[node][group])) begin
        fail($sformatf("node %0d group %0d ACK moves back from 0x%06x to 0x%06x", node, group,
                       ack_sent[node][group], psn));
      end
      ack_sent_valid[node][group] = 1'b1;
      ack_sent[node][group] = psn;
    end else begin
      bitmap_t bitmap;
      bitmap = frame.bitmap();
      for (int i = 0; i < BLOCK_PSNS; i++) begin
        if (bitmap[i] && !subtree_missing(node, group, psn + psn_t'(i))) begin
          fail($sformatf("node %0d NACKs PSN 0x%06x that its whole subtree holds", node,
                         psn + psn_t'(i)));
        end
      end
    end
  endfunction

  // First PSN from the prefix that is neither completed nor known to be released at the
  // node. A released PSN may pass the base before its LOST record is written.
  function psn_t complete_up_to(input int unsigned node, input int unsigned group);
    psn_t psn;
    psn = prefix[node][group];
    if (lost_floor_valid[node][group] && psn_offset(psn, lost_floor[node][group]) < 32'h80_0000) begin
      psn = lost_floor[node][group];
    end
    for (int i = 0; i < 2 * int'(WINDOW_PSNS); i++) begin
      if (!record_status.exists(key_node(node, group, psn)) &&
          !release_seen_at.exists(key_node(node, group, psn))) break;
      psn++;
    end
    return psn;
  endfunction

  // Highest ACK offset that the subtree of node may report, over its live members or,
  // with every set, over all of them. The subtree is walked from a list rather than by
  // recursion, because a recursive method called from a clocked process makes the
  // ordering of the NBA region in Verilator grow past the memory of the machine.
  function int unsigned ack_bound(input int unsigned node, input int unsigned group, input bit every);
    int unsigned bound;
    int unsigned limit;
    int unsigned pending[$];
    bound = 32'hFFFF_FFFF;
    pending.push_back(node);
    while (pending.size() != 0) begin
      int unsigned member_node;
      member_node = pending.pop_front();
      if (based[member_node][group]) begin
        limit = off(group, complete_up_to(member_node, group));
        if (limit < bound) bound = limit;
        limit = off(group, consumer[member_node][group]) + entries(member_node, group) - WINDOW_PSNS;
        if (limit < bound) bound = limit;
      end
      for (int unsigned n = 1; n < nodes; n++) begin
        if (parent[n][group] == int'(member_node) && member[n][group] && (live[n][group] || every)) begin
          pending.push_back(n);
        end
      end
      if (virtual_parent[group] == int'(member_node)) begin
        for (int c = 0; c < VIRTUAL_CHILDREN; c++) begin
          if (virtual_used[group][c]) begin
            limit = virtual_known[group][c] ? off(group, virtual_ack[group][c]) : 0;
            if (limit < bound) bound = limit;
          end
        end
      end
    end
    return bound;
  endfunction

  // Walked from a list for the same reason as ack_bound
  function bit subtree_missing(input int unsigned node, input int unsigned group, input psn_t psn);
    int unsigned pending[$];
    pending.push_back(node);
    while (pending.size() != 0) begin
      int unsigned member_node;
      longint unsigned key;
      member_node = pending.pop_front();
      key = key_node(member_node, group, psn);
      if (!based[member_node][group] || !record_status.exists(key) ||
          record_cycle[key] + NACK_GRACE_CYCLES > cycle) begin
        return 1'b1;
      end
      if (virtual_parent[group] == int'(member_node)) return 1'b1;
      for (int unsigned n = 1; n < nodes; n++) begin
        if (parent[n][group] == int'(member_node) && member[n][group]) pending.push_back(n);
      end
    end
    return 1'b0;
  endfunction

  // FRAMES DELIVERED TO A NODE
  function void on_deliver(input int unsigned node, input sal_tb_frame frame,
                           input longint unsigned start_cycle);
    int unsigned group;
    psn_t psn;
    if (trace) $display("cycle %0d: node %0d gets %s", cycle, node, frame.describe());
    if (frame.corrupt || frame.bad_status || !frame.is_transport() || frame.opcode() > 7) return;
    group = frame.group();
    if (group >= GROUPS) return;
    if (node == 0 ? !enabled[group] : !member[node][group]) begin
      dropped_group[node]++;
      return;
    end
    begin
      int unsigned opcode;
      opcode = frame.opcode();
      received[node][opcode] = received[node][opcode] + 1;
    end
    psn = frame.psn();
    if (node == 0) begin
      if (!enabled[group]) return;
      if (frame.opcode() == OPC_ACK && psn_offset(psn, cum_ack[group]) < 32'h80_0000) acks_old[group]++;
      if (frame.opcode() == OPC_ACK && off(group, psn) > off(group, cum_ack[group]) &&
          off(group, psn) <= off(group, data_next[group])) begin
        cum_ack[group] = psn;
      end
      // PARTIAL is taken from every ACK in [c, n]
      if (frame.opcode() == OPC_ACK && off(group, psn) >= off(group, cum_ack[group]) &&
          off(group, psn) <= off(group, data_next[group])) begin
        root_partial[group] = frame.flags()[2];
        if (frame.flags()[2]) partial_acks[group]++;
      end
      if (frame.opcode() == OPC_ACK) update_settled(group);
      if (frame.opcode() == OPC_NACK) begin
        bitmap_t bitmap;
        bitmap = frame.bitmap();
        for (int i = 0; i < BLOCK_PSNS; i++) begin
          if (bitmap[i]) nacked[key_source(group, psn + psn_t'(i))] = 1'b1;
        end
      end
      return;
    end
    if (!member[node][group]) return;
    if (frame.opcode() == OPC_ACK && virtual_parent[group] == int'(node) && frame.child() < VIRTUAL_CHILDREN &&
        frame.src_ip() == virtual_child_ip(frame.child())) begin
      virtual_known[group][frame.child()] = 1'b1;
      virtual_ack[group][frame.child()] = psn;
    end
    // A join takes its base from a frame that started after the enable
    if (start_cycle <= enable_cycle[node][group]) return;
    if (!based[node][group] && (frame.opcode() == OPC_DATA || frame.opcode() == OPC_SYNC)) begin
      based[node][group] = 1'b1;
      base[node][group] = psn;
      prefix[node][group] = psn;
      if (psn_offset(consumer[node][group], psn) < 32'h80_0000) consumer[node][group] = psn;
    end
    if (frame.opcode() == OPC_CONFIRM && frame.flags()[0] && based[node][group]) begin
      bitmap_t bitmap;
      bitmap = frame.bitmap();
      for (int i = 0; i < BLOCK_PSNS; i++) begin
        if (bitmap[i]) release_seen_at[key_node(node, group, psn + psn_t'(i))] = 1'b1;
      end
    end
    // SWEEP PROOF
    // The source sent p only once floor64(c) passed p - 512, so every PSN before
    // floor64(p) - 448 is released. SYNC s stands for a segment at s - 1.
    if ((frame.opcode() == OPC_DATA || frame.opcode() == OPC_REPAIR) && based[node][group]) begin
      note_released(node, group, block_base(psn) - psn_t'(WINDOW_PSNS - BLOCK_PSNS));
    end
    if (frame.opcode() == OPC_SYNC && based[node][group] && psn != base[node][group]) begin
      note_released(node, group, block_base(psn - 1'b1) - psn_t'(WINDOW_PSNS - BLOCK_PSNS));
    end
    if (frame.opcode() == OPC_DATA || frame.opcode() == OPC_REPAIR) begin
      longint unsigned key;
      key = key_node(node, group, psn);
      if (!delivered.exists(key)) delivered[key] = 8'h0;
      delivered[key][frame.opcode()-1] = 1'b1;
      if (!may_refuse(node, group, psn)) delivered_within[key] = 1'b1;
    end
  endfunction

  function void note_released(input int unsigned node, input int unsigned group, input psn_t floor);
    if (!lost_floor_valid[node][group] || psn_before(lost_floor[node][group], floor)) begin
      lost_floor_valid[node][group] = 1'b1;
      lost_floor[node][group] = floor;
    end
  endfunction

  // A PSN may complete as LOST once the node has a proof of its release
  function bit proven_released(input int unsigned node, input int unsigned group, input psn_t psn);
    if (release_seen_at.exists(key_node(node, group, psn))) return 1'b1;
    return lost_floor_valid[node][group] && psn_before(psn, lost_floor[node][group]);
  endfunction

  // The ring limit L: consumer PSN plus ring entries
  function bit beyond_limit(input int unsigned node, input int unsigned group, input psn_t psn);
    int unsigned ahead;
    ahead = psn_offset(consumer[node][group], psn);
    return ahead >= entries(node, group) && ahead < 32'h80_0000;
  endfunction

  // A segment at or beyond the ring limit is refused and stays missing. The node may
  // still hold the consumer PSN from before the last doorbell write.
  function bit may_refuse(input int unsigned node, input int unsigned group, input psn_t psn);
    int unsigned ahead;
    if (beyond_limit(node, group, psn)) return 1'b1;
    ahead = psn_offset(consumer_before[node][group], psn);
    return cycle < consumer_cycle[node][group] + NACK_GRACE_CYCLES && ahead >= entries(node, group) &&
           ahead < 32'h80_0000;
  endfunction

  // DATA that the testbench sent in place of the source
  function void note_sent(input int unsigned group, input psn_t psn);
    ever_sent[key_group(group, psn)] = 1'b1;
    if (off(group, psn) >= off(group, data_next[group])) data_next[group] = psn + 1'b1;
  endfunction

  // PER-NODE END CHECK
  // For tests whose nodes lose different PSNs; the live flag is not consulted.
  function int unsigned lost_records(input int unsigned node, input int unsigned group);
    int unsigned lost;
    lost = 0;
    if (!based[node][group]) return 0;
    for (psn_t psn = base[node][group]; psn != prefix[node][group]; psn++) begin
      if (record_status[key_node(node, group, psn)] == 8'd2) lost++;
    end
    return lost;
  endfunction

  function void node_check(input int unsigned node, input int unsigned group, input int unsigned lost_expected);
    checks++;
    if (!member[node][group] || !based[node][group]) begin
      fail($sformatf("node %0d group %0d is not a member with a base at the end", node, group));
      return;
    end
    if (prefix[node][group] != data_next[group]) begin
      fail($sformatf("node %0d group %0d completed up to 0x%06x, source sent up to 0x%06x", node, group,
                     prefix[node][group], data_next[group]));
    end
    if (lost_records(node, group) != lost_expected) begin
      fail($sformatf("node %0d group %0d completed %0d PSNs as LOST, expected %0d", node, group,
                     lost_records(node, group), lost_expected));
    end
  endfunction

  // END OF RUN
  // Every based member holds one record for every PSN from its base to the next PSN.
  function void final_check(input int unsigned group, input int unsigned lost_expected);
    int unsigned lost;
    for (int unsigned n = 1; n < nodes; n++) begin
      if (!member[n][group] || !live[n][group]) continue;
      checks++;
      if (!based[n][group]) begin
        fail($sformatf("node %0d group %0d never took a base", n, group));
        continue;
      end
      if (prefix[n][group] != data_next[group]) begin
        fail($sformatf("node %0d group %0d completed up to 0x%06x, source sent up to 0x%06x", n, group,
                       prefix[n][group], data_next[group]));
      end
      lost = 0;
      for (psn_t psn = base[n][group]; psn != prefix[n][group]; psn++) begin
        if (record_status[key_node(n, group, psn)] == 8'd2) lost++;
      end
      if (lost != lost_expected) begin
        fail($sformatf("node %0d group %0d completed %0d PSNs as LOST, expected %0d", n, group, lost,
                       lost_expected));
      end
    end
  endfunction
endclass
