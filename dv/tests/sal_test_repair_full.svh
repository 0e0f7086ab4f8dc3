// Full-segment repair latency at line rate: four groups share the line, so a gap shows within about 14 us,
// and each group's next loss follows as soon as its last trial is over.
localparam int unsigned REPAIR_FULL_RECEIVERS = 21;
localparam int unsigned REPAIR_FULL_GROUPS = 4;          // +GROUPS=<n>
localparam int unsigned REPAIR_FULL_TRIALS = 304;        // +TRIALS=<n>, rounded up to a multiple of the groups
localparam int unsigned REPAIR_FULL_LEAD = 8;            // PSNs of each group before its first loss
localparam int unsigned REPAIR_FULL_AHEAD = 8;           // PSNs kept queued beyond the next one to leave
localparam longint unsigned REPAIR_FULL_GIVE_UP = 64'd192_000;  // cycles one trial may run
localparam int unsigned REPAIR_FULL_LEAF_FIRST = 6;      // leaves are nodes 6 to 21
localparam int unsigned REPAIR_FULL_LATENCY_US = 100;
localparam real REPAIR_FULL_TARGET = 0.99;
localparam int unsigned REPAIR_FULL_STAGES = 7;
localparam int unsigned REPAIR_FULL_SHOWN = 3;           // slowest trials of each kind traced hop by hop

// Wire bytes of a full segment
localparam int unsigned REPAIR_FULL_FRAME_BYTES = SEG_BYTES_MAX + HDR_BYTES + WIRE_OVERHEAD_BYTES;

typedef longint unsigned repair_full_stages_t[REPAIR_FULL_STAGES];

function automatic string repair_full_stage_name(input int unsigned stage);
  case (stage)
    0: return "gap found";
    1: return "suppression and NACK out";
    2: return "NACK climb";
    3: return "source queue and fetch";
    4: return "source line";
    5: return "downstream";
    default: return "placement";
  endcase
endfunction

