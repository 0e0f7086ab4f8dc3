// A receiver group disabled and enabled again while placements of the old run still wait
// for their B responses, which the host memory holds back.
localparam int unsigned DISABLE_WRITES_LENGTH = 1024;
localparam int unsigned DISABLE_WRITES_NODE = 1;

bit              disable_writes_watch;
longint unsigned disable_writes_from;
int unsigned     disable_writes_late;
longint unsigned disable_writes_offered_at[$];
int unsigned     disable_writes_offered_group[$];

// No write of the disabled group may start after its disable.
task automatic disable_writes_monitor();
  forever begin
    @(posedge clk);
    if (disable_writes_watch && cycle > disable_writes_from && awvalid[DISABLE_WRITES_NODE] &&
        awready[DISABLE_WRITES_NODE]) begin
      disable_writes_late++;
      fail($sformatf("node %0d starts a write at 0x%012x after its only group was disabled", DISABLE_WRITES_NODE,
                     awaddr[DISABLE_WRITES_NODE]));
    end
  end
endtask

// First cycle each source frame is offered to the MAC, and its group from the
// destination MAC, so that a late frame can be told from one the MAC held back
task automatic disable_writes_offers();
  bit in_frame;
  bit offered;
  in_frame = 1'b0;
  offered = 1'b0;
  forever begin
    @(posedge clk);
    if (sal_mac_tvalid[0] && !in_frame && !offered) begin
      mac_t destination;
      for (int i = 0; i < 6; i++) destination[47-8*i-:8] = sal_mac_tdata[0][8*i+:8];
      disable_writes_offered_at.push_back(cycle);
      disable_writes_offered_group.push_back(destination == mcast_mac(group_ip(0)) ? 0 : 1);
      offered = 1'b1;
    end
    if (sal_mac_tvalid[0] && mac_sal_tready[0]) begin
      in_frame = !sal_mac_tlast[0];
      offered = 1'b0;
    end
  end
endtask

function automatic int unsigned disable_writes_waiting();
  int unsigned count;
  count = 0;
  foreach (memory[DISABLE_WRITES_NODE].writes[i]) if (memory[DISABLE_WRITES_NODE].writes[i].data_done) count++;
  return count;
endfunction

task automatic test_disable_writes();
  psn_t first;
  psn_t again;
  logic [31:0] done;
  longint unsigned limit;
  int unsigned waiting;

  setup(1, 64'd2_000_000, 64'd2101);
  start();
  disable_writes_watch = 1'b0;
  disable_writes_late = 0;
  fork
    disable_writes_monitor();
    disable_writes_offers();
  join_none
  first = psn_t'(random.next32());
  open_group(0, first, DISABLE_WRITES_LENGTH, 1);
  stream(0, 400);
  wait_prefix(DISABLE_WRITES_NODE, 0, psn_add(first, 60));

  // HOLD THE B RESPONSES
  memory[DISABLE_WRITES_NODE].write_response_hold = 1'b1;
  limit = cycle + 64'd20_000;
  while (disable_writes_waiting() < 6 && cycle < limit) @(posedge clk);
  waiting = disable_writes_waiting();
  check(waiting >= 6, $sformatf("only %0d writes wait for their B response", waiting));

  // DISABLE
  enable_shadow[DISABLE_WRITES_NODE][0] = 1'b0;
  reg_write(DISABLE_WRITES_NODE, REG_GROUP_ENABLE, 32'(enable_shadow[DISABLE_WRITES_NODE]));
  disable_writes_from = apb_done_cycle[DISABLE_WRITES_NODE];
  disable_writes_watch = 1'b1;
  model.receiver_disable(DISABLE_WRITES_NODE, 0);
  network.member[0][DISABLE_WRITES_NODE] = 1'b0;
  $display("disable_writes: group disabled at cycle %0d with %0d writes waiting for B", disable_writes_from,
           memory[DISABLE_WRITES_NODE].writes.size());

  // The disable cannot complete while writes are in flight.
  for (int i = 0; i < 8; i++) begin
    wait_cycles(500);
    reg_read(DISABLE_WRITES_NODE, REG_GROUP_DISABLE_DONE, done);
    check(!done[0], "GROUP_DISABLE_DONE set while writes of the group wait for B");
  end
  close_source_group(0);
  $display("disable_writes: source group disabled at cycle %0d", model.stop_cycle[0]);
  foreach (disable_writes_offered_at[i]) begin
    longint unsigned offered;
    offered = disable_writes_offered_at[i];
    if (disable_writes_offered_group[i] != 0) continue;
    if (offered > model.stop_cycle[0]) begin
      fail($sformatf("the source offers a frame of group 0 to the MAC at cycle %0d, after its disable", offered));
    end else if (offered + 400 > model.stop_cycle[0]) begin
      $display("disable_writes: group 0 frame offered at cycle %0d", offered);
    end
  end

  // ENABLE AGAIN, B STILL HELD
  // The new run starts ahead of the old one, so a record of the old run would fall
  // before the new base.
  again = first + 24'h00_1000;
  disable_writes_watch = 1'b0;
  plan_tree();
  receiver_group(DISABLE_WRITES_NODE, 0, again, 1'b0);
  source_group(0, again, DISABLE_WRITES_LENGTH, 1);
  stream(0, 200);
  wait_cycles(8000);
  check(memory[DISABLE_WRITES_NODE].writes.size() >= waiting,
        $sformatf("%0d writes open, %0d of the old run were held", memory[DISABLE_WRITES_NODE].writes.size(),
                  waiting));
  memory[DISABLE_WRITES_NODE].write_response_hold = 1'b0;

  wait_done(0, 64'd1_500_000);
  model.final_check(0, 0);
  check(disable_writes_late == 0, $sformatf("%0d writes started after the disable", disable_writes_late));
  stat_expect(DISABLE_WRITES_NODE, ST_LOST, 0);
  stat_expect(DISABLE_WRITES_NODE, ST_AXI_ERROR, 0);
  reg_expect(DISABLE_WRITES_NODE, REG_GROUP_DISABLE_DONE, 32'h1, 32'h0, "group enabled");
  finish();
endtask
