// Confidence bounds for the target tests, all one-sided at 95 %
class sal_tb_stats;
  localparam real CONFIDENCE = 0.95;

  // One-sided 95 % quantile of Student's t
  static function real t95(input int unsigned degrees);
    real table_values[30] = '{6.314, 2.920, 2.353, 2.132, 2.015, 1.943, 1.895, 1.860, 1.833, 1.812,
                              1.796, 1.782, 1.771, 1.761, 1.753, 1.746, 1.740, 1.734, 1.729, 1.725,
                              1.721, 1.717, 1.714, 1.711, 1.708, 1.706, 1.703, 1.701, 1.699, 1.697};
    if (degrees == 0) return 1.0e9;
    if (degrees <= 30) return table_values[degrees-1];
    if (degrees <= 40) return 1.684;
    if (degrees <= 60) return 1.671;
    if (degrees <= 120) return 1.658;
    return 1.645;
  endfunction

  // Chance of at least successes in trials when each succeeds with chance p
  static function real upper_tail(input int unsigned successes, input int unsigned trials, input real p);
    real log_term;
    real total;
    if (successes == 0) return 1.0;
    if (p <= 0.0) return 0.0;
    if (p >= 1.0) return 1.0;
    // start at k = trials and walk down, so every term comes from the one above it
    log_term = real'(trials) * $ln(p);
    total = $exp(log_term);
    for (int k = int'(trials); k > int'(successes); k--) begin
      log_term += $ln(real'(k) / real'(int'(trials) - k + 1)) + $ln((1.0 - p) / p);
      total += $exp(log_term);
    end
    return total;
  endfunction

  // Clopper-Pearson lower bound of a proportion: the chance p at which the
  // observed count or more would be seen in only 5 % of runs
  static function real proportion_lower(input int unsigned successes, input int unsigned trials);
    real low;
    real high;
    real middle;
    if (trials == 0 || successes == 0) return 0.0;
    if (successes == trials) return $pow(1.0 - CONFIDENCE, 1.0 / real'(trials));
    low = 0.0;
    high = 1.0;
    repeat (60) begin
      middle = (low + high) / 2.0;
      if (upper_tail(successes, trials, middle) < 1.0 - CONFIDENCE) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // Ratio of two totals over independent stretches, with the half width of its
  // one-sided bound from the spread of the stretches around the ratio
  static function void ratio_bound(input real numerator[$], input real denominator[$], output real ratio,
                                   output real half_width);
    real top;
    real bottom;
    real squares;
    int unsigned count;
    count = numerator.size();
    top = 0.0;
    bottom = 0.0;
    foreach (numerator[i]) begin
      top += numerator[i];
      bottom += denominator[i];
    end
    ratio = bottom == 0.0 ? 0.0 : top / bottom;
    half_width = 1.0e9;
    if (count < 2 || bottom == 0.0) return;
    squares = 0.0;
    foreach (numerator[i]) squares += (numerator[i] - ratio * denominator[i]) ** 2;
    half_width = t95(count - 1) * $sqrt(squares * real'(count) / real'(count - 1)) / bottom;
  endfunction
endclass

// Isolated losses planned by a target test and what became of each
class sal_tb_trials;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  sal_tb_network   network;
  int unsigned     group[$];
  psn_t            psn[$];
  int              node[$];              // -1 upstream of the whole group
  int unsigned     nacks[$];             // NACK frames at the source listing the PSN
  int unsigned     repairs[$];
  longint unsigned latency[$];           // cycles until the last receiver that lost it took a REPAIR

  function new(input sal_tb_network source_network);
    network = source_network;
  endfunction

  function void plan(input int unsigned trial_group, input psn_t trial_psn, input int trial_node);
    group.push_back(trial_group);
    psn.push_back(trial_psn);
    node.push_back(trial_node);
    network.plan_drop(trial_node < 0 ? sal_tb_network::UPSTREAM : trial_node, trial_group, trial_psn);
  endfunction

  function int unsigned size();
    return group.size();
  endfunction

  // NEVER when a receiver that lost the PSN has no REPAIR, or nobody lost it
  function longint unsigned worst_latency(input int unsigned index);
    longint unsigned worst;
    int unsigned losers;
    worst = 0;
    losers = 0;
    for (int n = 1; n < int'(network.nodes); n++) begin
      longint unsigned key;
      if (node[index] >= 0 && n != node[index]) continue;
      key = network.key_port(n, group[index], psn[index]);
      if (!network.lost_cycle.exists(key)) continue;
      losers++;
      if (!network.repaired_cycle.exists(key)) return NEVER;
      if (network.repaired_cycle[key] - network.lost_cycle[key] > worst) begin
        worst = network.repaired_cycle[key] - network.lost_cycle[key];
      end
    end
    return losers == 0 ? NEVER : worst;
  endfunction

  // The same up to the completion record, with the receiver that wrote it last.
  // A record that is missing or LOST counts as never placed.
  function longint unsigned worst_placement(input int unsigned index, input sal_tb_model view,
                                            output int slowest);
    longint unsigned worst;
    int unsigned losers;
    worst = 0;
    losers = 0;
    slowest = -1;
    for (int n = 1; n < int'(network.nodes); n++) begin
      longint unsigned key;
      longint unsigned record;
      if (node[index] >= 0 && n != node[index]) continue;
      key = network.key_port(n, group[index], psn[index]);
      if (!network.lost_cycle.exists(key)) continue;
      losers++;
      record = view.key_node(n, group[index], psn[index]);
      if (!view.record_status.exists(record) || view.record_status[record] != 8'd1) begin
        slowest = n;
        return NEVER;
      end
      if (slowest < 0 || view.record_cycle[record] - network.lost_cycle[key] > worst) begin
        worst = view.record_cycle[record] - network.lost_cycle[key];
        slowest = n;
      end
    end
    return losers == 0 ? NEVER : worst;
  endfunction

  function void evaluate();
    nacks.delete();
    repairs.delete();
    latency.delete();
    foreach (group[i]) begin
      longint unsigned key;
      key = network.key_psn(group[i], psn[i]);
      nacks.push_back(network.nacks_at_source.exists(key) ? network.nacks_at_source[key] : 0);
      repairs.push_back(network.repairs_sent.exists(key) ? network.repairs_sent[key] : 0);
      latency.push_back(worst_latency(i));
    end
  endfunction

  // PSNs that drew a NACK at the source without being a planned loss
  function int unsigned unplanned_nacks();
    bit planned[longint unsigned];
    int unsigned count;
    foreach (group[i]) planned[network.key_psn(group[i], psn[i])] = 1'b1;
    count = 0;
    foreach (network.nacks_at_source[key]) if (!planned.exists(key)) count++;
    return count;
  endfunction
endclass
