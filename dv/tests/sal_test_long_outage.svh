// A leaf's link is down in both directions while two groups stream, one with 512
// ring entries and one with 4,096, until the source has sent one and a half
// windows of each past the cut. The leaf recovers from the next segments.
localparam int unsigned LONG_OUTAGE_LENGTH = 256;
localparam int unsigned LONG_OUTAGE_SEGMENTS = 1800;
localparam int unsigned LONG_OUTAGE_MISSED = WINDOW_PSNS * 3 / 2;
localparam int unsigned LONG_OUTAGE_LEAF = 2;

task automatic test_long_outage();
  psn_t first[2];
  psn_t cut_at[2];
  psn_t healed_at[2];
  sal_tb_rule rules[$];
  longint unsigned healed;
  int unsigned beyond;
  int unsigned refused;
  int unsigned no_buffer;

  setup(2, 64'd1_500_000, 64'd1103);
  start();
  parent_of[1] = 0;
  parent_of[LONG_OUTAGE_LEAF] = 1;
  for (int n = 1; n <= 2; n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'd40);
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end
  for (int g = 0; g < 2; g++) begin
    first[g] = psn_t'(random.next32());
    receiver_ring_log2 = g == 0 ? 9 : 12;
    open_group(g, first[g], LONG_OUTAGE_LENGTH, 1);
    stream(g, LONG_OUTAGE_SEGMENTS);
  end
  wait_prefix(LONG_OUTAGE_LEAF, 0, psn_add(first[0], 200));

  // OUTAGE
  for (int g = 0; g < 2; g++) begin
    rules.push_back(network.add_rule(sal_tb_rule::DROP, 0, LONG_OUTAGE_LEAF, -1, g, -1, 1, 0));
    rules.push_back(network.add_rule(sal_tb_rule::DROP, LONG_OUTAGE_LEAF, 1, -1, g, -1, 1, 0));
    model.live[LONG_OUTAGE_LEAF][g] = 1'b0;
    // Writing the swept LOST records can fill the receive buffer, and a segment
    // dropped there completes as LOST once its release is confirmed.
    model.lost_allowed[LONG_OUTAGE_LEAF][g] = 1'b1;
    cut_at[g] = model.data_next[g];
  end
  for (int g = 0; g < 2; g++) wait_sent(g, cut_at[g] + psn_t'(LONG_OUTAGE_MISSED));
  foreach (rules[i]) network.retire(rules[i]);
  healed = cycle;
  for (int g = 0; g < 2; g++) begin
    healed_at[g] = model.data_next[g];
    $display("long_outage: group %0d link down from 0x%06x to 0x%06x, %0d PSNs", g, cut_at[g], healed_at[g],
             psn_offset(cut_at[g], healed_at[g]));
    check(psn_offset(cut_at[g], healed_at[g]) > WINDOW_PSNS, $sformatf("group %0d missed only %0d PSNs", g,
                                                                       psn_offset(cut_at[g], healed_at[g])));
  end

  // RECOVERY
  for (int g = 0; g < 2; g++) begin
    while (model.prefix[LONG_OUTAGE_LEAF][g] != model.data_next[g] || !model.settled[g] ||
           model.data_next[g] != target[g]) begin
      wait_cycles(64);
      if (cycle - healed > 64'd1_000_000) begin
        fail($sformatf("group %0d: the leaf completed only up to 0x%06x of 0x%06x", g,
                       model.prefix[LONG_OUTAGE_LEAF][g], model.data_next[g]));
        break;
      end
    end
    model.live[LONG_OUTAGE_LEAF][g] = 1'b1;
    wait_done(g, 64'd200_000);
    $display("long_outage: group %0d caught up %0d cycles after the link healed, %0d LOST", g, cycle - healed,
             model.lost_records(LONG_OUTAGE_LEAF, g));
    check(model.lost_records(LONG_OUTAGE_LEAF, g) >= 1, $sformatf("group %0d recovered without LOST records", g));
    model.node_check(1, g, 0);
    model.node_check(LONG_OUTAGE_LEAF, g, model.lost_records(LONG_OUTAGE_LEAF, g));
  end
  stat_read(LONG_OUTAGE_LEAF, ST_OUT_OF_WINDOW, beyond);
  stat_read(LONG_OUTAGE_LEAF, ST_RING_FULL, refused);
  stat_read(LONG_OUTAGE_LEAF, ST_DROP_NO_BUFFER, no_buffer);
  $display("long_outage: %0d segments beyond the window, %0d refused at the ring limit, %0d dropped for want of a buffer, %0d of them LOST",
           beyond, refused, no_buffer, model.lost_delivered[LONG_OUTAGE_LEAF]);
  check(beyond >= 1, "no segment counted beyond the window");
  check(model.lost_delivered[LONG_OUTAGE_LEAF] <= no_buffer,
        $sformatf("%0d delivered segments completed LOST, only %0d were dropped for want of a buffer",
                  model.lost_delivered[LONG_OUTAGE_LEAF], no_buffer));
  finish();
endtask
