// Two groups of a receiver each owe an ACK for a SYNC while the MAC takes a beat in
// 30 % of cycles. The group whose ACK waits behind the other's is disabled, and its
// ACK must never be offered after the register write.
localparam int unsigned DISABLE_QUEUED_ACK_READY_PERCENT = 30;
localparam int unsigned DISABLE_QUEUED_ACK_GROUP_BEAT = 2;   // beat holding the opcode and group bytes
localparam int unsigned DISABLE_QUEUED_ACK_TRIES = 4;

longint unsigned disable_queued_ack_offer[$];  // first cycle each frame of node 1 was offered
int unsigned     disable_queued_ack_group[$];
int unsigned     disable_queued_ack_opcode[$];
int unsigned     disable_queued_ack_offers;    // frames offered so far, group known or not

// Frames node 1 offers to its MAC, by first offer cycle, group and opcode
task automatic disable_queued_ack_monitor();
  bit offered;
  int unsigned beat;
  longint unsigned offer;
  offered = 1'b0;
  beat = 0;
  disable_queued_ack_offers = 0;
  forever begin
    @(posedge clk);
    if (sal_mac_tvalid[1] && !offered) begin
      offered = 1'b1;
      offer = cycle;
      beat = 0;
      disable_queued_ack_offers++;
    end
    if (offered && sal_mac_tvalid[1] && beat == DISABLE_QUEUED_ACK_GROUP_BEAT && mac_sal_tready[1]) begin
      disable_queued_ack_offer.push_back(offer);
      disable_queued_ack_group.push_back(32'(sal_mac_tdata[1][8*(44-32)+:8]));
      disable_queued_ack_opcode.push_back(32'(sal_mac_tdata[1][8*(42-32)+:8]));
    end
    if (sal_mac_tvalid[1] && mac_sal_tready[1]) begin
      beat++;
      if (sal_mac_tlast[1]) offered = 1'b0;
    end
  end
endtask

task automatic test_disable_queued_ack();
  psn_t first[GROUPS];
  int unsigned mark;
  int unsigned offers;
  int unsigned hits;
  int unsigned late;
  int unsigned groups[2] = '{2, 3};

  setup(1, 64'd600_000, 64'd3409);
  start();
  producer_on = 1'b0;
  plan_tree();
  fork
    disable_queued_ack_monitor();
  join_none
  hits = 0;
  late = 0;

  // Each try opens both groups, asks both for an ACK and disables group 3 once
  // the first ACK, normally group 2's, is offered to the MAC.
  for (int unsigned attempt = 0; attempt < DISABLE_QUEUED_ACK_TRIES; attempt++) begin
    int unsigned closed;
    longint unsigned written;
    mac_ready_percent[1] = 100;
    foreach (groups[i]) begin
      first[groups[i]] = psn_t'(random.next32());
      receiver_group(1, groups[i], first[groups[i]], 1'b0);
      if (attempt == 0) source_group(groups[i], first[groups[i]], 0, 1);
    end
    wait_cycles(20 * CYCLES_PER_US);

    mac_ready_percent[1] = DISABLE_QUEUED_ACK_READY_PERCENT;
    mark = disable_queued_ack_offer.size();
    offers = disable_queued_ack_offers;
    foreach (groups[i]) network.inject(1, source_frame(groups[i], OPC_SYNC, first[groups[i]], '0, 0), 0);
    while (disable_queued_ack_offers == offers) @(posedge clk);
    closed = groups[1];
    close_receiver_group(1, closed);
    written = model.disable_cycle[1][closed];
    wait_cycles(500);

    // The case is met when the other group's ACK went first and the closed
    // group's ACK had not been offered by the register write.
    if (disable_queued_ack_offer.size() > mark && disable_queued_ack_group[mark] != closed) begin
      bit early;
      early = 1'b0;
      for (int i = mark; i < disable_queued_ack_offer.size(); i++) begin
        if (disable_queued_ack_group[i] == closed && disable_queued_ack_offer[i] <= written) early = 1'b1;
      end
      if (!early) hits++;
    end
    for (int i = mark; i < disable_queued_ack_offer.size(); i++) begin
      if (disable_queued_ack_group[i] == closed && disable_queued_ack_offer[i] > written) begin
        late++;
        fail($sformatf("group %0d: opcode %0d frame offered at cycle %0d, %0d cycles after the disable's pready",
                       closed, disable_queued_ack_opcode[i], disable_queued_ack_offer[i],
                       disable_queued_ack_offer[i] - written));
      end
    end
    foreach (groups[i]) if (groups[i] != closed) close_receiver_group(1, groups[i]);
  end
  mac_ready_percent[1] = 100;
  $display("disable_queued_ack: %0d of %0d tries met the case, %0d frames of a disabled group offered after its disable",
           hits, DISABLE_QUEUED_ACK_TRIES, late);
  check(hits >= DISABLE_QUEUED_ACK_TRIES / 2, $sformatf("only %0d tries disabled a group with its ACK queued", hits));
  finish();
endtask
