// A REPAIR whose host read is slow while the cumulative ACK passes its PSN. The released
// PSN must wait for it, so the ring slot is not refilled before the REPAIR has its data.
localparam int unsigned RELEASE_HOLD_LENGTH = 256;
localparam int unsigned RELEASE_HOLD_SEGMENTS = 1400;
localparam int unsigned RELEASE_HOLD_LEAF = 4;     // dropped, readmitted, misses a PSN
localparam int unsigned RELEASE_HOLD_PARENT = 2;
localparam int unsigned RELEASE_HOLD_HOLDER = 5;   // holds the cumulative ACK from the other subtree
localparam int unsigned RELEASE_HOLD_INTERVAL_US = 30;

function automatic bit release_hold_reading(input psn_t psn);
  addr_t slot;
  int unsigned index;
  index = 32'(psn) % (32'd1 << source_ring_log2[0]);
  slot = ring_base(0) + addr_t'(index) * 48'd4096;
  foreach (memory[0].reads[i]) begin
    if (memory[0].reads[i].addr >= slot && memory[0].reads[i].addr < slot + 48'd4096) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_release_hold();
  psn_t first;
  psn_t held;
  psn_t missing;
  psn_t edge_psn;
  longint unsigned limit;
  longint unsigned key;
  sal_tb_rule silence;
  bit passed;
  int unsigned lost;

  setup(5, 64'd3_000_000, 64'd3101);
  start();
  network.log_on = 1'b1;

  // root 1, nodes 2 and 3 at level 2, leaf 4 under 2 and leaf 5 under 3
  parent_of[1] = 0;
  parent_of[2] = 1;
  parent_of[3] = 1;
  parent_of[4] = 2;
  parent_of[5] = 3;
  for (int n = 1; n < int'(nodes); n++) begin
    reg_write(n, REG_ACK_INTERVAL, 32'(RELEASE_HOLD_INTERVAL_US));
    reg_write(n, REG_MISSED_LIMIT, 32'd2);
  end
  reg_write(RELEASE_HOLD_PARENT, REG_IRQ_ENABLE, 32'h4);

  // With 512 ring entries the holder's own ACK is its consumer PSN.
  receiver_ring_log2 = 9;
  first = psn_t'(random.next32());
  held = block_base(psn_add(first, 64)) + 24'd37;
  missing = block_base(psn_add(first, 64)) + 24'd266;
  edge_psn = block_base(held) + psn_t'(WINDOW_PSNS);
  consumer_hold[RELEASE_HOLD_HOLDER][0] = 1'b1;
  open_group(0, first, RELEASE_HOLD_LENGTH, 1);
  reg_write(RELEASE_HOLD_HOLDER, group_reg(0, G_DOORBELL), 32'(held));
  model.set_consumer(RELEASE_HOLD_HOLDER, 0, held);

  // The leaf is silent, so its parent drops it, and it misses one PSN inside the window.
  silence = network.add_rule(sal_tb_rule::DROP, RELEASE_HOLD_LEAF, -1, -1, -1, -1, 1, 0);
  model.live[RELEASE_HOLD_LEAF][0] = 1'b0;
  void'(network.add_rule(sal_tb_rule::DROP, 0, RELEASE_HOLD_LEAF, OPC_DATA, 0, longint'(missing), 1, 1));
  stream(0, RELEASE_HOLD_SEGMENTS);
  wait_sent(0, edge_psn);
  limit = cycle + 64'(4 * RELEASE_HOLD_INTERVAL_US * CYCLES_PER_US);
  while (!host_irq[RELEASE_HOLD_PARENT] && cycle < limit) @(posedge clk);
  check(host_irq[RELEASE_HOLD_PARENT] == 1'b1, "the silent leaf was never dropped");
  $display("release_hold: ACK held at 0x%06x, leaf %0d misses 0x%06x, source at 0x%06x", held, RELEASE_HOLD_LEAF,
           missing, model.data_next[0]);

  // SLOW REPAIR READ
  // Reads of the group are held, then the leaf speaks again. Its NACK brings a REPAIR job
  // while the missing PSN is still inside [cumulative ACK, next PSN).
  memory[0].read_hold_ids[0] = 1'b1;
  network.retire(silence);
  limit = cycle + 64'd300 * CYCLES_PER_US;
  while (!release_hold_reading(missing) && cycle < limit) @(posedge clk);
  check(release_hold_reading(missing), $sformatf("no REPAIR read of PSN 0x%06x was issued", missing));
  check(model.off(0, model.cum_ack[0]) <= model.off(0, missing), "the ACK passed the missing PSN before its NACK");

  // THE OTHER SUBTREE CATCHES UP
  // The readmitted leaf does not count until it reaches the reported minimum, so the ACK
  // passes the missing PSN while its REPAIR still waits for data.
  consumer_hold[RELEASE_HOLD_HOLDER][0] = 1'b0;
  passed = 1'b0;
  limit = cycle + 64'd150 * CYCLES_PER_US;
  while (cycle < limit) begin
    @(posedge clk);
    if (model.off(0, model.cum_ack[0]) > model.off(0, missing)) passed = 1'b1;
    if (model.off(0, model.released[0]) > model.off(0, missing) && release_hold_reading(missing)) begin
      fail($sformatf("released PSN 0x%06x passed PSN 0x%06x while its REPAIR read is open", model.released[0],
                     missing));
      break;
    end
  end
  check(passed, $sformatf("the cumulative ACK stayed at 0x%06x, never past 0x%06x", model.cum_ack[0], missing));
  $display("release_hold: ACK 0x%06x, released 0x%06x, producer 0x%06x while the REPAIR read waits",
           model.cum_ack[0], model.released[0], model.producer[0]);

  // Every REPAIR on the wire carries the ring contents of its own PSN, which the model
  // checks byte for byte.
  memory[0].read_hold_ids[0] = 1'b0;
  wait_done(0, 64'd2_000_000);
  model.final_check(0, 0);

  // The leaf completes the missing PSN once, from the REPAIR or as LOST after the release.
  key = model.key_node(RELEASE_HOLD_LEAF, 0, missing);
  check(model.record_status.exists(key), $sformatf("leaf never completed PSN 0x%06x", missing));
  check(model.prefix[RELEASE_HOLD_LEAF][0] == model.data_next[0],
        $sformatf("leaf completed up to 0x%06x of 0x%06x", model.prefix[RELEASE_HOLD_LEAF][0], model.data_next[0]));
  stat_read(RELEASE_HOLD_LEAF, ST_LOST, lost);
  check(lost == (model.record_status.exists(key) && model.record_status[key] == 8'd2 ? 1 : 0),
        $sformatf("leaf counted %0d LOST", lost));
  $display("release_hold: leaf completed PSN 0x%06x %s, %0d REPAIRs sent", missing,
           model.record_status.exists(key) && model.record_status[key] == 8'd1 ? "by REPAIR" : "as LOST",
           network.logged(0, OPC_REPAIR, 0));
  stat_expect(RELEASE_HOLD_PARENT, ST_CHILD_READMIT, 1);
  finish();
endtask
