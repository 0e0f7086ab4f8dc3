// Repairs per distinct lost PSN in the reference tree with 1 % independent loss
// of the source's frames at every receiver. The 16 groups run at once with the
// feed of the repair test, and each group is one independent stretch for the
// bound. Needs the tasks of the repair test.
localparam int unsigned REPAIR_LOSS_SEGMENTS = 64;  // per group, +SEGMENTS=<n>
localparam int unsigned REPAIR_LOSS_PPM = 10_000;
localparam real REPAIR_LOSS_TARGET = 1.1;

task automatic test_repair_loss();
  psn_t first[GROUPS];
  int unsigned segments;
  int unsigned distinct[GROUPS];
  int unsigned repairs[GROUPS];
  int unsigned distinct_total;
  int unsigned repairs_total;
  int unsigned lost_frames;
  real repair_counts[$];
  real lost_counts[$];
  real per_psn;
  real half_width;

  setup(REPAIR_RECEIVERS, 64'd2_000_000, 64'd5252);
  start();
  repair_open_groups(first);
  network.tracking = 1'b1;
  network.set_loss(seed ^ 64'h0BAD_5EED, 1, REPAIR_RECEIVERS, REPAIR_LOSS_PPM);

  segments = REPAIR_LOSS_SEGMENTS;
  if ($value$plusargs("SEGMENTS=%d", segments)) $display("repair loss: %0d segments per group from the command line", segments);
  repair_feed(segments);
  wait (repair_feeds_open == 0);
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd500_000);
  network.clear_loss();
  for (int g = 0; g < GROUPS; g++) model.final_check(g, 0);

  // PER GROUP
  distinct_total = 0;
  repairs_total = 0;
  for (int g = 0; g < GROUPS; g++) begin
    distinct[g] = 0;
    repairs[g] = 0;
    for (int i = 0; i < int'(segments); i++) begin
      psn_t psn;
      longint unsigned key;
      bit lost;
      psn = psn_add(first[g], i);
      lost = 1'b0;
      for (int n = 1; n < int'(nodes); n++) lost |= network.lost_cycle.exists(network.key_port(n, g, psn));
      if (lost) distinct[g]++;
      key = network.key_psn(g, psn);
      if (network.repairs_sent.exists(key)) repairs[g] += network.repairs_sent[key];
    end
    distinct_total += distinct[g];
    repairs_total += repairs[g];
    repair_counts.push_back(real'(repairs[g]));
    lost_counts.push_back(real'(distinct[g]));
    $display("repair loss: group %0d, %0d distinct PSNs lost, %0d repairs", g, distinct[g], repairs[g]);
  end
  lost_frames = 0;
  for (int n = 1; n < int'(nodes); n++) lost_frames += network.random_drops[n];
  sal_tb_stats::ratio_bound(repair_counts, lost_counts, per_psn, half_width);

  $display("repair loss: reference tree of %0d receivers, 1 %% loss of the source's frames at each, hop delay %0d ns",
           receivers, network.hop_delay * CYCLE_PS / 1000);
  $display("repair loss: %0d groups of %0d PSNs, %0d-byte segments, one per group every %0d ns", GROUPS, segments,
           REPAIR_LENGTH, repair_ns(64'(repair_period())));
  $display("repair loss: %0d frames lost, %0d distinct PSNs lost, %0d repairs, %0.3f per lost PSN, 95 %% upper bound %0.3f (target at most %0.1f)",
           lost_frames, distinct_total, repairs_total, per_psn, per_psn + half_width, REPAIR_LOSS_TARGET);
  for (int n = 1; n < 6; n++) $display("repair loss: aggregator %0d peak queue %0d bytes", n, network.peak_bytes[n]);
  $display("repair loss: %0d us simulated", cycle / CYCLES_PER_US);

  // The bound is the ratio of the totals plus t times its standard error over
  // the groups (ratio estimator, t with one degree fewer than the groups)
  check(distinct_total > 0 && per_psn + half_width <= REPAIR_LOSS_TARGET,
        $sformatf("repair loss: %0.3f repairs per distinct lost PSN, 95 %% upper bound %0.3f", per_psn,
                  per_psn + half_width));
  finish();
endtask
