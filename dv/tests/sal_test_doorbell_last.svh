// An idle group is rung twice in quick succession, one PSN each time. The
// source decides LAST for the first DATA while the producer PSN is still one
// ahead of it, and the second DOORBELL lands a few cycles later. Each group
// gets its own spacing between the two pready cycles.
localparam int unsigned DOORBELL_LAST_LENGTH = 16;
localparam int unsigned DOORBELL_LAST_GROUPS = 10;

task automatic doorbell_last_ring(input int unsigned group, input psn_t psn);
  model.ring_write(group, psn, salt_for(group, psn));
  model.set_producer(group, psn + 1'b1);
  target[group] = psn + 1'b1;
  reg_write(0, group_reg(group, G_DOORBELL), 32'(psn + 1'b1));
endtask

task automatic test_doorbell_last();
  psn_t first[DOORBELL_LAST_GROUPS];
  longint unsigned begin_cycle;
  longint unsigned first_done;
  int unsigned access;
  int unsigned spacing;

  setup(1, 64'd600_000, 64'd1313);
  start();

  // Software rings every doorbell itself
  producer_on = 1'b0;
  for (int g = 0; g < int'(DOORBELL_LAST_GROUPS); g++) begin
    first[g] = psn_t'(random.next32());
    open_group(g, first[g], DOORBELL_LAST_LENGTH, 1);
  end
  wait_cycles(2000);

  // PAIRS OF DOORBELLS
  // Spacing 4 is the one reported, the others cover a decide cycle that
  // lands a little earlier or later.
  for (int g = 0; g < int'(DOORBELL_LAST_GROUPS); g++) begin
    spacing = 2 + g;
    begin_cycle = cycle;
    doorbell_last_ring(g, first[g]);
    first_done = apb_done_cycle[0];
    access = int'(first_done - begin_cycle);
    if (spacing > access) wait_cycles(spacing - access);
    doorbell_last_ring(g, first[g] + 1'b1);
    $display("doorbell_last: group %0d DOORBELLs at pready cycles %0d and %0d", g, first_done,
             apb_done_cycle[0]);
    wait_cycles(3000);
  end

  // Both DATA of every group leave and are acknowledged
  for (int g = 0; g < int'(DOORBELL_LAST_GROUPS); g++) begin
    wait_done(g, 64'd200_000);
    check(model.data_next[g] == first[g] + 24'd2,
          $sformatf("group %0d sent up to 0x%06x, expected 0x%06x", g, model.data_next[g], first[g] + 24'd2));
    model.final_check(g, 0);
  end
  finish();
endtask
