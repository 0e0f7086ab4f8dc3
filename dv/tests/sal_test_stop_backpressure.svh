// Groups stopped while the source's MAC holds tready low. A frame whose first beat the MAC has not taken
// is withdrawn, unless that beat is already offered, and the group restarts with every buffer slot back.
localparam int unsigned STOP_BP_TRIALS = 16;
localparam int unsigned STOP_BP_LENGTH = 64;

// Group of the frame at the head of the source's MAC port, started or only offered, or -1 when the port is idle
function automatic int stop_bp_head_group();
  logic [47:0] dst_mac;
  if (g_node[0].u_mac.tx_frame != null) begin
    for (int i = 0; i < 6; i++) dst_mac[47-8*i-:8] = g_node[0].u_mac.tx_frame.bytes[i];
  end else if (sal_mac_tvalid[0]) begin
    for (int i = 0; i < 6; i++) dst_mac[47-8*i-:8] = sal_mac_tdata[0][8*i+:8];
  end else begin
    return -1;
  end
  for (int g = 0; g < 2; g++) if (dst_mac == mcast_mac(group_ip(g))) return g;
  return -1;
endfunction

task automatic test_stop_backpressure();
  int head;
  int unsigned group;
  int unsigned withdrawn;
  psn_t first;

`ifdef SAL_NETLIST
  // A netlist has no frame transmitter to look into
  fail("stop_backpressure counts withdrawn frames inside the RTL and cannot run on a netlist");
  $fatal(1, "TEST FAILED");
`endif
  setup(1, 64'd6_000_000, 64'd3301);
  start();
  for (int g = 0; g < 2; g++) begin
    open_group(g, psn_t'(random.next32()), STOP_BP_LENGTH, 1);
    stream(g, 400);
  end
  withdrawn = 0;

  for (int trial = 0; trial < STOP_BP_TRIALS; trial++) begin
    int unsigned limit;
    wait_cycles(random.range(200, 600));

    // The MAC stops taking beats, and we wait for a beat on the port. The group at the head keeps running,
    // because its frame has started or its first beat is offered, and the frames behind it alternate
    // between the groups. With nothing offered the trial stops no group, since a frame could be offered
    // before the stop lands.
    mac_ready_percent[0] = 0;
    wait_cycles(random.range(8, 16));
    limit = 0;
    while (!sal_mac_tvalid[0] && limit < 400) begin
      @(posedge clk);
      limit++;
    end
    head = stop_bp_head_group();
    if (head < 0) begin
      mac_ready_percent[0] = 100;
      continue;
    end
    group = 1 - head;

    // Stop at the source while the MAC still holds off
    enable_shadow[0][group] = 1'b0;
    reg_write(0, REG_GROUP_ENABLE, 32'(enable_shadow[0]));
    model.source_disable(group, apb_done_cycle[0]);
    wait_cycles(40);
`ifndef SAL_NETLIST
    if (u_source.u_frame_tx.gen_withdraw_q) withdrawn++;
`endif
    mac_ready_percent[0] = 100;
    wait_disabled(0, group);

    // The receiver is closed once the group's last frames have left the network and been placed
    wait_cycles(10 * CYCLES_PER_US);
    close_receiver_group(1, group);

    // Start again from a new PSN
    first = psn_t'(random.next32());
    plan_tree();
    receiver_group(1, group, first, 1'b0);
    source_group(group, first, STOP_BP_LENGTH, 1);
    stream(group, 200);
  end

  $display("stop_backpressure: %0d of %0d stops withdrew a frame behind another", withdrawn, STOP_BP_TRIALS);
  check(withdrawn > 0, "no stop met a frame started behind another one");
  for (int g = 0; g < 2; g++) wait_done(g, 64'd3_000_000);
  for (int g = 0; g < 2; g++) model.final_check(g, 0);
  finish();
endtask
