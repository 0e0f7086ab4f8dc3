// Every receive drop reason, each from a frame built to fail exactly one check.
localparam int unsigned RX_DROPS_LENGTH = 200;

int unsigned rx_drops_count_before[STATS];
int unsigned rx_drops_count_after[STATS];
psn_t        rx_drops_first;
psn_t        rx_drops_other;
psn_t        rx_drops_third;

function automatic sal_tb_frame rx_drops_data(input psn_t psn);
  return source_frame(0, OPC_DATA, psn, '0, 0);
endfunction

// Control frame from the source to the node itself
function automatic sal_tb_frame rx_drops_unicast(input int node, input int unsigned opcode, input int unsigned group,
                                        input int unsigned payload_bytes);
  byte unsigned payload[$];
  for (int unsigned i = 0; i < payload_bytes; i++) payload.push_back(8'(i));
  return sal_tb_frame::build(node_mac(0), node_mac(node), node_ip(0), node_ip(node), UDP_PORT_DEFAULT, 8'd64,
                             opcode, 0, group, 0, 0, rx_drops_first, '0, payload);
endfunction

// Every PSN from the window base to floor64(p) - 448 is completed LOST, one
// record each, and p is taken, because p lies below the ring limit.
task automatic rx_drops_beyond_window(input int unsigned group, input psn_t first, input psn_t base,
                                      input int unsigned held, input int unsigned lost_before);
  psn_t far;
  psn_t new_base;
  int unsigned lost;
  far = first + psn_t'(700);
  new_base = block_base(far) - psn_t'(448);
  if (held == 0) begin
    model.note_sent(group, first);
    network.inject(1, source_frame(group, OPC_DATA, first, '0, 0), 0);
    wait_cycles(600);
  end
  lost = psn_offset(base, new_base);
  stats_read(1, rx_drops_count_before);
  for (int i = 1; i <= 700; i++) model.note_sent(group, psn_add(first, i));
  network.inject(1, source_frame(group, OPC_DATA, far, '0, 0), 0);
  wait_cycles(20000);
  stats_read(1, rx_drops_count_after);
  rx_drops_delta(1, ST_OUT_OF_WINDOW, 1, $sformatf("group %0d segment beyond the window", group));
  rx_drops_delta(1, ST_LOST, lost, $sformatf("group %0d PSNs released by the window", group));
  check(model.records_lost[1] - lost_before == lost, $sformatf("group %0d: %0d LOST records, expected %0d",
                                                              group, model.records_lost[1] - lost_before, lost));
  check(model.prefix[1][group] == new_base, $sformatf("group %0d completed up to 0x%06x, expected 0x%06x",
                                                     group, model.prefix[1][group], new_base));
endtask

// A segment at the consumer limit and beyond the window first completes the
// released PSNs below the limit as LOST and is then refused as RING_FULL.
task automatic rx_drops_limit_and_window(input int unsigned group, input psn_t first, input psn_t far,
                                         input string what);
  psn_t new_base;
  int unsigned lost;
  int unsigned lost_before;
  new_base = block_base(far) - psn_t'(448);
  lost = psn_offset(first + 1'b1, new_base);
  lost_before = model.records_lost[1];
  stats_read(1, rx_drops_count_before);
  for (int i = 1; i <= int'(psn_offset(first, far)); i++) model.note_sent(group, psn_add(first, i));
  network.inject(1, source_frame(group, OPC_DATA, far, '0, 0), 0);
  wait_cycles(20000);
  stats_read(1, rx_drops_count_after);
  rx_drops_delta(1, ST_RING_FULL, 1, what);
  rx_drops_delta(1, ST_OUT_OF_WINDOW, 1, what);
  rx_drops_delta(1, ST_LOST, lost, what);
  check(model.records_lost[1] - lost_before == lost, $sformatf("%s: %0d LOST records, expected %0d",
                                                              what, model.records_lost[1] - lost_before, lost));
  check(model.prefix[1][group] == new_base, $sformatf("%s: completed up to 0x%06x, expected 0x%06x",
                                                     what, model.prefix[1][group], new_base));
endtask

// Sends one frame and checks that exactly one counter moved
task automatic rx_drops_expect_drop(input int node, input sal_tb_frame frame, input stat_e stat, input string what);
  stats_read(node, rx_drops_count_before);
  network.inject(node, frame, 0);
  wait_cycles(400);
  stats_read(node, rx_drops_count_after);
  for (int s = int'(ST_RX_DATA); s < int'(STATS); s++) begin
    int unsigned expected;
    stat_e counter;
    counter = stat_e'(s);
    expected = rx_drops_count_before[s] + (s == int'(stat) ? 1 : 0);
    checks++;
    if (rx_drops_count_after[s] != expected) begin
      fail($sformatf("%s: node %0d counter %s moved from %0d to %0d, expected %0d", what, node,
                     counter.name(), rx_drops_count_before[s], rx_drops_count_after[s], expected));
    end
  end
endtask

task automatic rx_drops_delta(input int node, input stat_e stat, input int unsigned expected, input string what);
  checks++;
  if (rx_drops_count_after[stat] - rx_drops_count_before[stat] != expected) begin
    fail($sformatf("%s: node %0d counter %s moved by %0d, expected %0d", what, node, stat.name(),
                   rx_drops_count_after[stat] - rx_drops_count_before[stat], expected));
  end
endtask

task automatic rx_drops_validation_drops(input int node);
  sal_tb_frame frame;
  psn_t psn;
  psn = rx_drops_first + 1'b1;

  frame = rx_drops_data(psn);
  frame.bad_status = 1'b1;
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_MAC_STATUS, "MAC status");

  // bad status wins over every later check
  frame = rx_drops_data(psn);
  frame.bytes = frame.bytes[0:59];
  frame.bad_status = 1'b1;
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_MAC_STATUS, "runt with bad status");

  frame = rx_drops_data(psn);
  frame.bytes = frame.bytes[0:62];
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_RUNT, "runt");

  frame = rx_drops_data(psn);
  for (int i = 0; i < 4112 - RX_DROPS_LENGTH; i++) frame.bytes.push_back(8'h5A);
  frame.put(16, 2, 64'(50 + 4112));
  frame.put(38, 2, 64'(30 + 4112));
  frame.put(52, 2, 64'd4112);
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_OVERSIZE, "oversize");

  frame = rx_drops_data(psn);
  frame.put(12, 2, 64'h86DD);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_ETHERTYPE, "EtherType");

  // EtherType comes before the checksum
  frame = rx_drops_data(psn);
  frame.put(12, 2, 64'h0806);
  frame.put(24, 2, 64'h1234);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_ETHERTYPE, "EtherType with a bad checksum");

  frame = rx_drops_data(psn);
  frame.put(14, 1, 64'h46);
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_IP_VERSION, "IHL 6");

  frame = rx_drops_data(psn);
  frame.put(14, 1, 64'h65);
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_IP_VERSION, "version 6");

  frame = rx_drops_data(psn);
  frame.put(20, 2, 64'h2000);
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_FRAGMENT, "MF set");

  frame = rx_drops_data(psn);
  frame.put(20, 2, 64'h4010);
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_FRAGMENT, "fragment offset");

  frame = rx_drops_data(psn);
  frame.put(24, 2, 64'(frame.get(24, 2) ^ 32'h0100));
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_IP_CHECKSUM, "checksum");

  // checksum comes before the UDP port
  frame = rx_drops_data(psn);
  frame.put(24, 2, 64'(frame.get(24, 2) ^ 32'h0001));
  frame.put(36, 2, 64'h1234);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_IP_CHECKSUM, "checksum with a bad port");

  frame = rx_drops_data(psn);
  frame.put(23, 1, 64'd6);
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_PROTOCOL, "protocol");

  frame = rx_drops_data(psn);
  frame.put(16, 2, 64'(frame.get(16, 2) + 16));
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_LENGTH, "IP length");

  frame = rx_drops_data(psn);
  frame.put(38, 2, 64'(frame.get(38, 2) - 16));
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_LENGTH, "UDP length");

  frame = rx_drops_data(psn);
  frame.put(52, 2, 64'(RX_DROPS_LENGTH - 16));
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_LENGTH, "payload length");

  frame = rx_drops_data(psn);
  frame.short_keep_beat = 2;
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_LENGTH, "partial tkeep before tlast");

  frame = rx_drops_data(psn);
  frame.put(36, 2, 64'h1235);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_UDP_PORT, "UDP port");

  frame = rx_drops_data(psn);
  frame.put(0, 6, 64'h02_00_00_00_01_63);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_DST_MAC, "unicast MAC of another node");

  frame = rx_drops_data(psn);
  frame.put(0, 6, 64'(mcast_mac(group_ip(9))));
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_DST_MAC, "group MAC of another group");

  frame = rx_drops_data(psn);
  frame.put(0, 6, 64'(node_mac(node)));
  frame.put(30, 4, 64'(node_ip(9)));
  frame.fix_checksum();
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_DST_IP, "unicast IP of another node");

  frame = rx_drops_unicast(node, OPC_SYNC, 5, 0);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_GROUP, "disabled group");

  frame = rx_drops_unicast(node, 7, 0, 0);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_OPCODE, "opcode 7");

  frame = rx_drops_unicast(node, 0, 0, 0);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_OPCODE, "opcode 0");

  frame = rx_drops_unicast(node, node == 0 ? OPC_ACK : OPC_SYNC, 0, 16);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(node, frame, ST_DROP_BAD_LEN, "control frame with payload");
endtask

task automatic test_rx_drops();
  byte unsigned empty[$];
  sal_tb_frame frame;

  setup(1, 64'd1_000_000, 64'd303);
  start();
  rx_drops_first = psn_t'(random.next32());

  // The receiver has group 0 and a source that only the testbench plays. The
  // source design gets group 0 too, so that ACKs and NACKs reach a configured group.
  plan_tree();
  receiver_ring_log2 = 10;
  receiver_group(1, 0, rx_drops_first, 1'b0);
  consumer_hold[1][0] = 1'b1;
  source_ring_log2[0] = 12;
  source_group(0, rx_drops_first, RX_DROPS_LENGTH, 1);
  producer_on = 1'b0;
  for (int i = 0; i < 2048; i++) begin
    model.ring_write(0, psn_add(rx_drops_first, i), salt_for(0, psn_add(rx_drops_first, i)));
  end
  model.set_producer(0, psn_add(rx_drops_first, 2048));
  rx_drops_other = psn_t'(random.next32());
  receiver_group(1, 1, rx_drops_other, 1'b0);
  consumer_hold[1][1] = 1'b1;
  source_ring_log2[1] = 12;
  source_group(1, rx_drops_other, RX_DROPS_LENGTH, 1);
  for (int i = 0; i < 2048; i++) begin
    model.ring_write(1, psn_add(rx_drops_other, i), salt_for(1, psn_add(rx_drops_other, i)));
  end
  model.set_producer(1, psn_add(rx_drops_other, 2048));
  rx_drops_third = psn_t'(random.next32());
  receiver_ring_log2 = 9;
  receiver_group(1, 2, rx_drops_third, 1'b0);
  consumer_hold[1][2] = 1'b1;
  source_ring_log2[2] = 12;
  source_group(2, rx_drops_third, RX_DROPS_LENGTH, 1);
  for (int i = 0; i < 2048; i++) begin
    model.ring_write(2, psn_add(rx_drops_third, i), salt_for(2, psn_add(rx_drops_third, i)));
  end
  model.set_producer(2, psn_add(rx_drops_third, 2048));

  // VALIDATION, IN COUNTER ORDER
  rx_drops_validation_drops(1);

  // The source design takes only NACK and ACK.
  frame = rx_drops_data(rx_drops_first);
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(0, frame, ST_DROP_OPCODE, "DATA into the source");
  frame = rx_drops_unicast(0, OPC_ACK, 0, 0);
  frame.bad_status = 1'b1;
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(0, frame, ST_DROP_MAC_STATUS, "source MAC status");
  frame = rx_drops_unicast(0, OPC_ACK, 0, 0);
  frame.put(24, 2, 64'(frame.get(24, 2) ^ 32'h0010));
  frame.corrupt = 1'b1;
  rx_drops_expect_drop(0, frame, ST_DROP_IP_CHECKSUM, "source checksum");

  // SEGMENT OUTCOMES
  stats_read(1, rx_drops_count_before);
  model.note_sent(0, rx_drops_first);
  network.inject(1, rx_drops_data(rx_drops_first), 0);
  wait_cycles(600);
  network.inject(1, rx_drops_data(rx_drops_first), 0);
  network.inject(1, source_frame(0, OPC_REPAIR, rx_drops_first, '0, 0), 0);
  wait_cycles(600);
  stats_read(1, rx_drops_count_after);
  rx_drops_delta(1, ST_RX_DATA, 2, "segment and duplicate");
  rx_drops_delta(1, ST_RX_REPAIR, 1, "repair of a placed segment");
  rx_drops_delta(1, ST_DUPLICATE, 2, "duplicates");
  check(model.prefix[1][0] == rx_drops_first + 1'b1, "first segment not completed");

  // At the consumer limit: the consumer stays at the start, so PSN start + 1024
  // lies at the limit and beyond the window. The released PSNs are swept first.
  rx_drops_limit_and_window(0, rx_drops_first, rx_drops_first + psn_t'(1 << 10), "segment at the consumer limit");

  // CONTROL OUTCOMES
  stats_read(1, rx_drops_count_before);
  network.inject(1, source_frame(0, OPC_CONFIRM, block_base(rx_drops_first) + psn_t'(3), 64'h1, 0), 0);
  wait_cycles(600);
  stats_read(1, rx_drops_count_after);
  rx_drops_delta(1, ST_UNALIGNED, 1, "CONFIRM with an unaligned base");

  stats_read(1, rx_drops_count_before);
  network.inject(1, child_frame(1, 2, 0, OPC_ACK, rx_drops_first, '0), 0);
  wait_cycles(600);
  stats_read(1, rx_drops_count_after);
  rx_drops_delta(1, ST_CHILD_BAD_IP, 1, "ACK from a child that is not configured");

  stats_read(0, rx_drops_count_before);
  frame = sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64,
                              OPC_NACK, 0, 0, 0, 1, block_base(rx_drops_first) + psn_t'(5), 64'h1, empty);
  network.inject(0, frame, 0);
  wait_cycles(600);
  stats_read(0, rx_drops_count_after);
  rx_drops_delta(0, ST_UNALIGNED, 1, "NACK with an unaligned base into the source");

  // Beyond the window, in group 0 after the steps above and in group 1 straight after
  // its first segment
  // Group 0 was swept to its new base above; software catches up first, so
  // its next segment beyond the window lies below the ring limit.
  rx_drops_first = model.prefix[1][0];
  reg_write(1, group_reg(0, G_DOORBELL), 32'(rx_drops_first));
  model.set_consumer(1, 0, rx_drops_first);
  rx_drops_beyond_window(0, rx_drops_first, rx_drops_first, 1, model.records_lost[1]);
  rx_drops_beyond_window(1, rx_drops_other, rx_drops_other + 1'b1, 0, model.records_lost[1]);
  model.note_sent(2, rx_drops_third);
  network.inject(1, source_frame(2, OPC_DATA, rx_drops_third, '0, 0), 0);
  wait_cycles(600);
  rx_drops_limit_and_window(2, rx_drops_third, rx_drops_third + psn_t'(700),
                            "group 2 segment at the limit and beyond the window");

  finish();
endtask
