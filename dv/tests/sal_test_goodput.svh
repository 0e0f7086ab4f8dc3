// New-data goodput of one group of full segments to eight receivers, each losing
// 1 % of the source's frames on its own. The steady state is cut into stretches
// of equal PSN count, which give the bound its spread.
localparam int unsigned GOODPUT_RECEIVERS = 8;
localparam int unsigned GOODPUT_STRETCHES = 16;  // +STRETCHES=<n>
localparam int unsigned GOODPUT_STRETCH = 32;    // PSNs per stretch
localparam int unsigned GOODPUT_EDGE = 40;      // PSNs left out at each end of the measurement
localparam int unsigned GOODPUT_LOSS_PPM = 10_000;
localparam real GOODPUT_TARGET = 0.88;          // of the line's payload rate
localparam real LINE_PAYLOAD_GBPS = 10.0 * 4096.0 / 4184.0;

// Cycle by which every receiver holds every PSN up to and including psn
function automatic longint unsigned goodput_prefix_cycle(input int unsigned group, input psn_t first,
                                                         input psn_t psn);
  longint unsigned latest;
  latest = 0;
  for (psn_t p = first; p != psn + 1'b1; p++) begin
    for (int n = 1; n < int'(nodes); n++) begin
      longint unsigned key;
      key = model.key_node(n, group, p);
      if (!model.record_cycle.exists(key)) return 64'hFFFF_FFFF_FFFF_FFFF;
      if (model.record_cycle[key] > latest) latest = model.record_cycle[key];
    end
  end
  return latest;
endfunction

function automatic real goodput_gbps(input int unsigned segments, input longint unsigned span_cycles);
  return real'(segments) * 4096.0 * 8.0 / (real'(span_cycles) * real'(CYCLE_PS) / 1000.0);
endfunction

task automatic test_goodput();
  psn_t first;
  longint unsigned begin_cycle;
  longint unsigned end_cycle;
  int unsigned stretches;
  int unsigned segments;
  longint unsigned boundary[$];
  longint unsigned whole_begin;
  longint unsigned whole_end;
  int unsigned lost_psns;
  int unsigned repairs;
  real bits[$];
  real spans[$];
  real steady;
  real sent;
  real half_width;
  real lower;
  real whole;

  setup(GOODPUT_RECEIVERS, 64'd3_000_000, 64'd4242);
  start();

  // A ring of 4,096 slots, so that only the window and the line limit the source
  source_ring_log2[0] = 12;
  first = psn_t'(random.next32());
  open_group(0, first, SEG_BYTES_MAX, 1);
  network.tracking = 1'b1;
  network.set_loss(seed ^ 64'h5EED_1055, 1, int'(nodes) - 1, GOODPUT_LOSS_PPM);

  stretches = GOODPUT_STRETCHES;
  if ($value$plusargs("STRETCHES=%d", stretches)) $display("goodput: %0d stretches from the command line", stretches);
  segments = 2 * GOODPUT_EDGE + stretches * GOODPUT_STRETCH;
  stream(0, segments);
  wait_done(0, 64'd2_500_000);
  network.clear_loss();
  model.final_check(0, 0);

  // STEADY STATE AND WHOLE RUN
  // Stretches are timed by the first DATA of their PSNs at the source. Timed by
  // completion at every receiver instead, each boundary moves with the repair
  // latency of a loss near it, which swamps the spread of the repair share.
  // Every PSN reaches every receiver, so both rates agree over the run.
  begin_cycle = goodput_prefix_cycle(0, first, psn_add(first, GOODPUT_EDGE));
  end_cycle = goodput_prefix_cycle(0, first, psn_add(first, segments - GOODPUT_EDGE));
  check(end_cycle > begin_cycle && end_cycle != 64'hFFFF_FFFF_FFFF_FFFF, "goodput: completion times missing");
  steady = goodput_gbps(segments - 2 * GOODPUT_EDGE, end_cycle - begin_cycle);
  for (int unsigned s = 0; s <= stretches; s++) begin
    longint unsigned key;
    key = network.key_psn(0, psn_add(first, GOODPUT_EDGE + s * GOODPUT_STRETCH));
    boundary.push_back(network.data_cycle.exists(key) ? network.data_cycle[key] : 0);
  end
  for (int unsigned s = 0; s < stretches; s++) begin
    check(boundary[s+1] > boundary[s], $sformatf("goodput: send times of stretch %0d missing", s));
    bits.push_back(real'(GOODPUT_STRETCH) * 4096.0 * 8.0);
    spans.push_back(real'(boundary[s+1] - boundary[s]) * real'(CYCLE_PS) / 1000.0);
  end
  sal_tb_stats::ratio_bound(bits, spans, sent, half_width);
  lower = sent - half_width;
  whole_begin = network.data_cycle.exists(network.key_psn(0, first)) ? network.data_cycle[network.key_psn(0, first)] : 0;
  whole_end = goodput_prefix_cycle(0, first, psn_add(first, segments - 1));
  check(whole_end > whole_begin && whole_end != 64'hFFFF_FFFF_FFFF_FFFF, "goodput: completion times missing");
  whole = goodput_gbps(segments, whole_end - whole_begin);

  lost_psns = 0;
  repairs = 0;
  for (int unsigned i = 0; i < segments; i++) begin
    bit lost;
    lost = 1'b0;
    for (int n = 1; n < int'(nodes); n++) lost |= network.lost_cycle.exists(network.key_port(n, 0, psn_add(first, i)));
    if (lost) lost_psns++;
  end
  repairs = model.sent[0][OPC_REPAIR];

  $display("goodput: %0d segments of 4096 bytes to %0d receivers, 1 %% loss each, hop delay %0d ns",
           segments, receivers, network.hop_delay * CYCLE_PS / 1000);
  $display("goodput: %0d distinct PSNs lost, %0d repairs, %0d SYNC probes", lost_psns, repairs,
           model.sent[0][OPC_SYNC]);
  for (int unsigned s = 0; s < stretches; s++) begin
    $display("goodput: stretch %0d, PSNs %0d to %0d: %0.1f %% of the line's payload rate", s,
             GOODPUT_EDGE + s * GOODPUT_STRETCH, GOODPUT_EDGE + (s + 1) * GOODPUT_STRETCH,
             100.0 * bits[s] / spans[s] / LINE_PAYLOAD_GBPS);
  end
  $display("goodput: steady state over PSNs %0d to %0d, completed at every receiver: %0.3f Gb/s, %0.1f %% of the line's payload rate (target %0.0f %%)",
           GOODPUT_EDGE, segments - GOODPUT_EDGE, steady, 100.0 * steady / LINE_PAYLOAD_GBPS, 100.0 * GOODPUT_TARGET);
  $display("goodput: the same PSNs sent in %0d stretches: %0.3f Gb/s, %0.1f %% of the line's payload rate, 95 %% lower bound %0.1f %%",
           stretches, sent, 100.0 * sent / LINE_PAYLOAD_GBPS, 100.0 * lower / LINE_PAYLOAD_GBPS);
  $display("goodput: first DATA to last completion: %0.3f Gb/s, %0.1f %% of the line's payload rate", whole,
           100.0 * whole / LINE_PAYLOAD_GBPS);
  for (int n = 1; n < int'(nodes); n++) begin
    $display("goodput: port %0d lost %0d frames, peak queue %0d bytes", n, network.random_drops[n],
             network.peak_bytes[n]);
  end
  $display("goodput: %0d us simulated", cycle / CYCLES_PER_US);

  // The bound is the ratio estimate over the stretches less t times its
  // standard error, with t for one degree fewer than the stretches
  check(steady >= GOODPUT_TARGET * LINE_PAYLOAD_GBPS,
        $sformatf("goodput %0.1f %% of the line's payload rate is under the %0.0f %% target",
                  100.0 * steady / LINE_PAYLOAD_GBPS, 100.0 * GOODPUT_TARGET));
  check(lower >= GOODPUT_TARGET * LINE_PAYLOAD_GBPS,
        $sformatf("goodput sent at %0.1f %% of the line's payload rate, 95 %% lower bound %0.1f %%, under the %0.0f %% target",
                  100.0 * sent / LINE_PAYLOAD_GBPS, 100.0 * lower / LINE_PAYLOAD_GBPS, 100.0 * GOODPUT_TARGET));
  finish();
endtask
