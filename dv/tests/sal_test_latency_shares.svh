// Repairs of a light group that shares the source with a heavy one, SHARE 1 against 15.
// A repair takes the next free transmit slot instead of waiting for its group's turn.
localparam int unsigned LATENCY_SHARES_LENGTH = 1024;
localparam int unsigned LATENCY_SHARES_LIGHT = 32;      // segments of the light group
localparam int unsigned LATENCY_SHARES_LOSSES = 6;

task automatic test_latency_shares();
  psn_t first[2];
  psn_t lost[$];
  longint unsigned frame_cycles;
  longint unsigned limit;
  longint unsigned worst;
  int unsigned wire_bytes;
  int unsigned frames;

  setup(1, 64'd2_000_000, 64'd3404);
  start();
  network.log_on = 1'b1;

  // Parking is off, so the heavy group stays eligible as long as it has data.
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  plan_tree();
  for (int g = 0; g < 2; g++) begin
    first[g] = psn_t'(random.next32());
    receiver_group(1, g, first[g], 1'b0);
    source_group(g, first[g], LATENCY_SHARES_LENGTH, g == 0 ? 15 : 1);
  end

  // Isolated losses in the light group, four of its segments apart
  for (int i = 0; i < int'(LATENCY_SHARES_LOSSES); i++) begin
    psn_t psn;
    psn = psn_add(first[1], 6 + 4 * i);
    lost.push_back(psn);
    void'(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_DATA, 1, longint'(psn), 1, 1));
  end
  stream(0, 16 * LATENCY_SHARES_LIGHT);
  stream(1, LATENCY_SHARES_LIGHT);
  wait_done(1, 64'd1_500_000);
  wait_done(0, 64'd1_500_000);
  model.final_check(0, 0);
  model.final_check(1, 0);

  // From the NACK reaching the source to the end of the REPAIR on the wire, the repair may
  // wait for the frames already fetched into the transmit buffer (one per 1 KiB slot, Budgets)
  // and the one on the wire, its own fetch within the host read budget of 2 us, and its own
  // frame. Waiting for the light group's turn would add up to 15 frames.
  wire_bytes = LATENCY_SHARES_LENGTH + HDR_BYTES + WIRE_OVERHEAD_BYTES;
  frames = TX_SLOTS + 2;
  frame_cycles = 64'(wire_bytes * LINE_COST_PER_BYTE / LINE_CREDIT_PER_CYCLE) + 64'd2;
  limit = 64'(frames) * frame_cycles + 64'(2 * CYCLES_PER_US);
  worst = 0;
  foreach (lost[k]) begin
    longint unsigned nack_at;
    longint unsigned repair_at;
    nack_at = 0;
    repair_at = 0;
    foreach (network.sent_log[i]) begin
      sal_tb_frame frame;
      frame = network.sent_log[i];
      if (frame.group() != 1) continue;
      if (nack_at == 0 && frame.src_node == 1 && frame.opcode() == OPC_NACK && frame.psn() == block_base(lost[k]) &&
          frame.bitmap()[6'(lost[k] - block_base(lost[k]))]) begin
        nack_at = frame.ready_cycle + network.hop_delay + 64'(HDR_BYTES / KEEP_W);
      end
      if (nack_at != 0 && repair_at == 0 && frame.src_node == 0 && frame.opcode() == OPC_REPAIR &&
          frame.psn() == lost[k]) begin
        repair_at = frame.ready_cycle;
      end
    end
    check(nack_at != 0 && repair_at != 0, $sformatf("no NACK and REPAIR found for light PSN 0x%06x", lost[k]));
    if (nack_at == 0 || repair_at == 0) continue;
    $display("latency_shares: PSN 0x%06x repaired %0d cycles after its NACK reached the source", lost[k],
             repair_at - nack_at);
    if (repair_at - nack_at > worst) worst = repair_at - nack_at;
    check(repair_at - nack_at <= limit,
          $sformatf("REPAIR of light PSN 0x%06x ended %0d cycles after its NACK, the bound is %0d", lost[k],
                    repair_at - nack_at, limit));
  end
  $display("latency_shares: worst %0d cycles, bound %0d, one frame %0d", worst, limit, frame_cycles);
  check(model.records_repair[1] == LATENCY_SHARES_LOSSES,
        $sformatf("%0d PSNs completed by REPAIR for %0d losses", model.records_repair[1], LATENCY_SHARES_LOSSES));
  finish();
endtask
