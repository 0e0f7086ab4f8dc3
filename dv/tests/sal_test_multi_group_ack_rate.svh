// Sixteen groups at equal shares, so segments of one group are further apart than
// the quiet time. The root's ACKs per group must stay at about one per block plus
// two per ACK_INTERVAL, not one per segment.
localparam int unsigned MULTI_GROUP_ACK_RATE_LENGTH = 1024;
localparam int unsigned MULTI_GROUP_ACK_RATE_SEGMENTS = 96;

task automatic test_multi_group_ack_rate();
  psn_t first[GROUPS];
  longint unsigned began;
  longint unsigned intervals;
  int unsigned acks;
  int unsigned allowed;

  setup(1, 64'd800_000, 64'd1109);
  start();
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  network.log_on = 1'b1;
  plan_tree();
  for (int g = 0; g < GROUPS; g++) begin
    first[g] = psn_t'(random.next32());
    receiver_group(1, g, first[g], 1'b0);
    source_group(g, first[g], MULTI_GROUP_ACK_RATE_LENGTH, 1);
  end
  began = cycle;
  for (int g = 0; g < GROUPS; g++) stream(g, MULTI_GROUP_ACK_RATE_SEGMENTS);
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd1_500_000);
  wait_cycles(300 * CYCLES_PER_US);

  // At most one quiet-time or SYNC round and one interval ACK per ACK_INTERVAL,
  // and one ACK per block crossed, counted generously at both ends
  intervals = (cycle - began) / (64'(model.ack_interval_us) * CYCLES_PER_US) + 1;
  for (int g = 0; g < GROUPS; g++) begin
    acks = network.logged(1, OPC_ACK, g);
    allowed = (MULTI_GROUP_ACK_RATE_SEGMENTS + 63) / 64 + 1 + 2 * 32'(intervals) + 1;
    $display("multi_group_ack_rate: group %0d, %0d ACKs for %0d segments, %0d allowed", g, acks,
             MULTI_GROUP_ACK_RATE_SEGMENTS, allowed);
    check(acks <= allowed, $sformatf("group %0d: the root sent %0d ACKs for %0d segments, at most %0d allowed", g,
                                     acks, MULTI_GROUP_ACK_RATE_SEGMENTS, allowed));
    model.final_check(g, 0);
  end
  finish();
endtask
