localparam int unsigned SLOW_QUADS_BURST = 5;          // group of the twelve buffered DATA
localparam int unsigned SLOW_QUADS_FULL = 6;           // group of the full segment
localparam int unsigned SLOW_QUADS_SHORT_LENGTH = 256;
localparam int unsigned SLOW_QUADS_SLOW_LATENCY = 4800;  // 50 us, groups 1 to 4
localparam int unsigned SLOW_QUADS_FAST_LOW = 8;
localparam int unsigned SLOW_QUADS_FAST_HIGH = 16;
localparam int unsigned SLOW_QUADS_SPACING = 150;      // cycles between the first DOORBELL writes
localparam int unsigned SLOW_QUADS_GAP = 20;           // full segment's DOORBELL to the burst's
localparam int unsigned SLOW_QUADS_MORE = 8;           // segments of the burst group's last DOORBELL
localparam int unsigned SLOW_QUADS_LOST = 5;           // offset of the PSN the receiver loses
localparam int unsigned SLOW_QUADS_PACE = 32'h0CDD;    // PACE_RATE at reset
localparam int unsigned SLOW_QUADS_TAIL_US = 100;
localparam int unsigned SLOW_QUADS_READ_CAP = 2;       // reads of one group with six active
localparam int unsigned SLOW_QUADS_FOLLOW = 20_000;

