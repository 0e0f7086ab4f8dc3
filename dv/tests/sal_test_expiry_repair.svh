// A REPAIR that meets the expiry of its own range, first the suppression draw and then
// the retry. The testbench plays the source, so it places every frame to the cycle, and
// sweeps the REPAIR across each expiry.
localparam int unsigned EXPIRY_REPAIR_LENGTH = 64;
localparam int unsigned EXPIRY_REPAIR_RETRY_US = 20;
localparam int unsigned EXPIRY_REPAIR_NODE = 1;  // the root, at level 1
localparam int EXPIRY_REPAIR_EARLY = -800;        // cycles from the expected retry
localparam int EXPIRY_REPAIR_LATE = 400;
localparam int EXPIRY_REPAIR_DRAW_LATE = 240;      // cycles from the gap, past any first expiry

int unsigned expiry_repair_mark;

task automatic expiry_repair_send(input int node, input int unsigned opcode, input psn_t psn);
  network.inject(node, source_frame(0, opcode, psn, '0, 0), 0);
  model.note_sent(0, psn);
endtask

// NACK frames of the node since the mark that ask for psn, and the send cycle of the last
function automatic int unsigned expiry_repair_nacks(input psn_t psn, output longint unsigned last);
  int unsigned count;
  count = 0;
  last = 0;
  for (int i = int'(expiry_repair_mark); i < network.sent_log.size(); i++) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.src_node == EXPIRY_REPAIR_NODE && frame.opcode() == OPC_NACK && frame.psn() == block_base(psn) &&
        frame.bitmap()[6'(psn - block_base(psn))]) begin
      count++;
      last = frame.ready_cycle;
    end
  end
  return count;
endfunction

// Send cycle of the root's last NACK, which lies a fixed time after a microsecond tick
function automatic bit expiry_repair_nacks_any(output longint unsigned last);
  last = 0;
  foreach (network.sent_log[i]) begin
    if (network.sent_log[i].src_node == EXPIRY_REPAIR_NODE && network.sent_log[i].opcode() == OPC_NACK) begin
      last = network.sent_log[i].ready_cycle;
    end
  end
  return last != 0;
endfunction

// One PSN lost at the root only. The root NACKs it after one tick, the testbench does not
// answer, and the REPAIR is sent offset cycles from the expected retry.
task automatic expiry_repair_trial(input psn_t missing, input int offset, output bit retried);
  longint unsigned first_nack;
  longint unsigned last;
  longint unsigned deadline;
  int unsigned absorbed_before;
  int unsigned absorbed;
  int unsigned count;

  stat_read(EXPIRY_REPAIR_NODE, ST_NACK_ABSORBED, absorbed);
  absorbed_before = absorbed;
  expiry_repair_mark = network.sent_log.size();
  model.ring_write(0, missing - 1'b1, salt_for(0, missing - 1'b1));
  model.ring_write(0, missing, salt_for(0, missing));
  model.ring_write(0, missing + 1'b1, salt_for(0, missing + 1'b1));
  expiry_repair_send(1, OPC_DATA, missing - 1'b1);
  expiry_repair_send(2, OPC_DATA, missing - 1'b1);
  expiry_repair_send(2, OPC_DATA, missing);
  expiry_repair_send(1, OPC_DATA, missing + 1'b1);
  expiry_repair_send(2, OPC_DATA, missing + 1'b1);

  // FIRST NACK
  deadline = cycle + 64'd20 * CYCLES_PER_US;
  while (expiry_repair_nacks(missing, first_nack) == 0) begin
    @(posedge clk);
    if (cycle > deadline) begin
      fail($sformatf("no NACK for PSN 0x%06x within 20 us of its gap", missing));
      return;
    end
  end

  // REPAIR AROUND THE RETRY
  while (cycle < first_nack + 64'(EXPIRY_REPAIR_RETRY_US * CYCLES_PER_US) + 64'(longint'(offset))) @(posedge clk);
  network.inject(EXPIRY_REPAIR_NODE, source_frame(0, OPC_REPAIR, missing, '0, 0), 0);

  deadline = cycle + 64'(3 * EXPIRY_REPAIR_RETRY_US * CYCLES_PER_US);
  while (model.off(0, model.prefix[EXPIRY_REPAIR_NODE][0]) <= model.off(0, missing + 1'b1)) begin
    @(posedge clk);
    if (cycle > deadline) begin
      fail($sformatf("PSN 0x%06x not completed at the root after its REPAIR", missing));
      return;
    end
  end

  // A second retry would show a received bit lost to the expiry's write-back.
  wait_cycles(EXPIRY_REPAIR_RETRY_US * CYCLES_PER_US + 500);
  count = expiry_repair_nacks(missing, last);
  check(count == 1 || count == 2,
        $sformatf("%0d NACKs for PSN 0x%06x, expected the first and at most one retry", count, missing));
  retried = count >= 2;
  stat_read(EXPIRY_REPAIR_NODE, ST_NACK_ABSORBED, absorbed);
  $display("expiry_repair: PSN 0x%06x REPAIR at %0d cycles from the retry: %s, %0d NACKs absorbed", missing, offset,
           retried ? "retry sent" : "no retry", absorbed - absorbed_before);
endtask

// The gap opens on a chosen phase of the microsecond tick, taken from the root's last NACK,
// and the REPAIR follows the gap-opening DATA by offset cycles. The draw is 0, so the range
// expires at the first tick after the gap.
task automatic expiry_repair_draw_trial(input psn_t missing, input int phase, input int offset,
                                        output bit nacked);
  longint unsigned reference;
  longint unsigned last;
  longint unsigned deadline;
  int unsigned count;

  void'(expiry_repair_nacks_any(reference));
  expiry_repair_mark = network.sent_log.size();
  model.ring_write(0, missing - 1'b1, salt_for(0, missing - 1'b1));
  model.ring_write(0, missing, salt_for(0, missing));
  model.ring_write(0, missing + 1'b1, salt_for(0, missing + 1'b1));
  expiry_repair_send(1, OPC_DATA, missing - 1'b1);
  expiry_repair_send(2, OPC_DATA, missing - 1'b1);
  expiry_repair_send(2, OPC_DATA, missing);
  expiry_repair_send(2, OPC_DATA, missing + 1'b1);
  wait_cycles(400);
  while ((cycle - reference) % 64'(CYCLES_PER_US) != 64'(phase)) @(posedge clk);
  expiry_repair_send(1, OPC_DATA, missing + 1'b1);
  network.inject(EXPIRY_REPAIR_NODE, source_frame(0, OPC_REPAIR, missing, '0, 0), 64'(offset));

  deadline = cycle + 64'(3 * EXPIRY_REPAIR_RETRY_US * CYCLES_PER_US);
  while (model.off(0, model.prefix[EXPIRY_REPAIR_NODE][0]) <= model.off(0, missing + 1'b1)) begin
    @(posedge clk);
    if (cycle > deadline) begin
      fail($sformatf("PSN 0x%06x not completed at the root after its REPAIR", missing));
      return;
    end
  end
  wait_cycles(EXPIRY_REPAIR_RETRY_US * CYCLES_PER_US + 500);
  count = expiry_repair_nacks(missing, last);
  check(count <= 1, $sformatf("%0d NACKs for PSN 0x%06x, expected at most the first", count, missing));
  nacked = count != 0;
  $display("expiry_repair: PSN 0x%06x gap at tick phase %0d, REPAIR %0d cycles behind: %s", missing, phase, offset,
           nacked ? "NACK sent" : "no NACK");
endtask

task automatic test_expiry_repair();
  psn_t first;
  psn_t next;
  int low;
  int high;
  int trials;
  bit retried;
  bit nacked;
  int phase;
  int unsigned nack_frames;
  int unsigned value;

  setup(2, 64'd2_000_000, 64'd1303);
  start();
  network.log_on = 1'b1;

  // Root 1 at level 1 with leaf 2. A draw from [0, SUPP_INTERVAL x 1) is always 0, so the
  // root NACKs at the first tick after a gap. The holdoff is well inside the retry delay.
  for (int n = 1; n <= 2; n++) begin
    reg_write(n, REG_SUPP_INTERVAL, 32'd1);
    reg_write(n, REG_RETRY_DELAY, 32'(EXPIRY_REPAIR_RETRY_US));
    reg_write(n, REG_HOLDOFF, 32'd4);
  end
  parent_of[1] = 0;
  parent_of[2] = 1;
  plan_tree();
  first = psn_t'(random.next32());
  receiver_group(2, 0, first, 1'b0);
  receiver_group(1, 0, first, 1'b0);

  // The source build keeps group 0 disabled; the model follows the testbench's frames.
  model.source_enable(0, first, EXPIRY_REPAIR_LENGTH);
  model.enabled[0] = 1'b0;
  salt_epoch[0] = random.next32();
  model.ring_write(0, first, salt_for(0, first));
  expiry_repair_send(1, OPC_DATA, first);
  expiry_repair_send(2, OPC_DATA, first);
  wait_cycles(2000);
  next = first + 24'd2;

  // SWEEP
  // The outcome must step once from no retry to a retry as the REPAIR moves later.
  low = EXPIRY_REPAIR_EARLY;
  high = EXPIRY_REPAIR_LATE;
  expiry_repair_trial(next, low, retried);
  next += 24'd3;
  check(!retried, "a REPAIR 800 cycles before the retry did not stop it");
  expiry_repair_trial(next, high, retried);
  next += 24'd3;
  check(retried, "a REPAIR 400 cycles after the retry came before it");
  trials = 2;
  while (high - low > 1 && errors == 0) begin
    int middle;
    middle = (low + high) / 2;
    expiry_repair_trial(next, middle, retried);
    next += 24'd3;
    trials++;
    if (retried) high = middle;
    else low = middle;
  end
  $display("expiry_repair: the REPAIR stops the retry up to %0d cycles from it and not from %0d (%0d trials)", low,
           high, trials);

  // Both sides of the meeting again, once each
  expiry_repair_trial(next, low, retried);
  next += 24'd3;
  if (retried) $display("expiry_repair: the trial at %0d gave a retry the second time", low);
  expiry_repair_trial(next, high, retried);
  next += 24'd3;
  if (!retried) $display("expiry_repair: the trial at %0d gave no retry the second time", high);
  trials += 2;

  // SWEEP OVER THE FIRST EXPIRY
  // A REPAIR right behind the gap-opening DATA comes before the first tick unless the gap
  // opened just before it, so the phase moves by half a tick when it does not.
  phase = 0;
  expiry_repair_draw_trial(next, phase, 0, nacked);
  next += 24'd3;
  trials++;
  if (nacked) begin
    phase = CYCLES_PER_US / 2;
    expiry_repair_draw_trial(next, phase, 0, nacked);
    next += 24'd3;
    trials++;
  end
  check(!nacked, "a REPAIR right behind the gap never came before the first expiry");
  expiry_repair_draw_trial(next, phase, EXPIRY_REPAIR_DRAW_LATE, nacked);
  next += 24'd3;
  trials++;
  check(nacked, "a REPAIR 240 cycles behind the gap came before the first expiry");
  low = 0;
  high = EXPIRY_REPAIR_DRAW_LATE;
  while (high - low > 1 && errors == 0) begin
    int middle;
    middle = (low + high) / 2;
    expiry_repair_draw_trial(next, phase, middle, nacked);
    next += 24'd3;
    trials++;
    if (nacked) high = middle;
    else low = middle;
  end
  $display("expiry_repair: at tick phase %0d the REPAIR stops the first NACK up to %0d cycles behind the gap",
           phase, low);
  $display("expiry_repair: and no longer from %0d cycles", high);

  // Every PSN completes once, every REPAIR was taken once, and the NACK counters match the wire.
  wait_cycles(4000);
  model.final_check(0, 0);
  check(model.records_repair[EXPIRY_REPAIR_NODE] == 32'(trials),
        $sformatf("the root completed %0d PSNs by REPAIR in %0d trials", model.records_repair[EXPIRY_REPAIR_NODE],
                  trials));
  stat_expect(EXPIRY_REPAIR_NODE, ST_DUPLICATE, 0);
  stat_expect(EXPIRY_REPAIR_NODE, ST_RX_REPAIR, 32'(trials));
  stat_expect(EXPIRY_REPAIR_NODE, ST_LOST, 0);
  nack_frames = network.logged(EXPIRY_REPAIR_NODE, OPC_NACK, 0);
  stat_expect(EXPIRY_REPAIR_NODE, ST_TX_NACK, nack_frames);
  stat_expect(EXPIRY_REPAIR_NODE, ST_NACK_SENT, nack_frames);
  stat_read(EXPIRY_REPAIR_NODE, ST_NACK_ABSORBED, value);
  $display("expiry_repair: %0d NACK frames sent, %0d NACKs absorbed at the root", nack_frames, value);
  stat_expect(2, ST_TX_NACK, 0);
  finish();
endtask
