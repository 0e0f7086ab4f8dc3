// Isolated single losses in the reference tree (the root at level 1, four
// aggregators at level 2 and sixteen leaves at level 3) at the default timing,
// every other one upstream of the group and the rest at single receivers.
localparam int unsigned REPAIR_RECEIVERS = 21;
localparam int unsigned REPAIR_TRIALS = 16;          // isolated losses, every other one upstream
localparam int unsigned REPAIR_SPACING = 12;         // PSNs between isolated losses, 40 us at line rate
localparam int unsigned REPAIR_LEAD = 16;            // PSNs before the first loss and after the last
localparam real REPAIR_SINGLE_TARGET = 0.99;
localparam int unsigned REPAIR_LATENCY_US = 100;
localparam real REPAIR_LATENCY_TARGET = 0.99;

function automatic void repair_plan_tree();
  parent_of[1] = 0;
  for (int n = 2; n <= 5; n++) parent_of[n] = 1;
  for (int n = 6; n <= 21; n++) parent_of[n] = 2 + (n - 6) / 4;
endfunction

// Latency of one loss: until the last receiver that lost it took its first REPAIR
function automatic longint unsigned repair_latency(input psn_t psn, input bit upstream, input int node);
  longint unsigned worst;
  worst = 0;
  for (int n = 1; n < int'(nodes); n++) begin
    longint unsigned key;
    if (!upstream && n != node) continue;
    key = network.key_port(n, 0, psn);
    if (!network.lost_cycle.exists(key)) continue;
    if (!network.repaired_cycle.exists(key)) return 64'hFFFF_FFFF_FFFF_FFFF;
    if (network.repaired_cycle[key] - network.lost_cycle[key] > worst) begin
      worst = network.repaired_cycle[key] - network.lost_cycle[key];
    end
  end
  return worst;
endfunction

// Nanoseconds, or -1 for a loss never repaired
function automatic longint repair_ns(input longint unsigned cycles);
  if (cycles == 64'hFFFF_FFFF_FFFF_FFFF) return -1;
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
  psn_t first;
  psn_t loss_psn[REPAIR_TRIALS];
  int loss_node[REPAIR_TRIALS];
  longint unsigned latency[$];
  longint unsigned upstream_latency[$];
  longint unsigned single_latency[$];
  int unsigned upstream_trials;
  int unsigned upstream_single;
  int unsigned in_time;
  int unsigned isolated_segments;
  real single_share;
  real within_share;

  setup(REPAIR_RECEIVERS, 64'd1_500_000, 64'd5150);
  start();
  repair_plan_tree();
  source_ring_log2[0] = 12;
  first = psn_t'(random.next32());
  open_group(0, first, SEG_BYTES_MAX, 1);
  network.tracking = 1'b1;

  // ISOLATED LOSSES
  for (int i = 0; i < int'(REPAIR_TRIALS); i++) begin
    loss_psn[i] = psn_add(first, REPAIR_LEAD + i * REPAIR_SPACING + random.range(0, 3));
    loss_node[i] = i % 2 == 0 ? -1 : int'(random.range(1, REPAIR_RECEIVERS));
    network.plan_drop(loss_node[i] < 0 ? sal_tb_network::UPSTREAM : loss_node[i], 0, loss_psn[i]);
  end
  isolated_segments = 2 * REPAIR_LEAD + REPAIR_TRIALS * REPAIR_SPACING;
  stream(0, isolated_segments);
  wait_done(0, 64'd1_000_000);

  upstream_trials = 0;
  upstream_single = 0;
  for (int i = 0; i < int'(REPAIR_TRIALS); i++) begin
    longint unsigned key;
    longint unsigned value;
    int unsigned nacks;
    int unsigned sent;
    key = network.key_psn(0, loss_psn[i]);
    nacks = network.nacks_at_source.exists(key) ? network.nacks_at_source[key] : 0;
    sent = network.repairs_sent.exists(key) ? network.repairs_sent[key] : 0;
    value = repair_latency(loss_psn[i], loss_node[i] < 0, loss_node[i]);
    latency.push_back(value);
    if (loss_node[i] < 0) begin
      upstream_trials++;
      if (nacks == 1 && sent == 1) upstream_single++;
      else $display("repair: upstream loss of PSN 0x%06x drew %0d NACKs at the source and %0d repairs",
                    loss_psn[i], nacks, sent);
      upstream_latency.push_back(value);
    end else begin
      single_latency.push_back(value);
    end
    if (value > 64'(REPAIR_LATENCY_US * CYCLES_PER_US)) begin
      $display("repair: loss of PSN 0x%06x at %s repaired after %0d ns", loss_psn[i],
               loss_node[i] < 0 ? "every receiver" : $sformatf("node %0d", loss_node[i]),
               repair_ns(value));
    end
  end
  in_time = 0;
  foreach (latency[i]) if (latency[i] <= 64'(REPAIR_LATENCY_US * CYCLES_PER_US)) in_time++;
  single_share = real'(upstream_single) / real'(upstream_trials);
  within_share = real'(in_time) / real'(latency.size());

  model.final_check(0, 0);

  // REPORT
  $display("repair: reference tree of %0d receivers, SUPP_INTERVAL 16 us, hop delay %0d ns, full segments",
           receivers, network.hop_delay * CYCLE_PS / 1000);
  $display("repair: %0d upstream losses, %0d drew one NACK at the source and one repair: %0.1f %% (target %0.0f %%)",
           upstream_trials, upstream_single, 100.0 * single_share, 100.0 * REPAIR_SINGLE_TARGET);
  $display("repair: %0d isolated losses (%0d upstream, %0d at one receiver), %0.1f %% repaired at every receiver within %0d us (target %0.0f %%)",
           latency.size(), upstream_latency.size(), single_latency.size(), 100.0 * within_share, REPAIR_LATENCY_US,
           100.0 * REPAIR_LATENCY_TARGET);
  $display("repair: latency 99th percentile %0d ns, median %0d ns (upstream %0d ns, one receiver %0d ns at the 99th)",
           repair_ns(repair_percentile(latency, 0.99)), repair_ns(repair_percentile(latency, 0.5)),
           repair_ns(repair_percentile(upstream_latency, 0.99)), repair_ns(repair_percentile(single_latency, 0.99)));
  for (int n = 1; n < 6; n++) begin
    $display("repair: aggregator %0d peak queue %0d bytes", n, network.peak_bytes[n]);
  end
  check(single_share >= REPAIR_SINGLE_TARGET,
        $sformatf("repair: only %0.1f %% of upstream losses drew one NACK and one repair", 100.0 * single_share));
  check(within_share >= REPAIR_LATENCY_TARGET,
        $sformatf("repair: only %0.1f %% of isolated losses were repaired within %0d us", 100.0 * within_share,
                  REPAIR_LATENCY_US));
  finish();
endtask
