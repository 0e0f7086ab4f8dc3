// Repairs per distinct lost PSN in the reference tree with 1 % independent loss
// of the source's frames at every receiver. Needs the tasks of the repair test.
localparam int unsigned REPAIR_LOSS_SEGMENTS = 150;
localparam int unsigned REPAIR_LOSS_PPM = 10_000;
localparam real REPAIR_LOSS_TARGET = 1.1;

task automatic test_repair_loss();
  psn_t first;
  int unsigned distinct;
  int unsigned lost_frames;
  int unsigned repairs;
  real per_psn;

  setup(REPAIR_RECEIVERS, 64'd1_500_000, 64'd5252);
  start();
  repair_plan_tree();
  source_ring_log2[0] = 12;
  first = psn_t'(random.next32());
  open_group(0, first, SEG_BYTES_MAX, 1);
  network.tracking = 1'b1;
  network.set_loss(seed ^ 64'h0BAD_5EED, 1, REPAIR_RECEIVERS, REPAIR_LOSS_PPM);
  stream(0, REPAIR_LOSS_SEGMENTS);
  wait_done(0, 64'd1_000_000);
  network.clear_loss();
  model.final_check(0, 0);

  distinct = 0;
  repairs = 0;
  for (int i = 0; i < int'(REPAIR_LOSS_SEGMENTS); i++) begin
    psn_t psn;
    bit lost;
    psn = psn_add(first, i);
    lost = 1'b0;
    for (int n = 1; n < int'(nodes); n++) lost |= network.lost_cycle.exists(network.key_port(n, 0, psn));
    if (lost) distinct++;
    if (network.repairs_sent.exists(network.key_psn(0, psn))) repairs += network.repairs_sent[network.key_psn(0, psn)];
  end
  lost_frames = 0;
  for (int n = 1; n < int'(nodes); n++) lost_frames += network.random_drops[n];
  per_psn = distinct == 0 ? 0.0 : real'(repairs) / real'(distinct);

  $display("repair loss: reference tree of %0d receivers, 1 %% loss of the source's frames at each, hop delay %0d ns",
           receivers, network.hop_delay * CYCLE_PS / 1000);
  $display("repair loss: %0d PSNs, %0d frames lost, %0d distinct PSNs lost, %0d repairs, %0.3f per lost PSN (target at most %0.1f)",
           REPAIR_LOSS_SEGMENTS, lost_frames, distinct, repairs, per_psn, REPAIR_LOSS_TARGET);
  for (int n = 1; n < 6; n++) $display("repair loss: aggregator %0d peak queue %0d bytes", n, network.peak_bytes[n]);
  check(distinct > 0 && per_psn <= REPAIR_LOSS_TARGET,
        $sformatf("repair loss: %0.3f repairs per distinct lost PSN", per_psn));
  finish();
endtask
