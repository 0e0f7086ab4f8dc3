localparam int unsigned LATE_RANDOM_ROUNDS = 24;
localparam int unsigned LATE_RANDOM_FAST_LOW = 8;
localparam int unsigned LATE_RANDOM_FAST_HIGH = 16;
localparam int unsigned LATE_RANDOM_SLOW = 30_000;
localparam int unsigned LATE_RANDOM_WARMUP = 1500;
localparam int unsigned LATE_RANDOM_WARMUP_MAX = 5000;
localparam int unsigned LATE_RANDOM_SETTLE_LOW = 300;
localparam int unsigned LATE_RANDOM_SETTLE_HIGH = 2500;
localparam int unsigned LATE_RANDOM_MARGIN = 1000;       // stretch end to the first slow return
localparam int unsigned LATE_RANDOM_IDLE_SEGMENTS = 6;   // sent by a group before its late NACK
localparam int unsigned LATE_RANDOM_SLOW_LOW = 24;       // more than the jobs of a full transmit buffer
localparam int unsigned LATE_RANDOM_QUEUED = 36;         // slow group's segments queued at the slowdown
localparam int unsigned LATE_RANDOM_REPAIR_SPAN = 200;   // segments a slow group sends past its lost PSN
localparam int unsigned LATE_RANDOM_PACE = 32'h0CDD;     // PACE_RATE at reset
localparam int unsigned LATE_RANDOM_READ_SLACK = 8;      // address handshake and issue choice of a read
localparam int unsigned LATE_RANDOM_AHEAD_SLACK = 3;     // frames of a group beyond share order
localparam int unsigned LATE_RANDOM_SLACK = 400;

