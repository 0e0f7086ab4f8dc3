// Isolated single losses in the reference tree (the root at level 1, four
// aggregators at level 2 and sixteen leaves at level 3) at the default timing,
// alternately upstream of the group and at one receiver. All 16 groups run at
// once, each fed one short segment per full segment's line time, with a loss
// every REPAIR_SPACING_US in each group and the groups' losses staggered evenly
// in between, so one trial is over before the next of its group starts.
localparam int unsigned REPAIR_RECEIVERS = 21;
localparam int unsigned REPAIR_TRIALS = 608;         // +TRIALS=<n>, rounded up to a multiple of the groups
localparam int unsigned REPAIR_LENGTH = 64;          // payload bytes
localparam int unsigned REPAIR_SPACING_US = 100;     // between two losses of one group
localparam int unsigned REPAIR_LEAD = 16;            // PSNs before the first loss and after the last
localparam real REPAIR_SINGLE_TARGET = 0.99;
localparam int unsigned REPAIR_LATENCY_US = 100;
localparam real REPAIR_LATENCY_TARGET = 0.99;

function automatic void repair_plan_tree();
  parent_of[1] = 0;
  for (int n = 2; n <= 5; n++) parent_of[n] = 1;
  for (int n = 6; n <= 21; n++) parent_of[n] = 2 + (n - 6) / 4;
endfunction

// Line time of one full segment, which each group gets one short segment in
function automatic int unsigned repair_period();
  return (SEG_BYTES_MAX + HDR_BYTES + WIRE_OVERHEAD_BYTES) * LINE_COST_PER_BYTE / LINE_CREDIT_PER_CYCLE;
endfunction

// Every group of the tree with short segments
task automatic repair_open_groups(output psn_t first[GROUPS]);
  repair_plan_tree();
  for (int g = 0; g < GROUPS; g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], REPAIR_LENGTH, 1);
  end
endtask

int unsigned repair_feeds_open;  // groups still being fed

// One segment per group and period, the groups spread evenly over the period
task automatic repair_feed(input int unsigned segments);
  int unsigned period;
  period = repair_period();
  repair_feeds_open = GROUPS;
  for (int g = 0; g < GROUPS; g++) begin
    automatic int group = g;
    fork
      begin
        wait_cycles(period * 32'(group) / GROUPS);
        repeat (segments) begin
          stream(group, 1);
          wait_cycles(period);
        end
        repair_feeds_open--;
      end
    join_none
  end
endtask

function automatic longint repair_ns(input longint unsigned cycles);
  if (cycles == sal_tb_trials::NEVER) return -1;
  return longint'(cycles * CYCLE_PS / 1000);
endfunction

function automatic longint unsigned repair_percentile(input longint unsigned values[$], input real share);
  int index;
  values.sort();
  if (values.size() == 0) return 0;
  index = int'($ceil(share * real'(values.size()))) - 1;
  if (index < 0) index = 0;
  return values[index];
endfunction