// First receiver that sent a NACK listing the PSN, -1 for none
function automatic int repair_full_first_nack(input int unsigned group, input psn_t psn);
  int first;
  first = -1;
  for (int n = 1; n < int'(nodes); n++) begin
    longint unsigned key;
    key = network.key_port(n, group, psn);
    if (!network.nack_sent_cycle.exists(key)) continue;
    if (first < 0 || network.nack_sent_cycle[key] < network.nack_sent_cycle[network.key_port(first, group, psn)]) begin
      first = n;
    end
  end
  return first;
endfunction

// Time from the loss to the record at the slowest receiver, cut at the frames
// seen on the links. False when a frame of the chain is missing.
function automatic bit repair_full_stages(input int unsigned group, input psn_t psn, input int slowest,
                                          output repair_full_stages_t stages);
  longint unsigned marks[REPAIR_FULL_STAGES+1];
  longint unsigned source_key;
  longint unsigned first_key;
  longint unsigned slowest_key;
  longint unsigned record_key;
  int first;
  first = repair_full_first_nack(group, psn);
  foreach (stages[s]) stages[s] = 0;
  if (first < 0 || slowest < 0) return 1'b0;
  source_key = network.key_psn(group, psn);
  first_key = network.key_port(first, group, psn);
  slowest_key = network.key_port(slowest, group, psn);
  record_key = model.key_node(slowest, group, psn);
  if (!network.lost_cycle.exists(first_key) || !network.gap_cycle.exists(first_key) ||
      !network.nack_source_cycle.exists(source_key) || !network.repair_sent_cycle.exists(source_key) ||
      !network.repaired_cycle.exists(slowest_key) || !model.record_cycle.exists(record_key)) return 1'b0;
  marks[0] = network.lost_cycle[first_key];
  marks[1] = network.gap_cycle[first_key];
  marks[2] = network.nack_sent_cycle[first_key];
  marks[3] = network.nack_source_cycle[source_key];
  marks[4] = network.repair_offer_cycle[source_key];
  marks[5] = network.repair_sent_cycle[source_key];
  marks[6] = network.repaired_cycle[slowest_key];
  marks[7] = model.record_cycle[record_key];
  for (int s = 0; s < int'(REPAIR_FULL_STAGES); s++) begin
    if (marks[s+1] < marks[s]) return 1'b0;
    stages[s] = marks[s+1] - marks[s];
  end
  return 1'b1;
endfunction

// One trial hop by hop, in ns from the loss
function automatic void repair_full_trace(input int unsigned group, input psn_t psn, input int lost_at,
                                          input int slowest, input longint unsigned latency);
  longint unsigned start;
  longint unsigned key;
  string line;
  int first;
  int hop;
  first = repair_full_first_nack(group, psn);
  key = network.key_port(lost_at < 0 ? (slowest < 0 ? 1 : slowest) : lost_at, group, psn);
  start = network.lost_cycle.exists(key) ? network.lost_cycle[key] : 0;
  line = $sformatf("repair full: group %0d PSN 0x%06x lost %s, %0d ns to the record at node %0d:", group, psn,
                   lost_at < 0 ? "upstream" : $sformatf("at node %0d", lost_at), repair_ns(latency), slowest);
  if (first > 0 && network.gap_cycle.exists(network.key_port(first, group, psn))) begin
    line = {line, $sformatf(" gap at node %0d %0d,", first,
                            repair_ns(network.gap_cycle[network.key_port(first, group, psn)] - start))};
  end
  hop = first;
  while (hop > 0) begin
    key = network.key_port(hop, group, psn);
    if (network.nack_sent_cycle.exists(key)) begin
      line = {line, $sformatf(" NACK from node %0d %0d,", hop, repair_ns(network.nack_sent_cycle[key] - start))};
    end
    hop = parent_of[hop];
  end
  key = network.key_psn(group, psn);
  if (network.nack_source_cycle.exists(key)) begin
    line = {line, $sformatf(" at the source %0d,", repair_ns(network.nack_source_cycle[key] - start))};
  end
  if (network.repair_sent_cycle.exists(key)) begin
    line = {line, $sformatf(" REPAIR offered %0d, sent %0d,", repair_ns(network.repair_offer_cycle[key] - start),
                            repair_ns(network.repair_sent_cycle[key] - start))};
  end
  if (slowest > 0) begin
    key = network.key_port(slowest, group, psn);
    if (network.repaired_cycle.exists(key)) begin
      line = {line, $sformatf(" at node %0d %0d", slowest, repair_ns(network.repaired_cycle[key] - start))};
    end
  end
  $display("%s", line);
endfunction

// Share of the line taken by the source's DATA and REPAIR frames between two cycles
function automatic real repair_full_line_share(input int unsigned groups, input psn_t first[GROUPS],
                                               input longint unsigned from, input longint unsigned to);
  longint unsigned frames;
  frames = 0;
  for (int g = 0; g < int'(groups); g++) begin
    for (psn_t psn = first[g]; psn != model.data_next[g]; psn++) begin
      longint unsigned key;
      key = network.key_psn(g, psn);
      if (network.data_cycle.exists(key) && network.data_cycle[key] >= from && network.data_cycle[key] < to) frames++;
    end
  end
  foreach (network.repair_sent_cycle[key]) begin
    if (network.repair_sent_cycle[key] >= from && network.repair_sent_cycle[key] < to) frames++;
  end
  if (to <= from) return 0.0;
  return real'(frames) * real'(REPAIR_FULL_FRAME_BYTES * LINE_COST_PER_BYTE) /
         (real'(to - from) * real'(LINE_CREDIT_PER_CYCLE));
endfunction

// True once every receiver that lost the PSN holds its completion record
function automatic bit repair_full_over(input int unsigned group, input psn_t psn, input int lost_at);
  int unsigned losers;
  losers = 0;
  for (int n = 1; n < int'(nodes); n++) begin
    if (lost_at >= 0 && n != lost_at) continue;
    if (!network.lost_cycle.exists(network.key_port(n, group, psn))) continue;
    losers++;
    if (!model.record_status.exists(model.key_node(n, group, psn))) return 1'b0;
  end
  return losers != 0;
endfunction

int unsigned repair_full_open;  // groups still running trials

// Trials of one group. Each loss is planned on the next PSN to leave the
// source once the previous trial is over, so no two losses of the group are
// ever outstanding together and no time is spent beyond that.
task automatic repair_full_group(input int unsigned group, input int unsigned count, input sal_tb_trials trials);
  sal_tb_random draws;
  psn_t psn;
  bit stuck;
  draws = new(seed ^ (64'(group + 1) << 40));
  psn = psn_add(model.data_next[group], REPAIR_FULL_LEAD + 2 * group);
  stuck = 1'b0;
  for (int j = 0; j < int'(count) && !stuck; j++) begin
    int lost_at;
    longint unsigned planned_cycle;
    lost_at = (j + int'(group)) % 2 == 1 ? int'(draws.range(REPAIR_FULL_LEAF_FIRST, REPAIR_FULL_RECEIVERS)) : -1;
    trials.plan(group, psn, lost_at);
    planned_cycle = cycle;
    while (!repair_full_over(group, psn, lost_at) && !stuck) begin
      wait_cycles(16);
      if (cycle - planned_cycle > REPAIR_FULL_GIVE_UP) begin
        fail($sformatf("repair full: loss of group %0d PSN 0x%06x still not placed after %0d cycles", group, psn,
                       REPAIR_FULL_GIVE_UP));
        stuck = 1'b1;
      end
    end
    psn = model.data_next[group];
  end
  repair_full_open--;
endtask

task automatic test_repair_full();
  psn_t first[GROUPS];
  sal_tb_trials trials;
  int unsigned groups;
  int unsigned wanted;
  int unsigned per_group;
  longint unsigned latency[$];
  int slowest[$];
  longint unsigned kind_latency[2][$];
  longint unsigned kind_stages[2][REPAIR_FULL_STAGES][$];
  int unsigned kind_trials[2];
  int unsigned kind_in_time[2];
  int unsigned in_time;
  real kind_lower[2];
  real lower;
  real line_share;
  longint unsigned loss_from;
  longint unsigned loss_to;

  setup(REPAIR_FULL_RECEIVERS, 64'd3_000_000, 64'd5353);
  start();
  repair_plan_tree();
  groups = REPAIR_FULL_GROUPS;
  if ($value$plusargs("GROUPS=%d", groups)) $display("repair full: %0d groups from the command line", groups);
  if (groups < 1 || groups > GROUPS) begin
    fail($sformatf("repair full: %0d groups asked for, the source has 1 to %0d", groups, GROUPS));
    finish();
    return;
  end
  for (int g = 0; g < int'(groups); g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], SEG_BYTES_MAX, 1);
  end
  network.tracking = 1'b1;

  // ISOLATED LOSSES
  // Every group stays fed until the last trial of all is over, so the line
  // stays shared alike to the end.
  wanted = REPAIR_FULL_TRIALS;
  if ($value$plusargs("TRIALS=%d", wanted)) $display("repair full: %0d trials from the command line", wanted);
  per_group = (wanted + groups - 1) / groups;
  trials = new(network);
  repair_full_open = groups;
  for (int g = 0; g < int'(groups); g++) begin
    automatic int unsigned group = g;
    stream(group, REPAIR_FULL_LEAD + 2 * group + REPAIR_FULL_AHEAD);
    fork
      repair_full_group(group, per_group, trials);
    join_none
  end
  while (repair_full_open != 0) begin
    for (int g = 0; g < int'(groups); g++) begin
      if (psn_offset(model.data_next[g], target[g]) < REPAIR_FULL_AHEAD) stream(g, REPAIR_FULL_AHEAD);
    end
    wait_cycles(64);
  end
  for (int g = 0; g < int'(groups); g++) wait_done(g, 64'd500_000);
  trials.evaluate();

  // RESULTS
  in_time = 0;
  foreach (kind_trials[k]) begin
    kind_trials[k] = 0;
    kind_in_time[k] = 0;
  end
  for (int i = 0; i < int'(trials.size()); i++) begin
    int kind;
    int worst;
    repair_full_stages_t stages;
    latency.push_back(trials.worst_placement(i, model, worst));
    slowest.push_back(worst);
    kind = trials.node[i] < 0 ? 0 : 1;
    kind_trials[kind]++;
    kind_latency[kind].push_back(latency[i]);
    if (latency[i] <= 64'(REPAIR_FULL_LATENCY_US * CYCLES_PER_US)) begin
      kind_in_time[kind]++;
      in_time++;
    end else begin
      repair_full_trace(trials.group[i], trials.psn[i], trials.node[i], worst, latency[i]);
    end
    if (repair_full_stages(trials.group[i], trials.psn[i], worst, stages)) begin
      for (int s = 0; s < int'(REPAIR_FULL_STAGES); s++) kind_stages[kind][s].push_back(stages[s]);
    end else begin
      fail($sformatf("repair full: loss of group %0d PSN 0x%06x lacks a frame of its repair on the links",
                     trials.group[i], trials.psn[i]));
    end
  end
  lower = sal_tb_stats::proportion_lower(in_time, trials.size());
  foreach (kind_lower[k]) kind_lower[k] = sal_tb_stats::proportion_lower(kind_in_time[k], kind_trials[k]);
  for (int g = 0; g < int'(groups); g++) model.final_check(g, 0);

  // Slowest trials of each kind in time, hop by hop
  foreach (kind_trials[k]) begin
    bit traced[$];
    for (int i = 0; i < int'(trials.size()); i++) traced.push_back(1'b0);
    repeat (REPAIR_FULL_SHOWN) begin
      int pick;
      pick = -1;
      for (int i = 0; i < int'(trials.size()); i++) begin
        if ((trials.node[i] < 0 ? 0 : 1) != k || traced[i] ||
            latency[i] > 64'(REPAIR_FULL_LATENCY_US * CYCLES_PER_US)) continue;
        if (pick < 0 || latency[i] > latency[pick]) pick = i;
      end
      if (pick < 0) break;
      traced[pick] = 1'b1;
      repair_full_trace(trials.group[pick], trials.psn[pick], trials.node[pick], slowest[pick], latency[pick]);
    end
  end

  loss_from = 64'hFFFF_FFFF_FFFF_FFFF;
  loss_to = 0;
  for (int i = 0; i < int'(trials.size()); i++) begin
    longint unsigned key;
    key = network.key_psn(trials.group[i], trials.psn[i]);
    if (!network.data_cycle.exists(key)) continue;
    if (network.data_cycle[key] < loss_from) loss_from = network.data_cycle[key];
    if (network.data_cycle[key] > loss_to) loss_to = network.data_cycle[key];
  end
  line_share = repair_full_line_share(groups, first, loss_from, loss_to);

  // REPORT
  $display("repair full: reference tree of %0d receivers, %0d groups sharing the line, SUPP_INTERVAL 16 us, hop delay %0d ns",
           receivers, groups, network.hop_delay * CYCLE_PS / 1000);
  $display("repair full: %0d-byte segments, the next loss of a group on the next PSN to leave once its trial is over, DATA and REPAIR at %0.1f %% of the line while losses run",
           SEG_BYTES_MAX, 100.0 * line_share);
  $display("repair full: %0d trials in %0d us from the first loss to the last", trials.size(),
           repair_ns(loss_to - loss_from) / 1000);
  $display("repair full: start of a trial is the cycle the lost DATA would have ended at the receiver's port, end is its completion record");
  $display("repair full: %0d isolated losses, %0d placed at every receiver within %0d us: %0.2f %%, 95 %% lower bound %0.2f %% (target %0.0f %%)",
           trials.size(), in_time, REPAIR_FULL_LATENCY_US, 100.0 * real'(in_time) / real'(trials.size()),
           100.0 * lower, 100.0 * REPAIR_FULL_TARGET);
  foreach (kind_trials[k]) begin
    $display("repair full: %s %0d trials, %0d late, 95 %% lower bound %0.2f %%, median %0d ns, 99th percentile %0d ns, longest %0d ns",
             k == 0 ? "upstream" : "at one leaf", kind_trials[k], kind_trials[k] - kind_in_time[k], 100.0 * kind_lower[k],
             repair_ns(repair_percentile(kind_latency[k], 0.5)), repair_ns(repair_percentile(kind_latency[k], 0.99)),
             repair_ns(repair_percentile(kind_latency[k], 1.0)));
    for (int s = 0; s < int'(REPAIR_FULL_STAGES); s++) begin
      $display("repair full: %s stage %s: median %0d ns, 99th percentile %0d ns", k == 0 ? "upstream" : "at one leaf",
               repair_full_stage_name(s), repair_ns(repair_percentile(kind_stages[k][s], 0.5)),
               repair_ns(repair_percentile(kind_stages[k][s], 0.99)));
    end
  end
  $display("repair full: %0d us simulated", cycle / 64'(CYCLES_PER_US));
  $display("repair full: %0d PSNs drew a NACK at the source without a planned loss", trials.unplanned_nacks());
  for (int n = 1; n < 6; n++) $display("repair full: aggregator %0d peak queue %0d bytes", n, network.peak_bytes[n]);

  // The lower bound is one-sided Clopper-Pearson at 95 %, so the target needs
  // 299 trials without a miss
  check(network.programmed_drops == trials.size(),
        $sformatf("repair full: %0d losses planned, %0d frames dropped", trials.size(), network.programmed_drops));
  check(trials.unplanned_nacks() == 0, "repair full: a NACK reached the source for a PSN that was not dropped");
  check(lower >= REPAIR_FULL_TARGET,
        $sformatf("repair full: %0d of %0d losses placed within %0d us, 95 %% lower bound %0.2f %%", in_time,
                  trials.size(), REPAIR_FULL_LATENCY_US, 100.0 * lower));
  finish();
endtask
