// The source's MAC holds tready low under a DATA of group 9 and NACKs of six other
// groups fill the CONFIRM queue, so that a NACK and an ACK of group 4 wait in the
// source. Group 4 is disabled, waited for and enabled again at the same START_PSN
// with its first segments fetched. When the MAC lets go, neither old frame may act.
localparam int unsigned REOPEN_SOURCE_ACK_GROUP = 4;
localparam int unsigned REOPEN_SOURCE_ACK_BLOCKER = 9;
localparam int unsigned REOPEN_SOURCE_ACK_LENGTH = 64;
localparam int unsigned REOPEN_SOURCE_ACK_SENT = 40;
localparam int unsigned REOPEN_SOURCE_ACK_HELD = 5;    // the leaf's consumer holds its ACK here
localparam int unsigned REOPEN_SOURCE_ACK_NACKED = 8;  // old NACK, between the ACKs
localparam int unsigned REOPEN_SOURCE_ACK_ACKED = 12;  // old ACK, reached by the new run's fetches
localparam int unsigned REOPEN_SOURCE_ACK_NEW = 100;
int unsigned reopen_source_ack_fillers[6] = '{0, 1, 2, 3, 5, 6};

// A NACK or ACK as node 1 sends it to the source
function automatic sal_tb_frame reopen_source_ack_frame(input int unsigned opcode, input int unsigned group,
                                                        input psn_t psn, input bitmap_t bitmap);
  byte unsigned empty[$];
  return sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64, opcode, 0,
                             group, child_of[1], level_of[1], psn, bitmap, empty);
endfunction

