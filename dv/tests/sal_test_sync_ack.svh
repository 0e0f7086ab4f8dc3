// A child's ACK that arrives right behind a SYNC is judged against the highest PSN
// that the SYNC set. The source's segments of 16 bytes come from the testbench and
// the node's only child is virtual.
localparam int unsigned SYNC_ACK_GROUP = 1;
localparam int unsigned SYNC_ACK_CHILD = 0;
localparam int unsigned SYNC_ACK_LENGTH = 16;
localparam int unsigned SYNC_ACK_ROUNDS = 24;
localparam int unsigned SYNC_ACK_DELAY_MAX = 8;  // cycles from the SYNC's last beat to the ACK
localparam psn_t SYNC_ACK_START = 24'h3d;
localparam longint unsigned SYNC_ACK_REPORT_CYCLES = 64'd4000;

int unsigned sync_ack_ends;  // frames into node 1

task automatic sync_ack_monitor();
  sync_ack_ends = 0;
  forever begin
    @(posedge clk);
    if (mac_sal_tvalid[1] && mac_sal_tlast[1]) sync_ack_ends++;
  end
endtask

// DATA first onwards, a gap, SYNC s and the child's ACK of s. With a delay of 0 the
// ACK follows the SYNC on the line at once, otherwise it is released that many cycles
// after the SYNC's last beat. The gap is repaired afterwards, and the node's own ACK
// must then reach s with the child counted.
task automatic sync_ack_round(input int unsigned round, input psn_t first, input int unsigned data_count,
                              input int unsigned gap, input int unsigned delay, output psn_t sync_psn,
                              output bit ignored);
  int unsigned counts_before[STATS];
  int unsigned counts_after[STATS];
  int unsigned ends;
  logic [31:0] highest;
  logic [31:0] reported;
  longint unsigned waited;
  string what;

  sync_psn = psn_add(first, data_count + gap);
  what = $sformatf("round %0d (DATA 0x%06x to 0x%06x, SYNC 0x%06x, ACK %0d cycles behind)", round, first,
                   psn_add(first, data_count - 1), sync_psn, delay);
  for (int i = 0; i < int'(data_count + gap); i++) begin
    model.ring_write(SYNC_ACK_GROUP, psn_add(first, i), salt_for(SYNC_ACK_GROUP, psn_add(first, i)));
    model.note_sent(SYNC_ACK_GROUP, psn_add(first, i));
  end
  stats_read(1, counts_before);

  // DATA, SYNC AND ACK
  // The round's last DATA carries LAST (flags 2).
  ends = sync_ack_ends;
  for (int i = 0; i < int'(data_count); i++) begin
    network.inject(1, source_frame(SYNC_ACK_GROUP, OPC_DATA, psn_add(first, i), '0,
                                   i == int'(data_count) - 1 ? 2 : 0), 0);
  end
  network.inject(1, source_frame(SYNC_ACK_GROUP, OPC_SYNC, sync_psn, '0, 0), 0);
  if (delay == 0) begin
    network.inject(1, child_frame(1, SYNC_ACK_CHILD, SYNC_ACK_GROUP, OPC_ACK, sync_psn, '0), 0);
  end else begin
    while (sync_ack_ends < ends + data_count + 1) @(posedge clk);
    network.inject(1, child_frame(1, SYNC_ACK_CHILD, SYNC_ACK_GROUP, OPC_ACK, sync_psn, '0), longint'(delay));
  end
  while (sync_ack_ends < ends + data_count + 2) @(posedge clk);
  wait_cycles(400);

  // THE ACK IS TAKEN
  stats_read(1, counts_after);
  reg_read(1, group_reg(SYNC_ACK_GROUP, G_STATUS_B), highest);
  ignored = counts_after[ST_ACK_IGNORED] != counts_before[ST_ACK_IGNORED];
  $display("sync_ack: %s, highest 0x%06x, ACK_IGNORED moved by %0d", what, psn_t'(highest),
           counts_after[ST_ACK_IGNORED] - counts_before[ST_ACK_IGNORED]);
  check(counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK] == 1 && counts_after[ST_RX_SYNC] - counts_before[ST_RX_SYNC] == 1,
        $sformatf("%s: %0d child ACKs and %0d SYNCs received, expected 1 each", what,
                  counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK], counts_after[ST_RX_SYNC] - counts_before[ST_RX_SYNC]));
  check(psn_t'(highest) == sync_psn - 1'b1, $sformatf("%s: STATUS_B reads 0x%06x, expected 0x%06x", what,
                                                      psn_t'(highest), sync_psn - 1'b1));
  check(!ignored, $sformatf("%s: the child's ACK of 0x%06x was ignored", what, sync_psn));

  // REPAIRS, THEN THE NODE'S ACK
  for (int i = 0; i < int'(gap); i++) begin
    network.inject(1, source_frame(SYNC_ACK_GROUP, OPC_REPAIR, psn_add(first, data_count + i), '0, 0), 0);
  end
  waited = 0;
  while ((!model.ack_sent_valid[1][SYNC_ACK_GROUP] || model.ack_sent[1][SYNC_ACK_GROUP] != sync_psn) &&
         waited < SYNC_ACK_REPORT_CYCLES) begin
    wait_cycles(16);
    waited += 16;
  end
  stats_read(1, counts_after);
  reg_read(1, group_reg(SYNC_ACK_GROUP, G_STATUS_C), reported);
  check(psn_t'(reported) == sync_psn && model.ack_sent[1][SYNC_ACK_GROUP] == sync_psn,
        $sformatf("%s: the node's last ACK is 0x%06x (STATUS_C 0x%06x) %0d cycles after the repairs, expected 0x%06x",
                  what, model.ack_sent[1][SYNC_ACK_GROUP], psn_t'(reported), waited, sync_psn));
  check(counts_after[ST_CHILD_DROP] == counts_before[ST_CHILD_DROP],
        $sformatf("%s: the child was dropped", what));
endtask

task automatic test_sync_ack();
  psn_t next;
  psn_t sync_psn;
  bit ignored;
  int unsigned ignored_rounds;

  setup(1, 64'd600_000, 64'd4211);
  start();
  producer_on = 1'b0;
  plan_tree();
  reg_write(1, REG_ACK_INTERVAL, 32'd10);
  model.set_virtual_child(SYNC_ACK_GROUP, 1, SYNC_ACK_CHILD);
  network.virtual_ip_ok[virtual_child_ip(SYNC_ACK_CHILD)] = 1'b1;
  virtual_mask[1] = 8'h1 << SYNC_ACK_CHILD;
  receiver_ring_log2 = 12;
  receiver_group(1, SYNC_ACK_GROUP, SYNC_ACK_START, 1'b0);
  source_group(SYNC_ACK_GROUP, SYNC_ACK_START, SYNC_ACK_LENGTH, 1);
  memory[1].set_backpressure(100, 0, 4);

  // The child reports the start, so the restart gate opens and its ACK is known.
  network.inject(1, child_frame(1, SYNC_ACK_CHILD, SYNC_ACK_GROUP, OPC_ACK, SYNC_ACK_START, '0), 0);
  wait_cycles(1000);
  fork
    sync_ack_monitor();
  join_none

  // FIRST ROUND
  // DATA 0x3d to 0x41, 0x42 lost, SYNC 0x43 and the ACK of 0x43 right behind it
  ignored_rounds = 0;
  sync_ack_round(0, SYNC_ACK_START, 5, 1, 0, sync_psn, ignored);
  if (ignored) ignored_rounds++;

  // RANDOM ROUNDS
  next = sync_psn;
  for (int unsigned round = 1; round <= SYNC_ACK_ROUNDS; round++) begin
    int unsigned data_count;
    int unsigned gap;
    int unsigned delay;
    data_count = random.range(1, 6);
    gap = random.range(1, 5);
    delay = random.range(0, SYNC_ACK_DELAY_MAX);
    sync_ack_round(round, next, data_count, gap, delay, sync_psn, ignored);
    if (ignored) ignored_rounds++;
    next = sync_psn;
  end
  $display("sync_ack: the child's ACK was ignored in %0d of %0d rounds", ignored_rounds, SYNC_ACK_ROUNDS + 1);

  wait_cycles(2000);
  model.final_check(SYNC_ACK_GROUP, 0);
  expect_clean(1);
  finish();
endtask
