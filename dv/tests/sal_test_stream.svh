// Loss-free streaming: one group byte for byte, then sixteen groups by share.
localparam int unsigned STREAM_SEGMENTS = 200;
localparam int unsigned STREAM_MEASURED = 640;
localparam int unsigned STREAM_WARM_UP = 16;

// ONE GROUP
// SEG_LEN may only change while the group is disabled, so every batch reopens
// the group and carries on from the PSN where the last batch ended.
task automatic stream_one_group();
  int unsigned edge_lengths[$] = '{0, 1, 15, 16, 17, 255, 256, 257, 4095, 4096};
  psn_t next;
  int unsigned done;
  int unsigned batch;
  int unsigned length;
  next = psn_t'(random.next32());
  done = 0;
  while (done < STREAM_SEGMENTS) begin
    batch = random.range(1, 40);
    if (batch > STREAM_SEGMENTS - done) batch = STREAM_SEGMENTS - done;
    length = edge_lengths.size() != 0 ? edge_lengths.pop_front() : random.range(0, SEG_BYTES_MAX);
    $display("stream: batch of %0d segments of %0d bytes from PSN 0x%06x", batch, length, next);
    open_group(0, next, length, 1);
    stream(0, batch);
    wait_done(0, 64'd400_000);
    model.final_check(0, 0);
    close_source_group(0);
    close_receiver_group(1, 0);
    next = psn_add(next, batch);
    done += batch;
  end
endtask

// SHARES
// Parking is off, so every group stays eligible until its data runs out.
task automatic stream_shares();
  int unsigned weight[GROUPS];
  int unsigned total_weight;
  int unsigned count[GROUPS];
  int unsigned wanted;
  psn_t first[GROUPS];
  reg_write(0, REG_PARK_LIMIT, 32'h0);
  total_weight = 0;
  for (int g = 0; g < GROUPS; g++) begin
    int unsigned share;
    share = random.range(0, 15);
    weight[g] = share == 0 ? 1 : share;
    total_weight += weight[g];
    first[g] = psn_t'(random.next32());
    plan_tree();
    receiver_group(1, g, first[g], 1'b0);
    source_group(g, first[g], SEG_BYTES_MAX, share);
  end
  model.data_log.delete();
  for (int g = 0; g < GROUPS; g++) begin
    wanted = (STREAM_MEASURED + STREAM_WARM_UP) * weight[g] / total_weight + 48;
    stream(g, wanted);
  end
  for (int g = 0; g < GROUPS; g++) wait_done(g, 64'd2_000_000);
  for (int g = 0; g < GROUPS; g++) model.final_check(g, 0);

  for (int g = 0; g < GROUPS; g++) count[g] = 0;
  for (int i = STREAM_WARM_UP; i < int'(STREAM_WARM_UP + STREAM_MEASURED); i++) count[model.data_log[i]]++;
  for (int g = 0; g < GROUPS; g++) begin
    int expected_x16;
    int deviation_x16;
    expected_x16 = int'(STREAM_MEASURED * 16 * weight[g] / total_weight);
    deviation_x16 = int'(count[g] * 16) - expected_x16;
    if (deviation_x16 < 0) deviation_x16 = -deviation_x16;
    $display("shares: group %0d weight %0d got %0d of %0d slots, expected %0d.%02d", g, weight[g], count[g],
             STREAM_MEASURED, expected_x16 / 16, (expected_x16 % 16) * 100 / 16);
    // The rule allows two slots per group and this run is held to one. The full
    // segments that the transmit buffer holds (four slots each) are added, because
    // the wire shows segments in the order their fetches complete, not in pick order.
    check(deviation_x16 <= int'(16 * (1 + TX_SLOTS / 4)),
          $sformatf("group %0d share off by more than %0d slots", g, 1 + TX_SLOTS / 4));
  end
endtask

task automatic test_stream();
  setup(1, 64'd3_000_000, 64'd101);
  start();
  stream_one_group();
  // short segments at line rate outrun placement, and the receiver may drop some
  expect_clean(0, 1'b1);
  expect_clean(1, 1'b1);
  clear_stats();
  stream_shares();
  expect_clean(0);
  expect_clean(1);
  finish();
endtask
