// ACK load at an aggregator of eight children: 16 groups, each fed one full
// segment at a time, share about 90 % of the line, with the source paced for
// F = 8 and G = 16.
localparam int unsigned ACK_LOAD_RECEIVERS = 9;
localparam int unsigned ACK_LOAD_ROOT = 1;
localparam int unsigned ACK_LOAD_WARM_US = 128;
localparam int unsigned ACK_LOAD_MEASURE_US = 768;       // three ACK intervals
localparam int unsigned ACK_LOAD_INTERVAL_US = 256;      // ACK_INTERVAL at its default
localparam int unsigned ACK_LOAD_PACE_RATE = 32'h0C01;   // P = 92.2 %
localparam real ACK_LOAD_SHARE = 0.90;

// Cycles between two segments of one group for the line share wanted
function automatic longint unsigned ack_load_period();
  real segment_cycles;
  segment_cycles = real'(4096 + HDR_BYTES + WIRE_OVERHEAD_BYTES) * real'(LINE_COST_PER_BYTE) /
                   real'(LINE_CREDIT_PER_CYCLE);
  return longint'(segment_cycles * real'(GROUPS) / ACK_LOAD_SHARE);
endfunction

task automatic test_ack_load();
  psn_t first[GROUPS];
  longint unsigned period;
  longint unsigned window_begin;
  longint unsigned window_cycles;
  longint unsigned control_bytes;
  longint unsigned group_bytes;
  longint unsigned acks_before[NODES_MAX];
  int unsigned acks_from[NODES_MAX];
  real control_share;
  real data_share;
  real allowance;
  real intervals;
  int unsigned peak_frames;
  int unsigned ack_limit;
  bit feeding;

  setup(ACK_LOAD_RECEIVERS, 64'd1_000_000, 64'd3131);
  start();
  reg_write(0, REG_PACE_RATE, ACK_LOAD_PACE_RATE);
  for (int g = 0; g < GROUPS; g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], SEG_BYTES_MAX, 1);
  end
  check(child_mask_of(ACK_LOAD_ROOT) == 8'hFF, "ack load: the root does not have eight children");

  // FEED
  // Each group gets one segment per period, the groups spread evenly over it.
  period = ack_load_period();
  feeding = 1'b1;
  for (int g = 0; g < GROUPS; g++) begin
    automatic int group = g;
    fork
      begin
        wait_cycles(32'(period * 64'(group) / GROUPS));
        while (feeding) begin
          stream(group, 1);
          wait_cycles(32'(period));
        end
      end
    join_none
  end

  // MEASURE
  wait_cycles(ACK_LOAD_WARM_US * CYCLES_PER_US);
  network.clear_peaks();
  for (int n = 0; n < int'(nodes); n++) acks_before[n] = 64'(model.sent[n][OPC_ACK]);
  window_begin = cycle;
  wait_cycles(ACK_LOAD_MEASURE_US * CYCLES_PER_US);
  window_cycles = cycle - window_begin;
  feeding = 1'b0;

  control_bytes = network.port_bytes[ACK_LOAD_ROOT][OPC_ACK] + network.port_bytes[ACK_LOAD_ROOT][OPC_NACK];
  group_bytes = 0;
  for (int op = OPC_DATA; op <= OPC_SYNC; op++) begin
    if (op != OPC_ACK && op != OPC_NACK) group_bytes += network.port_bytes[ACK_LOAD_ROOT][op];
  end
  control_share = real'(control_bytes) * real'(LINE_COST_PER_BYTE) / (real'(window_cycles) * real'(LINE_CREDIT_PER_CYCLE));
  data_share = real'(group_bytes) * real'(LINE_COST_PER_BYTE) / (real'(window_cycles) * real'(LINE_CREDIT_PER_CYCLE));
  // the pacer rule's room for ACKs, without its NACK margin
  allowance = 8.0 * (88.0 / (64.0 * 4184.0) + 2.0 * real'(GROUPS) * 88.0 / (real'(ACK_LOAD_INTERVAL_US) * 1250.0));
  intervals = real'(window_cycles) / real'(ACK_LOAD_INTERVAL_US * CYCLES_PER_US);
  peak_frames = (network.peak_bytes[ACK_LOAD_ROOT] + 4159) / 4160;

  $display("ack load: %0d groups, a segment per group every %0d cycles, PACE_RATE 0x%04x, hop delay %0d ns",
           GROUPS, period, ACK_LOAD_PACE_RATE, network.hop_delay * CYCLE_PS / 1000);
  $display("ack load: over %0d us the root's port took %0.2f %% of the line in group frames and %0.2f %% in ACKs and NACKs (%0d ACK, %0d NACK frames), the rule allows %0.2f %%",
           window_cycles / 64'(CYCLES_PER_US), 100.0 * data_share, 100.0 * control_share,
           network.port_frames[ACK_LOAD_ROOT][OPC_ACK], network.port_frames[ACK_LOAD_ROOT][OPC_NACK], 100.0 * allowance);
  $display("ack load: peak queue at the root's port %0d bytes (about %0d full segments), %0d overflow drops",
           network.peak_bytes[ACK_LOAD_ROOT], peak_frames, network.overflow_drops[ACK_LOAD_ROOT]);
  // Per group and interval at most one quiet-time or SYNC round and one interval
  // ACK, an interval cut at each end of the window, and the block crossings
  ack_limit = GROUPS * (2 * (int'($ceil(intervals)) + 1) + int'($ceil(real'(window_cycles) / real'(period) / 64.0)) + 1);
  for (int n = 2; n < int'(nodes); n++) begin
    acks_from[n] = model.sent[n][OPC_ACK] - 32'(acks_before[n]);
    $display("ack load: child %0d sent %0d ACKs, %0.2f per group and ACK interval", n, acks_from[n],
             real'(acks_from[n]) / (real'(GROUPS) * intervals));
    check(acks_from[n] <= ack_limit, $sformatf("ack load: child %0d sent %0d ACKs in %0d us, at most %0d expected",
                                               n, acks_from[n], window_cycles / 64'(CYCLES_PER_US), ack_limit));
  end
  check(data_share > ACK_LOAD_SHARE - 0.05, $sformatf("ack load: the group frames took only %0.2f %% of the line",
                                                   100.0 * data_share));
  check(control_share <= allowance, $sformatf("ack load: ACKs and NACKs took %0.2f %% of the root's port, the rule allows %0.2f %%",
                                              100.0 * control_share, 100.0 * allowance));
  check(network.overflow_drops[ACK_LOAD_ROOT] == 0, "ack load: the root's port dropped frames");

  // DRAIN
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd400_000);
  for (int g = 0; g < GROUPS; g++) model.final_check(g, 0);
  finish();
endtask