// Cycles of one frame with this payload at the pacer's rate, rounded up
function automatic longint unsigned slow_quads_frame_cycles(input int unsigned payload);
  return (64'(payload) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES)) * 64'd256 / 64'(SLOW_QUADS_PACE) + 64'd2;
endfunction

// Longest time from the last DOORBELL write and the NACK to the end of the last
// frame they ask for. The frames are the full segment, eight DATA, the REPAIR
// and a CONFIRM. The full segment's 16 reads may run two at a time, and its
// frame may wait until its last beat is in. The DOORBELL writes, the NACK and
// the picks take the rest.
function automatic longint unsigned slow_quads_limit();
  longint unsigned limit;
  limit = slow_quads_frame_cycles(SEG_BYTES_MAX);
  limit += 64'(SLOW_QUADS_MORE + 1) * slow_quads_frame_cycles(SLOW_QUADS_SHORT_LENGTH);
  limit += slow_quads_frame_cycles(0);
  limit += 64'(BURSTS_PER_SEG / SLOW_QUADS_READ_CAP) *
           (64'(SLOW_QUADS_FAST_HIGH) + 64'(SLOW_QUADS_READ_CAP) * 64'(BURST_BEATS));
  limit += 64'd128;
  return limit;
endfunction

// End of a frame counted from a cycle, or how long it was watched for
function automatic string slow_quads_late(input longint unsigned ended, input longint unsigned from);
  if (ended == 0) return $sformatf("had not left %0d cycles after", SLOW_QUADS_FOLLOW);
  return $sformatf("ended %0d cycles after", ended - from);
endfunction

// Groups 1 to 5 send 256-byte segments and group 6 full ones. Behind a stalled
// MAC the transmit buffer fills with twelve DATA of group 5 and one segment
// each of groups 1 to 4, whose host reads take 50 us. Once group 5's DATA have
// left, twelve slots are free while groups 1 to 4 still hold one slot each.
// Group 6's full segment, eight more DATA of group 5 and a REPAIR of group 5
// must then leave without waiting for those reads.
task automatic test_slow_quads();
  int unsigned order_group[8] = '{5, 1, 5, 2, 5, 3, 5, 4};
  int unsigned order_count[8] = '{3, 1, 3, 1, 3, 1, 3, 1};
  psn_t first[GROUPS];
  psn_t lost;
  int unsigned buffered;
  psn_t more;
  byte unsigned empty[$];
  longint unsigned asked;
  longint unsigned limit;
  longint unsigned full_end;
  longint unsigned repair_end;
  longint unsigned data_end;
  int unsigned mark;
  int unsigned data_seen;
  int unsigned waiting;

  setup(1, 64'd400_000, 64'd1771);
  start();
  producer_on = 1'b0;
  network.log_on = 1'b1;
  memory[0].set_backpressure(100, SLOW_QUADS_FAST_LOW, SLOW_QUADS_FAST_HIGH);
  for (int g = 1; g <= 4; g++) memory[0].set_id_latency(g, SLOW_QUADS_SLOW_LATENCY, SLOW_QUADS_SLOW_LATENCY);

  // A tail probe of groups 1 to 4 would fall due as their DATA return, and a
  // SYNC that overtakes its DATA cannot be judged from the wire, so the tail
  // interval is longer than the slow reads.
  reg_write(0, REG_TAIL_INTERVAL, 32'(SLOW_QUADS_TAIL_US));
  model.tail_interval_us = SLOW_QUADS_TAIL_US;

  for (int g = 1; g <= 6; g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], g == SLOW_QUADS_FULL ? SEG_BYTES_MAX : SLOW_QUADS_SHORT_LENGTH, 1);
  end
  lost = first[SLOW_QUADS_BURST] + psn_t'(SLOW_QUADS_LOST);
  void'(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_DATA, SLOW_QUADS_BURST, longint'(lost), 1, 1));

  // BUFFER FILLED BEHIND THE STALLED MAC
  mac_ready_percent[0] = 0;
  wait_cycles(100);
  buffered = 0;
  foreach (order_group[i]) begin
    if (order_group[i] == SLOW_QUADS_BURST) buffered += order_count[i];
    add_segments(order_group[i], order_count[i]);
    wait_cycles(SLOW_QUADS_SPACING);
  end
  while (memory[0].reads_of(SLOW_QUADS_BURST) != 0) @(posedge clk);
  for (int g = 1; g <= 4; g++) begin
    check(memory[0].reads_of(g) == 1,
          $sformatf("slow_quads: group %0d has %0d reads open behind the stalled MAC, expected its one segment's",
                    g, memory[0].reads_of(g)));
  end
  check(network.sent_log.size() == 0, "slow_quads: a frame left while the MAC held tready low");

  // Group 5's twelve DATA leave
  mac_ready_percent[0] = 100;
  wait_sent(SLOW_QUADS_BURST, first[SLOW_QUADS_BURST] + psn_t'(buffered));
  $display("slow_quads: cycle %0d group %0d sent its %0d DATA, reads open:%s", cycle, SLOW_QUADS_BURST, buffered,
           memory[0].reads_text());

  // FULL SEGMENT, MORE DATA AND A REPAIR
  mark = network.sent_log.size();
  add_segments(SLOW_QUADS_FULL, 1);
  wait_cycles(SLOW_QUADS_GAP);
  more = model.producer[SLOW_QUADS_BURST];
  add_segments(SLOW_QUADS_BURST, SLOW_QUADS_MORE);
  asked = apb_done_cycle[0];
  check(model.off(SLOW_QUADS_BURST, model.cum_ack[SLOW_QUADS_BURST]) <= SLOW_QUADS_LOST,
        $sformatf("slow_quads: an ACK of 0x%06x covers the PSN 0x%06x to be NACKed",
                  model.cum_ack[SLOW_QUADS_BURST], lost));
  network.inject(0, sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64,
                                        OPC_NACK, 0, SLOW_QUADS_BURST, child_of[1], level_of[1], block_base(lost),
                                        64'h1 << (lost - block_base(lost)), empty), 0);

  // Each frame is followed past the bound, so that a late one shows how late
  limit = slow_quads_limit();
  full_end = 0;
  repair_end = 0;
  data_end = 0;
  data_seen = 0;
  waiting = 0;
  while ((full_end == 0 || repair_end == 0 || data_seen < SLOW_QUADS_MORE || cycle <= asked + limit) &&
         cycle < asked + 64'(SLOW_QUADS_FOLLOW)) begin
    @(posedge clk);
    if (cycle == asked + limit) begin
      for (int g = 1; g <= 4; g++) if (memory[0].reads_of(g) == 1 && model.data_next[g] == first[g]) waiting++;
    end
    while (mark < network.sent_log.size()) begin
      sal_tb_frame frame;
      frame = network.sent_log[mark];
      mark++;
      if (frame.src_node != 0) continue;
      if (frame.group() == SLOW_QUADS_FULL && frame.opcode() == OPC_DATA) full_end = frame.ready_cycle;
      if (frame.group() == SLOW_QUADS_BURST && frame.opcode() == OPC_REPAIR && frame.psn() == lost) begin
        repair_end = frame.ready_cycle;
      end
      if (frame.group() == SLOW_QUADS_BURST && frame.opcode() == OPC_DATA &&
          model.off(SLOW_QUADS_BURST, frame.psn()) >= model.off(SLOW_QUADS_BURST, more)) begin
        data_seen++;
        data_end = frame.ready_cycle;
      end
    end
  end
  if (data_seen < SLOW_QUADS_MORE) data_end = 0;
  $display("slow_quads: DOORBELL writes and NACK at cycle %0d, the full segment %s them, the last of %0d new DATA %s them, the REPAIR %s them, bound %0d",
           asked, slow_quads_late(full_end, asked), data_seen, slow_quads_late(data_end, asked),
           slow_quads_late(repair_end, asked), limit);
  check(full_end != 0 && full_end <= asked + limit,
        $sformatf("slow_quads: group %0d's full segment %s the DOORBELL writes, the bound is %0d", SLOW_QUADS_FULL,
                  slow_quads_late(full_end, asked), limit));
  check(data_end != 0 && data_end <= asked + limit,
        $sformatf("slow_quads: the last of group %0d's %0d new DATA %s the DOORBELL writes, the bound is %0d",
                  SLOW_QUADS_BURST, SLOW_QUADS_MORE, slow_quads_late(data_end, asked), limit));
  check(repair_end != 0 && repair_end <= asked + limit,
        $sformatf("slow_quads: the REPAIR of group %0d PSN 0x%06x %s the NACK, the bound is %0d", SLOW_QUADS_BURST,
                  lost, slow_quads_late(repair_end, asked), limit));

  // Groups 1 to 4 waited on host memory throughout the bound
  check(waiting == 4, $sformatf("slow_quads: only %0d of groups 1 to 4 still waited on their read at the end of the bound",
                                waiting));

  // Everything completes once the slow reads return
  for (int g = 1; g <= 6; g++) wait_done(g, 64'd200_000);
  for (int g = 1; g <= 6; g++) model.final_check(g, 0);
  expect_clean(1);
  finish();
endtask
