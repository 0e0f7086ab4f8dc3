// A loss-free stream at line rate through a three-level tree draws no tail probe,
// during the stream or after its last segment.
localparam int unsigned STREAM_PROBES_LENGTH = 512;
localparam int unsigned STREAM_PROBES_SEGMENTS = 800;

task automatic test_stream_probes();
  psn_t first;
  int unsigned value;

  setup(7, 64'd2_000_000, 64'd3303);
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
  first = psn_t'(random.next32());
  open_group(0, first, STREAM_PROBES_LENGTH, 1);
  stream(0, STREAM_PROBES_SEGMENTS);
  wait_done(0, 64'd1_500_000);

  // Two tail intervals after the end, the group is still fully acknowledged without a probe.
  wait_cycles(100 * CYCLES_PER_US);
  model.final_check(0, 0);
  stat_expect(0, ST_TAIL_PROBE, 0);
  stat_expect(0, ST_TX_SYNC, 0);
  check(network.logged(0, OPC_SYNC, -1) == 0, "the source sent a SYNC");
  reg_expect(0, group_reg(0, G_STATUS_A), 32'hFF_FFFF, 32'(model.data_next[0]), "cumulative ACK at the next PSN");
  stat_read(0, ST_RX_ACK, value);
  $display("stream_probes: %0d segments, %0d ACKs at the source", STREAM_PROBES_SEGMENTS, value);
  // Short segments at line rate may find no receive-buffer slot and be repaired.
  for (int n = 1; n < int'(nodes); n++) expect_clean(n, 1'b1);
  expect_clean(0, 1'b1);
  finish();
endtask