// Source frames of the group from a point of the log on, by opcode
function automatic int unsigned reopen_source_ack_count(input int unsigned mark, input int opcode,
                                                        input string what);
  int unsigned count;
  count = 0;
  for (int i = int'(mark); i < network.sent_log.size(); i++) begin
    if (network.sent_log[i].src_node == 0 && int'(network.sent_log[i].opcode()) == opcode &&
        network.sent_log[i].group() == REOPEN_SOURCE_ACK_GROUP) begin
      count++;
      $display("reopen_source_ack: %s: cycle %0d source sends %s", what, network.sent_log[i].ready_cycle,
               network.sent_log[i].describe());
    end
  end
  return count;
endfunction

task automatic reopen_source_ack_status(input string what, output psn_t ack, output psn_t next_psn,
                                        output psn_t released);
  logic [31:0] value;
  reg_read(0, group_reg(REOPEN_SOURCE_ACK_GROUP, G_STATUS_A), value);
  ack = psn_t'(value);
  reg_read(0, group_reg(REOPEN_SOURCE_ACK_GROUP, G_STATUS_B), value);
  next_psn = psn_t'(value);
  reg_read(0, group_reg(REOPEN_SOURCE_ACK_GROUP, G_STATUS_C), value);
  released = psn_t'(value);
  $display("reopen_source_ack: %s: cycle %0d cumulative ACK 0x%06x, next PSN 0x%06x, released PSN 0x%06x", what,
           cycle, ack, next_psn, released);
endtask

task automatic test_reopen_source_ack();
  int unsigned counts_before[STATS];
  int unsigned counts_after[STATS];
  int unsigned counts_end[STATS];
  psn_t first;
  psn_t filler_first[6];
  psn_t ack;
  psn_t next_psn;
  psn_t released;
  longint unsigned limit;
  int unsigned mark;
  int unsigned count;

  setup(1, 64'd600_000, 64'd8311);
  start();
  network.log_on = 1'b1;
  receiver_ring_log2 = 9;
  plan_tree();

  // Groups whose released PSNs the NACKs below name, one CONFIRM each
  foreach (reopen_source_ack_fillers[i]) begin
    filler_first[i] = block_base(psn_t'(random.next32()));
    open_group(reopen_source_ack_fillers[i], filler_first[i], REOPEN_SOURCE_ACK_LENGTH, 1);
    stream(reopen_source_ack_fillers[i], 8);
  end
  foreach (reopen_source_ack_fillers[i]) wait_done(reopen_source_ack_fillers[i], 64'd100_000);
  open_group(REOPEN_SOURCE_ACK_BLOCKER, psn_t'(random.next32()), 256, 1);

  // OLD RUN
  // 40 DATA sent with the leaf's ACK held at S + 5
  first = block_base(psn_t'(random.next32()));
  consumer_hold[1][REOPEN_SOURCE_ACK_GROUP] = 1'b1;
  receiver_group(1, REOPEN_SOURCE_ACK_GROUP, first, 1'b0);
  reg_write(1, group_reg(REOPEN_SOURCE_ACK_GROUP, G_DOORBELL), 32'(first + psn_t'(REOPEN_SOURCE_ACK_HELD)));
  model.set_consumer(1, REOPEN_SOURCE_ACK_GROUP, first + psn_t'(REOPEN_SOURCE_ACK_HELD));
  source_group(REOPEN_SOURCE_ACK_GROUP, first, REOPEN_SOURCE_ACK_LENGTH, 1);
  stream(REOPEN_SOURCE_ACK_GROUP, REOPEN_SOURCE_ACK_SENT);
  wait_sent(REOPEN_SOURCE_ACK_GROUP, first + psn_t'(REOPEN_SOURCE_ACK_SENT));
  limit = cycle + 64'd50_000;
  while (model.cum_ack[REOPEN_SOURCE_ACK_GROUP] != first + psn_t'(REOPEN_SOURCE_ACK_HELD) && cycle < limit)
    @(posedge clk);
  wait_cycles(100);
  reopen_source_ack_status("old run", ack, next_psn, released);
  check(ack == first + psn_t'(REOPEN_SOURCE_ACK_HELD), "the old run's cumulative ACK is not at S + 5");

  // MAC HELD
  // One DATA of group 9 holds the MAC and leaves the other transmit slots free.
  mac_ready_percent[0] = 0;
  stream(REOPEN_SOURCE_ACK_BLOCKER, 1);
  while (!sal_mac_tvalid[0]) @(posedge clk);
  wait_cycles(100);
  stats_read(0, counts_before);

  // CONFIRM QUEUE FULL
  foreach (reopen_source_ack_fillers[i]) begin
    network.inject(0, reopen_source_ack_frame(OPC_NACK, reopen_source_ack_fillers[i], filler_first[i], bitmap_t'(1)),
                   longint'(i) * 20);
  end
  wait_cycles(300);
  network.inject(0, reopen_source_ack_frame(OPC_NACK, REOPEN_SOURCE_ACK_GROUP, first,
                                            bitmap_t'(1) << REOPEN_SOURCE_ACK_NACKED), 0);
  network.inject(0, reopen_source_ack_frame(OPC_ACK, REOPEN_SOURCE_ACK_GROUP,
                                            first + psn_t'(REOPEN_SOURCE_ACK_ACKED), '0), 20);
  wait_cycles(300);
  stats_read(0, counts_after);
  reopen_source_ack_status("NACK and ACK in the source", ack, next_psn, released);
  $display("reopen_source_ack: cycle %0d MAC tvalid %0b, %0d NACKs and %0d ACKs received, RELEASED_ERROR moved by %0d, DROP_NO_BUFFER by %0d, REPAIR_HELD by %0d, ACK_OLD by %0d, ACK_ERROR by %0d",
           cycle, sal_mac_tvalid[0], counts_after[ST_RX_NACK] - counts_before[ST_RX_NACK],
           counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK],
           counts_after[ST_RELEASED_ERROR] - counts_before[ST_RELEASED_ERROR],
           counts_after[ST_DROP_NO_BUFFER] - counts_before[ST_DROP_NO_BUFFER],
           counts_after[ST_REPAIR_HELD] - counts_before[ST_REPAIR_HELD],
           counts_after[ST_ACK_OLD] - counts_before[ST_ACK_OLD],
           counts_after[ST_ACK_ERROR] - counts_before[ST_ACK_ERROR]);
  check(counts_after[ST_RX_ACK] - counts_before[ST_RX_ACK] != 0 && ack == first + psn_t'(REOPEN_SOURCE_ACK_HELD),
        $sformatf("the old ACK of 0x%06x does not wait in the source: cumulative ACK 0x%06x",
                  first + psn_t'(REOPEN_SOURCE_ACK_ACKED), ack));

  // REOPEN
  // The leaf starts again as well, and the new run's first segments are fetched
  // into the free transmit slots while the MAC still holds.
  close_source_group(REOPEN_SOURCE_ACK_GROUP);
  close_receiver_group(1, REOPEN_SOURCE_ACK_GROUP);
  consumer_hold[1][REOPEN_SOURCE_ACK_GROUP] = 1'b0;
  receiver_group(1, REOPEN_SOURCE_ACK_GROUP, first, 1'b0);
  source_group(REOPEN_SOURCE_ACK_GROUP, first, REOPEN_SOURCE_ACK_LENGTH, 1);
  mark = network.sent_log.size();
  stream(REOPEN_SOURCE_ACK_GROUP, REOPEN_SOURCE_ACK_NEW);
  limit = cycle + 64'd10_000;
  do begin
    wait_cycles(200);
    reopen_source_ack_status("new run fetching", ack, next_psn, released);
  end while (psn_offset(first, next_psn) <= REOPEN_SOURCE_ACK_ACKED && cycle < limit);
  check(ack == first && released == first,
        $sformatf("the new run's cumulative ACK 0x%06x or released PSN 0x%06x is not its START_PSN before the MAC lets go",
                  ack, released));
  stats_read(0, counts_after);

  // MAC LETS GO
  // The new run's DATA leave behind the CONFIRMs, so the leaf cannot have ACKed
  // S + 12 when the old frames are taken.
  mac_ready_percent[0] = 100;
  wait_cycles(40);
  reopen_source_ack_status("MAC let go", ack, next_psn, released);
  check(psn_offset(first, ack) < REOPEN_SOURCE_ACK_ACKED || !psn_before(model.cum_ack[REOPEN_SOURCE_ACK_GROUP], ack),
        $sformatf("the old ACK advanced the new run's cumulative ACK to 0x%06x, the leaf has ACKed 0x%06x", ack,
                  model.cum_ack[REOPEN_SOURCE_ACK_GROUP]));
  wait_done(REOPEN_SOURCE_ACK_GROUP, 64'd200_000);
  stats_read(0, counts_end);
  $display("reopen_source_ack: after the release ACK_OLD moved by %0d, ACK_ERROR by %0d, BEYOND_NEXT_ERROR by %0d, REPAIR_HELD by %0d, RELEASED_ERROR by %0d",
           counts_end[ST_ACK_OLD] - counts_after[ST_ACK_OLD], counts_end[ST_ACK_ERROR] - counts_after[ST_ACK_ERROR],
           counts_end[ST_BEYOND_NEXT_ERROR] - counts_after[ST_BEYOND_NEXT_ERROR],
           counts_end[ST_REPAIR_HELD] - counts_after[ST_REPAIR_HELD],
           counts_end[ST_RELEASED_ERROR] - counts_after[ST_RELEASED_ERROR]);
  check(counts_end[ST_ACK_ERROR] == counts_after[ST_ACK_ERROR] &&
        counts_end[ST_BEYOND_NEXT_ERROR] == counts_after[ST_BEYOND_NEXT_ERROR],
        "an old frame was judged in the new run (ACK_ERROR or BEYOND_NEXT_ERROR moved)");
  count = reopen_source_ack_count(mark, OPC_REPAIR, "new run") + reopen_source_ack_count(mark, OPC_CONFIRM, "new run");
  check(count == 0, $sformatf("%0d REPAIR or CONFIRM of group %0d sent in the new run, which lost nothing", count,
                              REOPEN_SOURCE_ACK_GROUP));
  model.final_check(REOPEN_SOURCE_ACK_GROUP, 0);
  reopen_source_ack_status("new run done", ack, next_psn, released);
  check(ack == first + psn_t'(REOPEN_SOURCE_ACK_NEW) && released == ack,
        $sformatf("the new run ends with cumulative ACK 0x%06x and released PSN 0x%06x, expected 0x%06x", ack,
                  released, first + psn_t'(REOPEN_SOURCE_ACK_NEW)));

  wait_done(REOPEN_SOURCE_ACK_BLOCKER, 64'd200_000);
  finish();
endtask