task automatic test_repair();
  psn_t first[GROUPS];
  sal_tb_trials trials;
  int unsigned wanted;
  int unsigned per_group;
  int unsigned spacing;
  int unsigned segments;
  longint unsigned upstream_latency[$];
  longint unsigned local_latency[$];
  int unsigned upstream_trials;
  int unsigned upstream_single;
  int unsigned upstream_in_time;
  int unsigned local_in_time;
  int unsigned in_time;
  real single_lower;
  real within_lower;
  real upstream_lower;
  real local_lower;

  setup(REPAIR_RECEIVERS, 64'd2_000_000, 64'd5150);
  start();
  repair_open_groups(first);
  network.tracking = 1'b1;

  // ISOLATED LOSSES
  wanted = REPAIR_TRIALS;
  if ($value$plusargs("TRIALS=%d", wanted)) $display("repair: %0d trials from the command line", wanted);
  per_group = (wanted + GROUPS - 1) / GROUPS;
  spacing = (REPAIR_SPACING_US * CYCLES_PER_US + repair_period() - 1) / repair_period();
  trials = new(network);
  for (int i = 0; i < int'(per_group); i++) begin
    for (int g = 0; g < GROUPS; g++) begin
      int unsigned index;
      psn_t psn;
      index = REPAIR_LEAD + i * spacing + g * spacing / GROUPS;
      psn = psn_add(first[g], index);
      if ((i + g) % 2 == 1) begin
        trials.plan(g, psn, int'(random.range(1, REPAIR_RECEIVERS)));
      end else begin
        trials.plan(g, psn, -1);
      end
    end
  end
  segments = 2 * REPAIR_LEAD + per_group * spacing;
  repair_feed(segments);
  wait (repair_feeds_open == 0);
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd500_000);
  trials.evaluate();

  // RESULTS
  upstream_trials = 0;
  upstream_single = 0;
  upstream_in_time = 0;
  local_in_time = 0;
  for (int i = 0; i < int'(trials.size()); i++) begin
    bit upstream;
    bit on_time;
    upstream = trials.node[i] < 0;
    on_time = trials.latency[i] <= 64'(REPAIR_LATENCY_US * CYCLES_PER_US);
    if (upstream) begin
      upstream_trials++;
      upstream_latency.push_back(trials.latency[i]);
      if (on_time) upstream_in_time++;
      if (trials.nacks[i] == 1 && trials.repairs[i] == 1) upstream_single++;
      else $display("repair: upstream loss of group %0d PSN 0x%06x drew %0d NACKs at the source and %0d repairs",
                    trials.group[i], trials.psn[i], trials.nacks[i], trials.repairs[i]);
    end else begin
      local_latency.push_back(trials.latency[i]);
      if (on_time) local_in_time++;
    end
    if (!on_time) begin
      $display("repair: loss of group %0d PSN 0x%06x at %s repaired after %0d ns", trials.group[i], trials.psn[i],
               upstream ? "every receiver" : $sformatf("node %0d", trials.node[i]), repair_ns(trials.latency[i]));
    end
  end
  in_time = upstream_in_time + local_in_time;
  single_lower = sal_tb_stats::proportion_lower(upstream_single, upstream_trials);
  within_lower = sal_tb_stats::proportion_lower(in_time, trials.size());
  upstream_lower = sal_tb_stats::proportion_lower(upstream_in_time, upstream_latency.size());
  local_lower = sal_tb_stats::proportion_lower(local_in_time, local_latency.size());

  for (int g = 0; g < GROUPS; g++) model.final_check(g, 0);

  // REPORT
  $display("repair: reference tree of %0d receivers, %0d groups at once, SUPP_INTERVAL 16 us, hop delay %0d ns",
           receivers, GROUPS, network.hop_delay * CYCLE_PS / 1000);
  $display("repair: %0d-byte segments, one per group every %0d ns, a loss per group every %0d PSNs",
           REPAIR_LENGTH, repair_ns(64'(repair_period())), spacing);
  $display("repair: %0d upstream losses, %0d drew one NACK at the source and one repair: %0.2f %%, 95 %% lower bound %0.2f %% (target %0.0f %%)",
           upstream_trials, upstream_single, 100.0 * real'(upstream_single) / real'(upstream_trials),
           100.0 * single_lower, 100.0 * REPAIR_SINGLE_TARGET);
  $display("repair: %0d isolated losses, %0d repaired at every receiver within %0d us: %0.2f %%, 95 %% lower bound %0.2f %% (target %0.0f %%)",
           trials.size(), in_time, REPAIR_LATENCY_US, 100.0 * real'(in_time) / real'(trials.size()),
           100.0 * within_lower, 100.0 * REPAIR_LATENCY_TARGET);
  $display("repair: upstream %0d of %0d in time, 95 %% lower bound %0.2f %%, 99th percentile %0d ns, median %0d ns",
           upstream_in_time, upstream_latency.size(), 100.0 * upstream_lower,
           repair_ns(repair_percentile(upstream_latency, 0.99)), repair_ns(repair_percentile(upstream_latency, 0.5)));
  $display("repair: at one receiver %0d of %0d in time, 95 %% lower bound %0.2f %%, 99th percentile %0d ns, median %0d ns",
           local_in_time, local_latency.size(), 100.0 * local_lower,
           repair_ns(repair_percentile(local_latency, 0.99)), repair_ns(repair_percentile(local_latency, 0.5)));
  $display("repair: %0d us simulated", cycle / CYCLES_PER_US);
  $display("repair: %0d PSNs drew a NACK at the source without a planned loss", trials.unplanned_nacks());
  for (int n = 1; n < 6; n++) begin
    $display("repair: aggregator %0d peak queue %0d bytes", n, network.peak_bytes[n]);
  end

  // Lower bounds are one-sided Clopper-Pearson at 95 %, so the targets need 299
  // trials without a miss
  check(trials.unplanned_nacks() == 0, "repair: a NACK reached the source for a PSN that was not dropped");
  check(single_lower >= REPAIR_SINGLE_TARGET,
        $sformatf("repair: one NACK and one repair for %0d of %0d upstream losses, 95 %% lower bound %0.2f %%",
                  upstream_single, upstream_trials, 100.0 * single_lower));
  check(within_lower >= REPAIR_LATENCY_TARGET,
        $sformatf("repair: %0d of %0d losses repaired within %0d us, 95 %% lower bound %0.2f %%", in_time,
                  trials.size(), REPAIR_LATENCY_US, 100.0 * within_lower));
  finish();
endtask
