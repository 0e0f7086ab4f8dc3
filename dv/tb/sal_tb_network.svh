// A programmed drop, duplicate or delay. Fields left at -1 match anything.
class sal_tb_rule;
  typedef enum int {
    DROP,
    DUPLICATE,
    DELAY
  } action_e;

  action_e         action;
  int              src;
  int              dst;        // -1 acts once on the frame before it is replicated
  int              opcode;
  int              group;
  longint          psn;
  int unsigned     nth;        // first matching occurrence to act on, counted from 1
  int unsigned     times;      // occurrences acted on from there, 0 for all
  longint unsigned delay;
  int unsigned     seen;
  int unsigned     applied;
  bit              active;

  function new(input action_e kind);
    action = kind;
    active = 1'b1;
    src = -1;
    dst = -1;
    opcode = -1;
    group = -1;
    psn = -1;
    nth = 1;
    times = 1;
  endfunction

  function bit hit(input int src_node, input int dst_node, input sal_tb_frame frame);
    if (!active) return 1'b0;
    if (src >= 0 && src != src_node) return 1'b0;
    if (dst != dst_node) return 1'b0;
    if (opcode >= 0 && opcode != int'(frame.opcode())) return 1'b0;
    if (group >= 0 && group != int'(frame.group())) return 1'b0;
    if (psn >= 0 && psn != longint'(frame.psn())) return 1'b0;
    seen++;
    if (seen < nth) return 1'b0;
    if (times != 0 && applied >= times) return 1'b0;
    applied++;
    return 1'b1;
  endfunction
endclass

// Replicating network: group frames go to every member but the sender, ACK and NACK
// to the node that owns the destination IP. Each port has the line rate of its MAC
// model and a finite queue.
class sal_tb_network;
  int unsigned     nodes;
  longint unsigned hop_delay;              // cycles
  int unsigned     queue_limit;            // bytes per port
  bit              member[GROUPS][NODES_MAX];
  bit              virtual_ip_ok[ip_t];

  sal_tb_frame     queue[NODES_MAX][$];    // ordered by ready cycle
  int unsigned     queue_bytes[NODES_MAX];
  int unsigned     peak_bytes[NODES_MAX];
  int unsigned     overflow_drops[NODES_MAX];
  int unsigned     programmed_drops;
  int unsigned     duplicates;
  int unsigned     unroutable;
  bit              overflow_allowed;       // a test that floods a port on purpose
  sal_tb_rule      rules[$];

  // RANDOM LOSS
  // Group frames from the source are lost at each listed port with the given
  // chance, drawn from the network's own generator.
  sal_tb_random    loss_random;
  int unsigned     loss_ppm[NODES_MAX];
  int unsigned     random_drops[NODES_MAX];

  // MEASUREMENT
  // With tracking on, every lost group frame, every REPAIR handed to a port and
  // every NACK handed to the source is logged by (node, group, PSN).
  bit              tracking;
  longint unsigned lost_cycle[longint unsigned];     // when the lost DATA would have ended
  longint unsigned repaired_cycle[longint unsigned]; // first REPAIR ended at the port
  int unsigned     repairs_sent[longint unsigned];   // by (group, PSN)
  int unsigned     nacks_at_source[longint unsigned];  // NACK frames listing the PSN, by (group, PSN)
  longint unsigned data_cycle[longint unsigned];     // first DATA sent, by (group, PSN)
  longint unsigned port_bytes[NODES_MAX][8];         // wire bytes handed to each port, by opcode
  longint unsigned port_frames[NODES_MAX][8];
  bit              drop_plan[longint unsigned];      // DATA to lose, by (port, group, PSN), port UPSTREAM before replication
  longint unsigned gap_cycle[longint unsigned];      // next DATA of the group ended at a port that lost the PSN
  longint unsigned nack_sent_cycle[longint unsigned];  // first NACK listing the PSN sent by each receiver, by (node, group, PSN)
  longint unsigned nack_source_cycle[longint unsigned];  // first NACK listing the PSN ended at the source's port
  longint unsigned repair_offer_cycle[longint unsigned]; // first REPAIR offered to the source's MAC, by (group, PSN)
  longint unsigned repair_sent_cycle[longint unsigned];  // first REPAIR ended at the source's MAC
  bit              gap_open[NODES_MAX][GROUPS];      // a loss at the port waits for the next DATA of its group
  psn_t            gap_psn[NODES_MAX][GROUPS];
  longint unsigned sync_cycle[GROUPS][$];            // every SYNC the source sent
  bit              partial_at_source[GROUPS];        // the last ACK handed to the source carried PARTIAL
  bit              log_on;                 // keep every frame sent, for checks on the wire
  sal_tb_frame     sent_log[$];            // src_node and ready_cycle hold the sender and the send cycle

  function new(input int unsigned node_count);
    nodes = node_count;
    hop_delay = 64'(CYCLES_PER_US);
    queue_limit = 256 * 1024;
    log_on = 1'b0;
    loss_random = new(64'd1);
    for (int n = 0; n < NODES_MAX; n++) begin
      loss_ppm[n] = 0;
      random_drops[n] = 0;
      queue_bytes[n] = 0;
      peak_bytes[n] = 0;
      overflow_drops[n] = 0;
      for (int op = 0; op < 8; op++) begin
        port_bytes[n][op] = 0;
        port_frames[n][op] = 0;
      end
    end
    programmed_drops = 0;
    duplicates = 0;
    unroutable = 0;
    overflow_allowed = 1'b0;
    tracking = 1'b0;
    for (int g = 0; g < GROUPS; g++) partial_at_source[g] = 1'b0;
    for (int n = 0; n < NODES_MAX; n++) begin
      for (int g = 0; g < GROUPS; g++) gap_open[n][g] = 1'b0;
    end
  endfunction

  // KEYS
  function longint unsigned key_psn(input int unsigned group, input psn_t psn);
    return {32'(group), 8'h0, psn};
  endfunction

  function longint unsigned key_port(input int unsigned node, input int unsigned group, input psn_t psn);
    return {16'h0, 8'(node), 8'(group), 8'h0, psn};
  endfunction

  localparam int unsigned UPSTREAM = 255;

  // One DATA lost at one port, or before replication with UPSTREAM
  function void plan_drop(input int unsigned port, input int unsigned group, input psn_t psn);
    drop_plan[key_port(port, group, psn)] = 1'b1;
  endfunction

  function bit planned(input int unsigned port, input int src_node, input sal_tb_frame frame);
    if (src_node != 0 || frame.opcode() != OPC_DATA || drop_plan.size() == 0) return 1'b0;
    if (!drop_plan.exists(key_port(port, frame.group(), frame.psn()))) return 1'b0;
    programmed_drops++;
    return 1'b1;
  endfunction

  // Independent loss at every port from first to last
  function void set_loss(input longint unsigned seed, input int first, input int last,
                         input int unsigned ppm);
    loss_random = new(seed);
    for (int n = first; n <= last; n++) loss_ppm[n] = ppm;
  endfunction

  function void clear_loss();
    for (int n = 0; n < NODES_MAX; n++) loss_ppm[n] = 0;
  endfunction

  function void clear_peaks();
    for (int n = 0; n < NODES_MAX; n++) begin
      peak_bytes[n] = queue_bytes[n];
      for (int op = 0; op < 8; op++) begin
        port_bytes[n][op] = 0;
        port_frames[n][op] = 0;
      end
    end
  endfunction

  function bit is_group_frame(input int src_node, input sal_tb_frame frame);
    return src_node == 0 && frame.opcode() != OPC_ACK && frame.opcode() != OPC_NACK;
  endfunction

  // End of the frame on the port's line when it starts at start_cycle
  function longint unsigned end_cycle(input longint unsigned start_cycle, input sal_tb_frame frame);
    int unsigned beats;
    beats = (frame.size() + KEEP_W - 1) / KEEP_W;
    return start_cycle + 64'(beats);
  endfunction

  function void note_loss(input int dst_node, input sal_tb_frame frame);
    longint unsigned key;
    if (!tracking || frame.opcode() != OPC_DATA) return;
    key = key_port(dst_node, frame.group(), frame.psn());
    if (!lost_cycle.exists(key)) lost_cycle[key] = end_cycle(cycle + hop_delay, frame);
    if (frame.group() < GROUPS) begin
      gap_open[dst_node][frame.group()] = 1'b1;
      gap_psn[dst_node][frame.group()] = frame.psn();
    end
  endfunction

  function sal_tb_rule add_rule(input sal_tb_rule::action_e action, input int src, input int dst,
                                input int opcode, input int group, input longint psn,
                                input int unsigned nth, input int unsigned times);
    sal_tb_rule rule;
    rule = new(action);
    rule.src = src;
    rule.dst = dst;
    rule.opcode = opcode;
    rule.group = group;
    rule.psn = psn;
    rule.nth = nth;
    rule.times = times;
    rules.push_back(rule);
    return rule;
  endfunction

  function void log_sent(input int src_node, input sal_tb_frame frame);
    sal_tb_frame entry;
    entry = frame.copy();
    entry.src_node = src_node;
    entry.ready_cycle = cycle;
    sent_log.push_back(entry);
  endfunction

  // Frames of one sender and opcode in the log, -1 for any
  function int unsigned logged(input int src_node, input int opcode, input int group);
    int unsigned count;
    count = 0;
    foreach (sent_log[i]) begin
      if ((src_node < 0 || sent_log[i].src_node == src_node) &&
          (opcode < 0 || int'(sent_log[i].opcode()) == opcode) &&
          (group < 0 || int'(sent_log[i].group()) == group)) count++;
    end
    return count;
  endfunction

  // A rule that stops matching, so a test can end a drop or delay it programmed
  function void retire(input sal_tb_rule rule);
    rule.times = 1;
    rule.applied = 1;
    rule.nth = 1;
  endfunction

  function int node_of_ip(input ip_t ip);
    for (int unsigned n = 0; n < nodes; n++) if (node_ip(n) == ip) return int'(n);
    return -1;
  endfunction

  // Applies the rules for one copy; returns how many copies to queue and their extra delay
  function int unsigned apply_rules(input int src_node, input int dst_node, input sal_tb_frame frame,
                                    output longint unsigned extra_delay);
    int unsigned copies;
    copies = 1;
    extra_delay = 0;
    foreach (rules[i]) begin
      if (rules[i].hit(src_node, dst_node, frame)) begin
        case (rules[i].action)
          sal_tb_rule::DROP: begin
            copies = 0;
            programmed_drops++;
          end
          sal_tb_rule::DUPLICATE: begin
            if (copies != 0) copies++;
            duplicates++;
          end
          default: extra_delay += rules[i].delay;
        endcase
      end
    end
    return copies;
  endfunction

  // A frame sent by node src
  function void send(input int src_node, input sal_tb_frame frame);
    longint unsigned extra;
    int unsigned copies;
    int destination;
    if (log_on) log_sent(src_node, frame);
    copies = apply_rules(src_node, -1, frame, extra);
    if (planned(UPSTREAM, src_node, frame)) copies = 0;
    if (tracking && src_node == 0) begin
      longint unsigned key;
      key = key_psn(frame.group(), frame.psn());
      if (frame.opcode() == OPC_DATA && !data_cycle.exists(key)) data_cycle[key] = cycle;
      if (frame.opcode() == OPC_SYNC && frame.group() < GROUPS) sync_cycle[frame.group()].push_back(cycle);
      if (frame.opcode() == OPC_REPAIR) begin
        if (!repairs_sent.exists(key)) begin
          repairs_sent[key] = 0;
          repair_offer_cycle[key] = frame.offer_cycle;
          repair_sent_cycle[key] = cycle;
        end
        repairs_sent[key]++;
      end
      if (copies == 0 && frame.opcode() == OPC_DATA && frame.group() < GROUPS) begin
        for (int unsigned n = 1; n < nodes; n++) if (member[frame.group()][n]) note_loss(int'(n), frame);
      end
    end
    if (tracking && src_node > 0 && frame.opcode() == OPC_NACK) note_nack_sent(src_node, frame);
    if (copies == 0) return;
    if (frame.dst_ip()[31:28] == 4'hE) begin
      for (int unsigned n = 0; n < nodes; n++) begin
        if (int'(n) != src_node && frame.group() < GROUPS && member[frame.group()][n]) begin
          route(src_node, int'(n), frame, copies, extra);
        end
      end
      return;
    end
    destination = node_of_ip(frame.dst_ip());
    if (destination < 0) begin
      if (!virtual_ip_ok.exists(frame.dst_ip())) begin
        unroutable++;
        fail($sformatf("node %0d sends to an address the network does not know: %s", src_node,
                       frame.describe()));
      end
      return;
    end
    route(src_node, destination, frame, copies, extra);
  endfunction

  function void route(input int src_node, input int dst_node, input sal_tb_frame frame,
                      input int unsigned copies_before, input longint unsigned extra_before);
    longint unsigned extra;
    int unsigned copies;
    copies = apply_rules(src_node, dst_node, frame, extra);
    if (planned(dst_node, src_node, frame)) copies = 0;
    if (loss_ppm[dst_node] != 0 && is_group_frame(src_node, frame) &&
        loss_random.range(0, 999_999) < loss_ppm[dst_node]) begin
      copies = 0;
      random_drops[dst_node]++;
    end
    if (copies == 0) note_loss(dst_node, frame);
    copies = copies * copies_before;
    for (int unsigned i = 0; i < copies; i++) begin
      enqueue(dst_node, frame, hop_delay + extra + extra_before);
    end
  endfunction

  function void enqueue(input int dst_node, input sal_tb_frame frame, input longint unsigned delay);
    sal_tb_frame entry;
    int position;
    if (queue_bytes[dst_node] + frame.size() > queue_limit) begin
      overflow_drops[dst_node]++;
      return;
    end
    entry = frame.copy();
    entry.ready_cycle = cycle + delay;
    position = queue[dst_node].size();
    while (position > 0 && queue[dst_node][position-1].ready_cycle > entry.ready_cycle) position--;
    queue[dst_node].insert(position, entry);
    queue_bytes[dst_node] += frame.size();
    if (queue_bytes[dst_node] > peak_bytes[dst_node]) peak_bytes[dst_node] = queue_bytes[dst_node];
  endfunction

  // Ahead of everything queued for the port
  function void inject_front(input int dst_node, input sal_tb_frame frame);
    sal_tb_frame entry;
    entry = frame.copy();
    entry.ready_cycle = cycle;
    queue[dst_node].push_front(entry);
    queue_bytes[dst_node] += frame.size();
  endfunction

  // Testbench frames skip the rules
  function void inject(input int dst_node, input sal_tb_frame frame, input longint unsigned delay);
    enqueue(dst_node, frame, delay);
  endfunction

  function sal_tb_frame next_for(input int dst_node);
    sal_tb_frame frame;
    int unsigned opcode;
    if (queue[dst_node].size() == 0 || queue[dst_node][0].ready_cycle > cycle) return null;
    frame = queue[dst_node].pop_front();
    queue_bytes[dst_node] -= frame.size();
    opcode = frame.opcode();
    if (frame.size() > 42 && opcode < 8) begin
      port_bytes[dst_node][opcode] += 64'(frame.size() + WIRE_OVERHEAD_BYTES);
      port_frames[dst_node][opcode]++;
    end
    if (tracking && frame.is_transport()) note_arrival(dst_node, frame);
    return frame;
  endfunction

  function void note_nack_sent(input int src_node, input sal_tb_frame frame);
    bitmap_t bitmap;
    longint unsigned key;
    bitmap = frame.bitmap();
    for (int i = 0; i < BLOCK_PSNS; i++) begin
      key = key_port(src_node, frame.group(), frame.psn() + psn_t'(i));
      if (bitmap[i] && !nack_sent_cycle.exists(key)) nack_sent_cycle[key] = cycle;
    end
  endfunction

  function void note_arrival(input int dst_node, input sal_tb_frame frame);
    longint unsigned key;
    if (frame.opcode() == OPC_DATA && frame.group() < GROUPS && gap_open[dst_node][frame.group()] &&
        psn_before(gap_psn[dst_node][frame.group()], frame.psn())) begin
      gap_cycle[key_port(dst_node, frame.group(), gap_psn[dst_node][frame.group()])] = end_cycle(cycle, frame);
      gap_open[dst_node][frame.group()] = 1'b0;
    end
    if (frame.opcode() == OPC_REPAIR) begin
      key = key_port(dst_node, frame.group(), frame.psn());
      if (!repaired_cycle.exists(key)) repaired_cycle[key] = end_cycle(cycle, frame);
    end
    if (frame.opcode() == OPC_ACK && dst_node == 0 && frame.group() < GROUPS) begin
      partial_at_source[frame.group()] = frame.flags()[2];
    end
    if (frame.opcode() == OPC_NACK && dst_node == 0) begin
      bitmap_t bitmap;
      bitmap = frame.bitmap();
      for (int i = 0; i < BLOCK_PSNS; i++) begin
        if (bitmap[i]) begin
          key = key_psn(frame.group(), frame.psn() + psn_t'(i));
          if (!nacks_at_source.exists(key)) begin
            nacks_at_source[key] = 0;
            nack_source_cycle[key] = end_cycle(cycle, frame);
          end
          nacks_at_source[key]++;
        end
      end
    end
  endfunction

  function bit idle();
    for (int unsigned n = 0; n < nodes; n++) if (queue[n].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function void flush(input int dst_node);
    queue[dst_node].delete();
    queue_bytes[dst_node] = 0;
  endfunction

  function void report();
    for (int unsigned n = 0; n < nodes; n++) begin
      $display("network: port %0d peak queue %0d bytes, %0d overflow drops", n, peak_bytes[n],
               overflow_drops[n]);
    end
    $display("network: %0d programmed drops, %0d duplicates", programmed_drops, duplicates);
    for (int unsigned n = 0; n < nodes; n++) begin
      if (random_drops[n] != 0) $display("network: port %0d lost %0d group frames at random", n, random_drops[n]);
    end
  endfunction
endclass