// Cycles of one frame with this payload at the pacer's rate, rounded up
function automatic longint unsigned late_random_frame(input int unsigned payload);
  return (64'(payload) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 / 64'(LATE_RANDOM_PACE) + 64'd2;
endfunction

// One segment fetched a read at a time from fast host memory, then sent
function automatic longint unsigned late_random_cost(input int unsigned length);
  longint unsigned bursts;
  bursts = (64'(length) + 64'(BURST_BYTES) - 64'd1) / 64'(BURST_BYTES);
  return late_random_frame(length) +
         bursts * (64'(LATE_RANDOM_FAST_HIGH) + 64'(BURST_BEATS) + 64'(LATE_RANDOM_READ_SLACK));
endfunction

// A full transmit buffer and the frame on the wire leaving at the pacer's rate
function automatic longint unsigned late_random_drain();
  return (64'(TX_SLOTS) * 64'd1024 + 64'(SEG_BYTES_MAX) +
          (64'(TX_SLOTS) + 64'd1) * (64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES))) * 64'd256 /
         64'(LATE_RANDOM_PACE);
endfunction

function automatic int unsigned late_random_length();
  case (random.range(0, 7))
    0, 1: return SEG_BYTES_MAX;
    2: return 1024;
    3: return 64;
    default: return random.range(65, SEG_BYTES_MAX - 1) | 32'h1;
  endcase
endfunction

// Segments a supplied group keeps queued, eight and 4 KiB more
function automatic int unsigned late_random_low(input int unsigned length);
  return 8 + SEG_BYTES_MAX / length;
endfunction

// Keeps at least low segments of the group queued, within its ring
task automatic late_random_supply(input int unsigned group, input int unsigned low);
  int unsigned room;
  if (psn_offset(model.data_next[group], model.producer[group]) >= low) return;
  room = (1 << source_ring_log2[group]) - psn_offset(model.released[group], model.producer[group]);
  if (room != 0) add_segments(group, low < room ? low : room);
endtask

function automatic int unsigned late_random_weight(input int unsigned share);
  return share == 0 ? 1 : share;
endfunction

// Nothing of the group is queued, or its window is about to close, so a pause
// in its frames says nothing about the scheduler
function automatic bit late_random_dry(input int unsigned group);
  if (model.data_next[group] == model.producer[group]) return 1'b1;
  return psn_offset(block_base(model.cum_ack[group]), model.data_next[group]) + TX_SLOTS >= WINDOW_PSNS;
endfunction

function automatic string late_random_kind(input bit repair, input psn_t lost);
  return repair ? $sformatf("REPAIR 0x%06x", lost) : "DATA";
endfunction

// A NACK of one PSN from node 1, as its tracker would send it
function automatic sal_tb_frame late_random_nack(input int unsigned group, input psn_t psn);
  byte unsigned empty[$];
  return sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64, OPC_NACK,
                             0, group, child_of[1], level_of[1], block_base(psn),
                             64'h1 << (psn - block_base(psn)), empty);
endfunction

// One round. Slow groups stream from fast host memory until their reads are
// made to take 30,000 cycles, and some of them get a NACK that their REPAIR
// must fetch from the slow memory as well. A few hundred to 2,500 cycles
// later, late groups turn active on a DOORBELL or on a NACK of a PSN that
// they sent earlier and node 1 never received. Every late group must send
// its first frame, and keep sending, well before the first slow read returns.
task automatic late_random_round(input int unsigned round);
  int unsigned order[$];
  int unsigned slow[$];
  int unsigned late[$];
  int unsigned groups[$];
  int unsigned length[GROUPS];
  int unsigned share[GROUPS];
  bit          repair[GROUPS];
  bit          injected[GROUPS];
  psn_t        first[GROUPS];
  psn_t        lost[GROUPS];
  int unsigned held[GROUPS];
  longint unsigned active[GROUPS];
  longint unsigned first_bound[GROUPS];
  longint unsigned gap_bound[GROUPS];
  longint unsigned first_end[GROUPS];
  longint unsigned last_end[GROUPS];
  longint unsigned longest_gap[GROUPS];
  longint unsigned longest_at[GROUPS];
  bit          started[GROUPS];
  bit          is_late[GROUPS];
  int unsigned frames[GROUPS];
  sal_tb_rule  rules[$];
  int unsigned park;
  int unsigned slow_count;
  int unsigned late_count;
  int unsigned settle_cycles;
  int unsigned mark;
  int unsigned slots_held;
  bit          warm;
  longint unsigned warm_end;
  longint unsigned released;
  longint unsigned limit;
  longint unsigned slow_cycle;
  longint unsigned first_return;
  longint unsigned stretch_end;
  string       text;

  // STIMULUS OF THE ROUND
  for (int unsigned g = 0; g < GROUPS; g++) order.push_back(g);
  for (int i = GROUPS - 1; i > 0; i--) begin
    int j;
    int unsigned swap;
    j = int'(random.range(0, i));
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  park = random.percent(25) ? 0 : random.range(1, 3);
  slow_count = random.range(1, 8);
  late_count = random.range(1, 4);
  for (int unsigned i = 0; i < slow_count; i++) slow.push_back(order[i]);
  for (int unsigned i = 0; i < late_count; i++) late.push_back(order[slow_count+i]);
  groups = slow;
  foreach (late[i]) groups.push_back(late[i]);
  for (int unsigned g = 0; g < GROUPS; g++) is_late[g] = 1'b0;
  foreach (late[i]) is_late[late[i]] = 1'b1;
  foreach (groups[i]) begin
    int unsigned g;
    g = groups[i];
    length[g] = late_random_length();
    share[g] = random.range(0, 3);
    repair[g] = random.percent(40);
    injected[g] = 1'b0;
    first[g] = psn_t'(random.next32());
    memory[0].set_id_latency(g, LATE_RANDOM_FAST_LOW, LATE_RANDOM_FAST_HIGH);
  end
  reg_write(0, REG_PARK_LIMIT, 32'(park));

  // IDLE GROUPS
  // A late group that turns active on a NACK first sends a few DATA, one of
  // which node 1 loses. Its own NACKs are dropped until the late one.
  foreach (late[i]) begin
    int unsigned g;
    g = late[i];
    open_group(g, first[g], length[g], share[g]);
    if (!repair[g]) continue;
    lost[g] = psn_add(first[g], random.range(0, LATE_RANDOM_IDLE_SEGMENTS - 2));
    rules.push_back(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_DATA, g, longint'(lost[g]), 1, 1));
    rules.push_back(network.add_rule(sal_tb_rule::DROP, 1, 0, OPC_NACK, g, -1, 1, 0));
    add_segments(g, LATE_RANDOM_IDLE_SEGMENTS);
  end
  limit = cycle + 64'd50_000;
  foreach (late[i]) begin
    while (repair[late[i]] && model.data_next[late[i]] != model.producer[late[i]] && cycle < limit) @(posedge clk);
    check(model.data_next[late[i]] == model.producer[late[i]],
          $sformatf("late_random: round %0d group %0d did not send its %0d DATA before the slow groups started",
                    round, late[i], LATE_RANDOM_IDLE_SEGMENTS));
  end

  // SLOW GROUPS STREAM FROM FAST MEMORY
  // A slow group is kept more segments ahead than the buffer holds jobs, so
  // none of its DATA carries LAST. A DATA given LAST before the slowdown but
  // fetched after it would leave long after the next producer write, later
  // than the reference model allows. A group that node 1 holds at its lost
  // PSN ends the warmup well before its window could close.
  foreach (slow[i]) begin
    int unsigned g;
    g = slow[i];
    open_group(g, first[g], length[g], share[g]);
    if (repair[g]) begin
      lost[g] = psn_add(first[g], random.range(0, 1));
      rules.push_back(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_DATA, g, longint'(lost[g]), 1, 1));
      rules.push_back(network.add_rule(sal_tb_rule::DROP, 1, 0, OPC_NACK, g, -1, 1, 0));
    end
  end
  limit = cycle + 64'(LATE_RANDOM_WARMUP_MAX);
  warm_end = cycle + 64'(LATE_RANDOM_WARMUP);
  warm = 1'b0;
  while (cycle < limit && (cycle < warm_end || !warm)) begin
    @(posedge clk);
    warm = 1'b1;
    foreach (slow[i]) begin
      int unsigned g;
      g = slow[i];
      if (model.data_next[g] == first[g] ||
          (repair[g] && model.off(g, model.data_next[g]) <= model.off(g, lost[g]))) warm = 1'b0;
      if (repair[g] && psn_offset(lost[g], model.producer[g]) >= LATE_RANDOM_REPAIR_SPAN) limit = cycle;
      else late_random_supply(g, LATE_RANDOM_SLOW_LOW);
    end
  end

  // THE SLOW GROUPS' READS TAKE 30,000 CYCLES
  // A slow group keeps enough segments queued to fill every slot, and its
  // producer PSN stays put until the release, so its tail timer stays off.
  foreach (slow[i]) begin
    int unsigned g;
    int unsigned queued;
    g = slow[i];
    queued = psn_offset(model.data_next[g], model.producer[g]);
    if (queued < LATE_RANDOM_QUEUED) add_segments(g, LATE_RANDOM_QUEUED - queued);
  end
  foreach (slow[i]) memory[0].set_id_latency(slow[i], LATE_RANDOM_SLOW, LATE_RANDOM_SLOW);
  slow_cycle = cycle;
  foreach (slow[i]) begin
    int unsigned g;
    g = slow[i];
    if (!repair[g] || model.off(g, model.data_next[g]) <= model.off(g, lost[g])) continue;
    check(model.off(g, model.cum_ack[g]) <= model.off(g, lost[g]),
          $sformatf("late_random: round %0d an ACK of 0x%06x of group %0d covers the lost PSN 0x%06x", round,
                    model.cum_ack[g], g, lost[g]));
    network.inject(0, late_random_nack(g, lost[g]), 0);
    injected[g] = 1'b1;
  end
  settle_cycles = random.range(LATE_RANDOM_SETTLE_LOW, LATE_RANDOM_SETTLE_HIGH);
  wait_cycles(settle_cycles);

  first_return = slow_cycle + 64'(LATE_RANDOM_SLOW);
  foreach (memory[0].reads[i]) begin
    sal_tb_burst burst;
    burst = memory[0].reads[i];
    if (burst.ready_cycle >= slow_cycle + 64'(LATE_RANDOM_SLOW) && burst.ready_cycle < first_return) begin
      first_return = burst.ready_cycle;
    end
  end
  stretch_end = first_return - 64'(LATE_RANDOM_MARGIN);
  // A group with a read open holds at least one block of slots
  text = "";
  slots_held = 0;
  foreach (slow[i]) begin
    int unsigned g;
    g = slow[i];
    held[g] = memory[0].reads_of(g);
    if (held[g] != 0) slots_held += (length[g] + 1023) / 1024;
    text = {text, $sformatf(" %0d (%0d B, SHARE %0d%s) %0d reads;", g, length[g], share[g],
                            injected[g] ? $sformatf(", REPAIR 0x%06x", lost[g]) : "", held[g])};
  end
  $display("late_random: round %0d PARK_LIMIT %0d, %0d cycles after the slowdown at cycle %0d the slow groups hold:%s reads open:%s, so at least %0d slots; the first falls due at cycle %0d",
           round, park, settle_cycles, slow_cycle, text, memory[0].reads_text(), slots_held, first_return);

  // LATE GROUPS TURN ACTIVE
  network.sent_log.delete();
  network.log_on = 1'b1;
  mark = 0;
  foreach (late[i]) begin
    int unsigned g;
    g = late[i];
    started[g] = 1'b0;
    frames[g] = 0;
    first_end[g] = 0;
    longest_gap[g] = 0;
    longest_at[g] = 0;
    if (repair[g]) begin
      check(model.off(g, model.cum_ack[g]) <= model.off(g, lost[g]),
            $sformatf("late_random: round %0d an ACK of 0x%06x of group %0d covers the lost PSN 0x%06x", round,
                      model.cum_ack[g], g, lost[g]));
      network.inject(0, late_random_nack(g, lost[g]), 0);
      active[g] = cycle;
      add_segments(g, late_random_low(length[g]));
    end else begin
      add_segments(g, late_random_low(length[g]));
      active[g] = apb_done_cycle[0];
    end
  end

  // A late group may wait behind a full transmit buffer, then behind a few frames and fetches of every other late group in share order, and its own fetch, never behind a slow read
  foreach (late[i]) begin
    int unsigned g;
    g = late[i];
    gap_bound[g] = late_random_cost(length[g]) + 64'(LATE_RANDOM_SLACK);
    foreach (late[k]) begin
      int unsigned other;
      longint unsigned ahead;
      other = late[k];
      if (other == g) continue;
      ahead = (64'(late_random_weight(share[other])) + 64'(late_random_weight(share[g])) - 64'd1) /
              64'(late_random_weight(share[g])) + 64'(LATE_RANDOM_AHEAD_SLACK);
      gap_bound[g] += ahead * late_random_cost(length[other]);
    end
    first_bound[g] = late_random_drain() + gap_bound[g];
    check(active[g] + first_bound[g] < stretch_end,
          $sformatf("late_random: round %0d the bound of %0d cycles on group %0d's first frame reaches past the stretch",
                    round, first_bound[g], g));
  end

  // Late groups are kept supplied and followed until shortly before the
  // first slow read can return
  while (cycle < stretch_end) begin
    @(posedge clk);
    while (mark < network.sent_log.size()) begin
      sal_tb_frame frame;
      int unsigned g;
      frame = network.sent_log[mark];
      mark++;
      g = frame.group();
      if (frame.src_node != 0 || g >= GROUPS || (frame.opcode() != OPC_DATA && frame.opcode() != OPC_REPAIR)) continue;
      if (!is_late[g]) continue;
      if (first_end[g] == 0 && (repair[g] ? frame.opcode() == OPC_REPAIR && frame.psn() == lost[g] :
                                            frame.opcode() == OPC_DATA)) begin
        first_end[g] = frame.ready_cycle;
      end
      if (started[g] && frame.ready_cycle > last_end[g] && frame.ready_cycle - last_end[g] > longest_gap[g]) begin
        longest_gap[g] = frame.ready_cycle - last_end[g];
        longest_at[g] = frame.ready_cycle;
      end
      started[g] = 1'b1;
      last_end[g] = frame.ready_cycle;
      frames[g]++;
    end
    foreach (late[i]) begin
      int unsigned g;
      g = late[i];
      if (started[g] && late_random_dry(g)) last_end[g] = cycle;
      late_random_supply(g, late_random_low(length[g]));
    end
  end
  foreach (late[i]) begin
    int unsigned g;
    g = late[i];
    if (started[g] && !late_random_dry(g) && cycle - last_end[g] > longest_gap[g]) begin
      longest_gap[g] = cycle - last_end[g];
      longest_at[g] = cycle;
    end
  end
  network.log_on = 1'b0;
  network.sent_log.delete();
  slots_held = 0;
  foreach (slow[i]) if (memory[0].reads_of(slow[i]) != 0) slots_held += (length[slow[i]] + 1023) / 1024;
  $display("late_random: round %0d at the end of the stretch reads open:%s, so at least %0d slots held by slow groups",
           round, memory[0].reads_text(), slots_held);

  // CHECKS OF THE LATE GROUPS
  foreach (late[i]) begin
    int unsigned g;
    g = late[i];
    $display("late_random: round %0d group %0d (%s, %0d B, SHARE %0d) active at cycle %0d: first frame %s (bound %0d), %0d frames by cycle %0d, longest gap %0d ending at cycle %0d (bound %0d)",
             round, g, late_random_kind(repair[g], lost[g]), length[g], share[g], active[g],
             first_end[g] == 0 ? "never" : $sformatf("after %0d cycles", first_end[g] - active[g]), first_bound[g],
             frames[g], stretch_end, longest_gap[g], longest_at[g], gap_bound[g]);
    check(first_end[g] != 0 && first_end[g] <= active[g] + first_bound[g],
          $sformatf("late_random: round %0d group %0d's first %s %s its activation at cycle %0d, the bound is %0d and the first slow read returns at cycle %0d",
                    round, g, late_random_kind(repair[g], lost[g]),
                    first_end[g] == 0 ? $sformatf("had not left %0d cycles after", stretch_end - active[g]) :
                                        $sformatf("ended %0d cycles after", first_end[g] - active[g]),
                    active[g], first_bound[g], first_return));
    check(longest_gap[g] <= gap_bound[g],
          $sformatf("late_random: round %0d group %0d sent nothing for %0d cycles up to cycle %0d with segments queued, the bound is %0d",
                    round, g, longest_gap[g], longest_at[g], gap_bound[g]));
  end
  foreach (slow[i]) begin
    check(memory[0].reads_of(slow[i]) >= held[slow[i]],
          $sformatf("late_random: round %0d group %0d held %0d reads when the late groups started and %0d at the end of the stretch",
                    round, slow[i], held[slow[i]], memory[0].reads_of(slow[i])));
  end

  // RELEASE AND CLOSE
  foreach (slow[i]) begin
    memory[0].set_id_latency(slow[i], LATE_RANDOM_FAST_LOW, LATE_RANDOM_FAST_HIGH);
    memory[0].answer_now(slow[i]);
  end
  foreach (rules[i]) network.retire(rules[i]);
  released = cycle;
  foreach (groups[i]) wait_done(groups[i], 64'd400_000);
  foreach (groups[i]) model.final_check(groups[i], 0);
  $display("late_random: round %0d released at cycle %0d, every group done at cycle %0d", round, released, cycle);
  foreach (groups[i]) begin
    close_source_group(groups[i]);
    close_receiver_group(1, groups[i]);
  end
endtask

// +LATE_RANDOM_ROUNDS=n sets the number of rounds
task automatic test_late_random();
  int unsigned rounds;
  if (!$value$plusargs("LATE_RANDOM_ROUNDS=%d", rounds)) rounds = LATE_RANDOM_ROUNDS;
  setup(1, 64'(rounds) * 64'd200_000 + 64'd100_000, 64'd5151);
  start();
  producer_on = 1'b0;
  memory[0].set_backpressure(100, LATE_RANDOM_FAST_LOW, LATE_RANDOM_FAST_HIGH);
  for (int unsigned round = 0; round < rounds; round++) late_random_round(round);
  finish();
endtask
