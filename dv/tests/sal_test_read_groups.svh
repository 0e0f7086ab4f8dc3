localparam int unsigned READ_GROUPS_LENGTH = 4096;
localparam int unsigned READ_GROUPS_LATENCY = 192;  // 2 us
localparam int unsigned READ_GROUPS_SEGMENTS = 240;  // over all groups of the run
localparam int unsigned READ_GROUPS_AHEAD = 16;  // posted beyond the last DATA sent
localparam int unsigned READ_GROUPS_ACK_DELAY = 12;  // plus four beats into the source
localparam int unsigned READ_GROUPS_PERCENT = 95;  // of the line rate, for MAC credit rounding
localparam int unsigned READ_GROUPS_RING_LOG2 = 10;
localparam int unsigned READ_GROUPS_HOP = 8;

// An ACK as node 1 sends it to the source
function automatic sal_tb_frame read_groups_ack(input int unsigned group, input psn_t psn);
  byte unsigned empty[$];
  return sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64, OPC_ACK, 0,
                             group, child_of[1], level_of[1], psn, bitmap_t'(0), empty);
endfunction

// +READ_GROUPS=n groups of full segments (1, 2, 4, 8 or 16, every 16/n-th
// group up to group 15) share 240 segments, with every host read answered
// 192 cycles after its AR. The testbench ACKs in place of the receiver, whose
// own ACKs are dropped, 12 cycles after the receiver holds a PSN. Sooner than
// that the source would release PSNs that the receiver still places. Sixteen reads cover 2 us at the
// line rate for any number of groups, so DATA must fill the line's share of
// the MAC bus between the points where a fifth and four fifths have left.
task automatic test_read_groups();
  int unsigned count;
  int unsigned stride;
  int unsigned each;
  int unsigned groups[$];
  psn_t acked[GROUPS];
  int unsigned sent;
  int unsigned wanted;
  int unsigned sent_total;
  int unsigned begin_count;
  int unsigned end_count;
  int unsigned measured;
  int unsigned open;
  int unsigned peak;
  int unsigned beats;
  longint unsigned begin_cycle;
  longint unsigned end_cycle;
  longint unsigned reads_sum;
  longint unsigned span;
  longint unsigned line_span;
  longint unsigned wire_bytes;
  longint unsigned fill;
  longint unsigned line_share;
  longint unsigned mean;
  bit all_acked;
  int unsigned left[GROUPS];
  longint unsigned left_cycle[GROUPS][$];
  int unsigned held;
  longint unsigned lag;
  longint unsigned lag_sum;
  longint unsigned lag_peak;
  int unsigned lag_count;
  string peaks;

  if (!$value$plusargs("READ_GROUPS=%d", count)) count = 8;
  setup(1, 64'd1_500_000, 64'd3163);
  start();
  if (!(count inside {1, 2, 4, 8, 16})) begin
    fail($sformatf("read_groups: +READ_GROUPS=%0d, expected 1, 2, 4, 8 or 16", count));
    finish();
  end

  reg_write(0, REG_PARK_LIMIT, 32'h0);
  reg_write(0, REG_PACE_RATE, 32'hFFFF);
  producer_batch = READ_GROUPS_AHEAD;
  network.hop_delay = 64'(READ_GROUPS_HOP);
  void'(network.add_rule(sal_tb_rule::DROP, 1, -1, int'(OPC_ACK), -1, -1, 1, 0));

  // GROUPS
  stride = GROUPS / count;
  each = READ_GROUPS_SEGMENTS / count;
  for (int unsigned g = stride - 1; g < GROUPS; g += stride) groups.push_back(g);
  foreach (groups[i]) begin
    source_ring_log2[groups[i]] = READ_GROUPS_RING_LOG2;
    memory[0].set_id_latency(groups[i], READ_GROUPS_LATENCY, READ_GROUPS_LATENCY);
    open_group(groups[i], psn_t'(random.next32()), READ_GROUPS_LENGTH, 1);
    acked[groups[i]] = model.start[groups[i]];
    left[groups[i]] = 0;
  end
  $display("read_groups: cycle %0d %0d groups of %0d segments open, reads answered after %0d cycles", cycle,
           count, each, READ_GROUPS_LATENCY);

  // FEED, ACK AND MEASURE
  begin_count = READ_GROUPS_SEGMENTS / 5;
  end_count = READ_GROUPS_SEGMENTS * 4 / 5;
  begin_cycle = 0;
  end_cycle = 0;
  reads_sum = 0;
  peak = 0;
  lag_sum = 0;
  lag_peak = 0;
  lag_count = 0;
  peaks = "";
  do begin
    @(posedge clk);
    sent_total = 0;
    all_acked = 1'b1;
    foreach (groups[i]) begin
      sent = model.off(groups[i], model.data_next[groups[i]]);
      wanted = sent + READ_GROUPS_AHEAD < each ? sent + READ_GROUPS_AHEAD : each;
      if (wanted > model.off(groups[i], target[groups[i]])) begin
        stream(groups[i], wanted - model.off(groups[i], target[groups[i]]));
      end
      for (int unsigned k = left[groups[i]]; k < sent; k++) left_cycle[groups[i]].push_back(cycle);
      left[groups[i]] = sent;
      held = model.based[1][groups[i]] ? model.off(groups[i], model.prefix[1][groups[i]]) : 0;
      if (held > model.off(groups[i], acked[groups[i]])) begin
        for (int unsigned k = model.off(groups[i], acked[groups[i]]); k < held; k++) begin
          lag = cycle + 64'(READ_GROUPS_ACK_DELAY) - left_cycle[groups[i]][k];
          lag_sum += lag;
          lag_count++;
          if (lag > lag_peak) lag_peak = lag;
        end
        acked[groups[i]] = model.prefix[1][groups[i]];
        network.inject(0, read_groups_ack(groups[i], acked[groups[i]]), 64'(READ_GROUPS_ACK_DELAY));
      end
      sent_total += sent;
      if (held != each) all_acked = 1'b0;
    end
    if (begin_cycle == 0 && sent_total >= begin_count) begin
      begin_cycle = cycle;
      memory[0].clear_read_peaks();
    end
    if (begin_cycle != 0 && end_cycle == 0) begin
      open = memory[0].reads.size();
      reads_sum += 64'(open);
      if (open > peak) peak = open;
      if (sent_total >= end_count) begin
        end_cycle = cycle;
        foreach (groups[g]) peaks = {peaks, $sformatf(" %0d", memory[0].peak_of(groups[g]))};
      end
    end
  end while (!all_acked);

  // FILL BETWEEN A FIFTH AND FOUR FIFTHS
  // A DATA takes its bytes plus the Ethernet, IP, UDP and transport headers on
  // the bus, and the wire overhead besides on the 10 Gb/s line.
  measured = end_count - begin_count;
  span = end_cycle - begin_cycle;
  beats = (READ_GROUPS_LENGTH + HDR_BYTES) / KEEP_W;
  wire_bytes = 64'(READ_GROUPS_LENGTH) + 64'(HDR_BYTES) + 64'(WIRE_OVERHEAD_BYTES);
  line_span = 64'(measured) * wire_bytes * 64'(LINE_COST_PER_BYTE) / 64'(LINE_CREDIT_PER_CYCLE);
  fill = 64'(measured) * 64'(beats) * 1000 / span;
  line_share = 64'(beats) * 64'(LINE_CREDIT_PER_CYCLE) * 1000 / (wire_bytes * 64'(LINE_COST_PER_BYTE));
  mean = reads_sum * 10 / span;
  $display("read_groups: %0d groups, %0d DATA from cycle %0d to %0d (%0d cycles), the line carries them in %0d",
           count, measured, begin_cycle, end_cycle, span, line_span);
  $display("read_groups: DATA fill %0d.%0d %% of the bus cycles, the line rate needs %0d.%0d %%, at least %0d %% of that",
           fill / 10, fill % 10, line_share / 10, line_share % 10, READ_GROUPS_PERCENT);
  $display("read_groups: reads in flight peak %0d, mean %0d.%0d, peaks by group%s", peak, mean / 10, mean % 10,
           peaks);
  $display("read_groups: ACKs reach the source %0d cycles after their DATA left on average, %0d at most",
           lag_sum / 64'(lag_count), lag_peak);
  check(span * 64'(READ_GROUPS_PERCENT) <= line_span * 100,
        $sformatf("read_groups: %0d groups, %0d DATA of %0d bytes took %0d cycles, the line carries them in %0d (fill %0d.%0d %% of the bus, line rate %0d.%0d %%)",
                  count, measured, READ_GROUPS_LENGTH, span, line_span, fill / 10, fill % 10, line_share / 10,
                  line_share % 10));

  foreach (groups[i]) begin
    wait_done(groups[i], 64'd200_000);
    model.final_check(groups[i], 0);
  end
  finish();
endtask
