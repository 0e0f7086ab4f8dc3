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

  function new(input action_e kind);
    action = kind;
    src = -1;
    dst = -1;
    opcode = -1;
    group = -1;
    psn = -1;
    nth = 1;
    times = 1;
  endfunction

  function bit hit(input int src_node, input int dst_node, input sal_tb_frame frame);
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

  function new(input int unsigned node_count);
    nodes = node_count;
    hop_delay = 64'(CYCLES_PER_US);
    queue_limit = 256 * 1024;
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
    copies = apply_rules(src_node, -1, frame, extra);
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
    if (queue[dst_node].size() == 0 || queue[dst_node][0].ready_cycle > cycle) return null;
    frame = queue[dst_node].pop_front();
    queue_bytes[dst_node] -= frame.size();
    return frame;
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
  endfunction
endclass
