// Loss bursts that cross the PSN wrap, upstream of a three-level tree and at single nodes.
localparam int unsigned WRAP_BURST_LENGTH = 256;
localparam int unsigned WRAP_BURST_SEGMENTS = 300;
localparam psn_t WRAP_BURST_START = 24'hFF_FF60;

// Error and drop counters that a loss burst must leave at zero
task automatic wrap_burst_quiet(input int node);
  stat_e quiet[$] = '{ST_DROP_MAC_STATUS, ST_DROP_RUNT, ST_DROP_OVERSIZE, ST_DROP_ETHERTYPE, ST_DROP_IP_VERSION,
                      ST_DROP_FRAGMENT, ST_DROP_IP_CHECKSUM, ST_DROP_PROTOCOL, ST_DROP_LENGTH, ST_DROP_UDP_PORT,
                      ST_DROP_DST_MAC, ST_DROP_DST_IP, ST_DROP_OPCODE, ST_DROP_BAD_LEN,
                      ST_OUT_OF_WINDOW, ST_RING_FULL, ST_LOST, ST_CHILD_DROP, ST_CHILD_BAD_IP, ST_ACK_IGNORED,
                      ST_RELEASED_ERROR, ST_BEYOND_NEXT_ERROR, ST_UNALIGNED, ST_ACK_ERROR, ST_AXI_ERROR};
  foreach (quiet[i]) stat_expect(node, quiet[i], 0);
  // A leaf's ACK can reach its parent before the parent's group is enabled.
  stat_expect(node, ST_DROP_GROUP, model.dropped_group[node]);
endtask

// Drops DATA psn on its way to one node, or to the whole group with node -1
function automatic void wrap_burst_drop(input int node, input psn_t first, input int unsigned count,
                                        ref int unsigned missed[NODES]);
  for (int unsigned i = 0; i < count; i++) begin
    void'(network.add_rule(sal_tb_rule::DROP, 0, node, OPC_DATA, 0, longint'(psn_add(first, i)), 1, 1));
  end
  for (int n = 1; n < int'(nodes); n++) if (node < 0 || node == n) missed[n] += count;
endfunction

function automatic bit wrap_burst_seen(input int src, input int opcode, input psn_t psn, input int released);
  foreach (network.sent_log[i]) begin
    if (network.sent_log[i].src_node == src && int'(network.sent_log[i].opcode()) == opcode &&
        network.sent_log[i].psn() == psn &&
        (released < 0 || int'(network.sent_log[i].flags() & 1) == released)) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_wrap_burst();
  int unsigned missed[NODES];
  int unsigned repairs;

  setup(7, 64'd3_000_000, 64'd1101);
  start();
  network.log_on = 1'b1;

  // root 1, nodes 2 and 3 at level 2, leaves 4 and 5 under 2, leaves 6 and 7 under 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 2;
  parent_of[6] = 3;
  parent_of[7] = 3;
  open_group(0, WRAP_BURST_START, WRAP_BURST_LENGTH, 1);

  // LOSSES
  // The group loses 0xFFFFF0 to 0x000003. Leaf 5 and node 3 lose the PSNs after it and
  // leaf 7 the ones before, so every node but the root sees a longer burst across the wrap.
  for (int n = 0; n < NODES; n++) missed[n] = 0;
  wrap_burst_drop(-1, 24'hFF_FFF0, 20, missed);
  wrap_burst_drop(5, 24'h00_0004, 8, missed);
  wrap_burst_drop(7, 24'hFF_FFE8, 8, missed);
  wrap_burst_drop(3, 24'h00_000C, 4, missed);

  stream(0, WRAP_BURST_SEGMENTS);
  wait_done(0, 64'd2_500_000);
  model.final_check(0, 0);

  // Every lost PSN is completed once, by a REPAIR.
  for (int n = 1; n < int'(nodes); n++) begin
    check(model.records_repair[n] == missed[n],
          $sformatf("node %0d completed %0d PSNs by REPAIR, it missed %0d", n, model.records_repair[n], missed[n]));
  end
  stat_read(0, ST_TX_REPAIR, repairs);
  $display("wrap_burst: %0d repairs sent for %0d PSNs lost somewhere", repairs, 20 + 8 + 8 + 4);
  check(repairs >= 40, $sformatf("%0d repairs for 40 lost PSNs", repairs));

  // Both blocks of the burst were asked for and confirmed, with aligned bases.
  check(wrap_burst_seen(1, OPC_NACK, 24'hFF_FFC0, -1), "the root never NACKs block 0xFFFFC0");
  check(wrap_burst_seen(1, OPC_NACK, 24'h00_0000, -1), "the root never NACKs block 0x000000");
  check(wrap_burst_seen(0, OPC_CONFIRM, 24'hFF_FFC0, 0), "the source never confirms block 0xFFFFC0");
  check(wrap_burst_seen(0, OPC_CONFIRM, 24'h00_0000, 0), "the source never confirms block 0x000000");
  for (int n = 0; n < int'(nodes); n++) wrap_burst_quiet(n);
  finish();
endtask
