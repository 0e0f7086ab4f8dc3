// Top-level environment: one source and up to 21 receivers, their MACs, memories and software.
module sal_tb_env
  import sal_pkg::*;
  import sal_tb_pkg::*;
  import sal_tb_software_pkg::*;
#(
  parameter int unsigned RECEIVERS_BUILT = NODES_MAX - 1
) ();

  localparam int unsigned NODES = RECEIVERS_BUILT + 1;

  // CLOCK AND RESETS
  // The clock, the resets and node_on are variables of the software package.
  logic node_clk[NODES];
  sal_tb_apb_if apb_bus ();

  // NODE CLOCK GATES
  // A node beyond the test's receivers keeps its clock stopped and its reset
  // asserted. A node clock follows node_on only from a rising edge, so no
  // pulse is ever cut short.

`ifdef VERILATOR
  // Clocks gated from clk make the scheduling stage of Verilator grow past
  // the memory of the machine, so the clock process drives the node clocks
  // itself. The simulator keeps the latch gates, which it runs faster.
  initial begin
    clk = 1'b0;
    apb_bus.clk = 1'b0;
    for (int n = 0; n < NODES; n++) node_clk[n] = 1'b0;
  end

  // The node clocks change one step after clk, as the latch-gated clocks do in
  // the simulator. Processes on a node clock then read the cycle count after
  // its increment in both simulators.
  always #5.208 begin
    clk = ~clk;
    apb_bus.clk = clk;
    #0;
    for (int n = 0; n < NODES; n++) node_clk[n] = clk & node_on[n];
  end
`else
  initial begin
    clk = 1'b0;
    apb_bus.clk = 1'b0;
  end

  // The APB copy of the clock changes first, so that a register access ends
  // before the cycle count moves, as when it waited on clk itself.
  always #5.208 begin
    apb_bus.clk = ~clk;
    clk = ~clk;
  end

  for (genvar n = 0; n < NODES; n++) begin : g_clock
    logic open;

    always_latch begin
      if (!clk) open = node_on[n];
    end

    assign node_clk[n] = clk & open;
  end
`endif

  // NODE PORTS
  logic [DATA_W-1:0]    sal_mac_tdata  [NODES];
  logic [KEEP_W-1:0]    sal_mac_tkeep  [NODES];
  logic                 sal_mac_tvalid [NODES];
  logic                 sal_mac_tlast  [NODES];
  logic                 mac_sal_tready [NODES];
  logic [DATA_W-1:0]    mac_sal_tdata  [NODES];
  logic [KEEP_W-1:0]    mac_sal_tkeep  [NODES];
  logic                 mac_sal_tvalid [NODES];
  logic                 mac_sal_tlast  [NODES];
  logic                 mac_sal_tuser  [NODES];
  logic [AXI_ID_W-1:0]  awid           [NODES];
  logic [ADDR_W-1:0]    awaddr         [NODES];
  logic [AXI_LEN_W-1:0] awlen          [NODES];
  logic [2:0]           awsize         [NODES];
  logic [1:0]           awburst        [NODES];
  logic                 awvalid        [NODES];
  logic                 awready        [NODES];
  logic [DATA_W-1:0]    wdata          [NODES];
  logic [KEEP_W-1:0]    wstrb          [NODES];
  logic                 wlast          [NODES];
  logic                 wvalid         [NODES];
  logic                 wready         [NODES];
  logic [AXI_ID_W-1:0]  bid            [NODES];
  logic [1:0]           bresp          [NODES];
  logic                 bvalid         [NODES];
  logic                 bready         [NODES];
  logic [AXI_ID_W-1:0]  arid           [NODES];
  logic [ADDR_W-1:0]    araddr         [NODES];
  logic [AXI_LEN_W-1:0] arlen          [NODES];
  logic [2:0]           arsize         [NODES];
  logic [1:0]           arburst        [NODES];
  logic                 arvalid        [NODES];
  logic                 arready        [NODES];
  logic [AXI_ID_W-1:0]  rid            [NODES];
  logic [DATA_W-1:0]    rdata          [NODES];
  logic [1:0]           rresp          [NODES];
  logic                 rlast          [NODES];
  logic                 rvalid         [NODES];
  logic                 rready         [NODES];
  logic                 host_irq       [NODES];

  // DESIGNS
  sal_source_top u_source (
    .clk            (node_clk[0]),
    .rst_n          (rst_n[0]),
    .sal_mac_tdata  (sal_mac_tdata[0]),
    .sal_mac_tkeep  (sal_mac_tkeep[0]),
    .sal_mac_tvalid (sal_mac_tvalid[0]),
    .sal_mac_tlast  (sal_mac_tlast[0]),
    .mac_sal_tready (mac_sal_tready[0]),
    .mac_sal_tdata  (mac_sal_tdata[0]),
    .mac_sal_tkeep  (mac_sal_tkeep[0]),
    .mac_sal_tvalid (mac_sal_tvalid[0]),
    .mac_sal_tlast  (mac_sal_tlast[0]),
    .mac_sal_tuser  (mac_sal_tuser[0]),
    .sal_mem_awid   (awid[0]),
    .sal_mem_awaddr (awaddr[0]),
    .sal_mem_awlen  (awlen[0]),
    .sal_mem_awsize (awsize[0]),
    .sal_mem_awburst(awburst[0]),
    .sal_mem_awvalid(awvalid[0]),
    .mem_sal_awready(awready[0]),
    .sal_mem_wdata  (wdata[0]),
    .sal_mem_wstrb  (wstrb[0]),
    .sal_mem_wlast  (wlast[0]),
    .sal_mem_wvalid (wvalid[0]),
    .mem_sal_wready (wready[0]),
    .mem_sal_bid    (bid[0]),
    .mem_sal_bresp  (bresp[0]),
    .mem_sal_bvalid (bvalid[0]),
    .sal_mem_bready (bready[0]),
    .sal_mem_arid   (arid[0]),
    .sal_mem_araddr (araddr[0]),
    .sal_mem_arlen  (arlen[0]),
    .sal_mem_arsize (arsize[0]),
    .sal_mem_arburst(arburst[0]),
    .sal_mem_arvalid(arvalid[0]),
    .mem_sal_arready(arready[0]),
    .mem_sal_rid    (rid[0]),
    .mem_sal_rdata  (rdata[0]),
    .mem_sal_rresp  (rresp[0]),
    .mem_sal_rlast  (rlast[0]),
    .mem_sal_rvalid (rvalid[0]),
    .sal_mem_rready (rready[0]),
    .apb_sal_psel   (apb_bus.psel[0]),
    .apb_sal_penable(apb_bus.penable[0]),
    .apb_sal_pwrite (apb_bus.pwrite[0]),
    .apb_sal_paddr  (apb_bus.paddr[0]),
    .apb_sal_pwdata (apb_bus.pwdata[0]),
    .apb_sal_pstrb  (apb_bus.pstrb[0]),
    .sal_apb_prdata (apb_bus.prdata[0]),
    .sal_apb_pready (apb_bus.pready[0]),
    .sal_apb_pslverr(apb_bus.pslverr[0]),
    .sal_host_irq   (host_irq[0])
  );

  for (genvar n = 1; n < NODES; n++) begin : g_receiver
    sal_receiver_top u_receiver (
      .clk            (node_clk[n]),
      .rst_n          (rst_n[n]),
      .sal_mac_tdata  (sal_mac_tdata[n]),
      .sal_mac_tkeep  (sal_mac_tkeep[n]),
      .sal_mac_tvalid (sal_mac_tvalid[n]),
      .sal_mac_tlast  (sal_mac_tlast[n]),
      .mac_sal_tready (mac_sal_tready[n]),
      .mac_sal_tdata  (mac_sal_tdata[n]),
      .mac_sal_tkeep  (mac_sal_tkeep[n]),
      .mac_sal_tvalid (mac_sal_tvalid[n]),
      .mac_sal_tlast  (mac_sal_tlast[n]),
      .mac_sal_tuser  (mac_sal_tuser[n]),
      .sal_mem_awid   (awid[n]),
      .sal_mem_awaddr (awaddr[n]),
      .sal_mem_awlen  (awlen[n]),
      .sal_mem_awsize (awsize[n]),
      .sal_mem_awburst(awburst[n]),
      .sal_mem_awvalid(awvalid[n]),
      .mem_sal_awready(awready[n]),
      .sal_mem_wdata  (wdata[n]),
      .sal_mem_wstrb  (wstrb[n]),
      .sal_mem_wlast  (wlast[n]),
      .sal_mem_wvalid (wvalid[n]),
      .mem_sal_wready (wready[n]),
      .mem_sal_bid    (bid[n]),
      .mem_sal_bresp  (bresp[n]),
      .mem_sal_bvalid (bvalid[n]),
      .sal_mem_bready (bready[n]),
      .sal_mem_arid   (arid[n]),
      .sal_mem_araddr (araddr[n]),
      .sal_mem_arlen  (arlen[n]),
      .sal_mem_arsize (arsize[n]),
      .sal_mem_arburst(arburst[n]),
      .sal_mem_arvalid(arvalid[n]),
      .mem_sal_arready(arready[n]),
      .mem_sal_rid    (rid[n]),
      .mem_sal_rdata  (rdata[n]),
      .mem_sal_rresp  (rresp[n]),
      .mem_sal_rlast  (rlast[n]),
      .mem_sal_rvalid (rvalid[n]),
      .sal_mem_rready (rready[n]),
      .apb_sal_psel   (apb_bus.psel[n]),
      .apb_sal_penable(apb_bus.penable[n]),
      .apb_sal_pwrite (apb_bus.pwrite[n]),
      .apb_sal_paddr  (apb_bus.paddr[n]),
      .apb_sal_pwdata (apb_bus.pwdata[n]),
      .apb_sal_pstrb  (apb_bus.pstrb[n]),
      .sal_apb_prdata (apb_bus.prdata[n]),
      .sal_apb_pready (apb_bus.pready[n]),
      .sal_apb_pslverr(apb_bus.pslverr[n]),
      .sal_host_irq   (host_irq[n])
    );
  end

  // MODELS AROUND EACH NODE
  for (genvar n = 0; n < NODES; n++) begin : g_node
    sal_tb_mac #(
      .NODE(n)
    ) u_mac (
      .clk           (node_clk[n]),
      .rst_n         (model_rst_n[n]),
      .mac_sal_tdata (mac_sal_tdata[n]),
      .mac_sal_tkeep (mac_sal_tkeep[n]),
      .mac_sal_tvalid(mac_sal_tvalid[n]),
      .mac_sal_tlast (mac_sal_tlast[n]),
      .mac_sal_tuser (mac_sal_tuser[n]),
      .sal_mac_tdata (sal_mac_tdata[n]),
      .sal_mac_tkeep (sal_mac_tkeep[n]),
      .sal_mac_tvalid(sal_mac_tvalid[n]),
      .sal_mac_tlast (sal_mac_tlast[n]),
      .mac_sal_tready(mac_sal_tready[n])
    );

    sal_tb_mem #(
      .NODE(n)
    ) u_mem (
      .clk    (node_clk[n]),
      .rst_n  (model_rst_n[n]),
      .awid   (awid[n]),
      .awaddr (awaddr[n]),
      .awlen  (awlen[n]),
      .awsize (awsize[n]),
      .awburst(awburst[n]),
      .awvalid(awvalid[n]),
      .awready(awready[n]),
      .wdata  (wdata[n]),
      .wstrb  (wstrb[n]),
      .wlast  (wlast[n]),
      .wvalid (wvalid[n]),
      .wready (wready[n]),
      .bid    (bid[n]),
      .bresp  (bresp[n]),
      .bvalid (bvalid[n]),
      .bready (bready[n]),
      .arid   (arid[n]),
      .araddr (araddr[n]),
      .arlen  (arlen[n]),
      .arsize (arsize[n]),
      .arburst(arburst[n]),
      .arvalid(arvalid[n]),
      .arready(arready[n]),
      .rid    (rid[n]),
      .rdata  (rdata[n]),
      .rresp  (rresp[n]),
      .rlast  (rlast[n]),
      .rvalid (rvalid[n]),
      .rready (rready[n])
    );
  end

  // TESTBENCH STATE
  // The state that tests read and set is declared in the software package.
  sal_tb_software software;

  // TESTS
  `include "sal_tests.svh"

  initial begin
    // every variable starts from a random value, so the testbench sets its own
    software = new(apb_bus, NODES);
    errors = 0;
    checks = 0;
    cycle = 0;
    receivers = 0;
    nodes = 0;
    watchdog_cycles = 64'd2_000_000;
    finished = 1'b0;
    producer_on = 1'b0;
    consumer_on = 1'b0;
    for (int g = 0; g < GROUPS; g++) target[g] = '0;
    for (int n = 0; n < NODES; n++) begin
      node_on[n] = 1'b0;
      apb_busy[n] = 1'b0;
      enable_shadow[n] = '0;
      join_shadow[n] = '0;
      for (int g = 0; g < GROUPS; g++) consumer_hold[n][g] = 1'b0;
      rst_n[n] = 1'b1;
      model_rst_n[n] = 1'b0;
      apb_bus.psel[n] = 1'b0;
      apb_bus.penable[n] = 1'b0;
      apb_bus.pwrite[n] = 1'b0;
      apb_bus.paddr[n] = '0;
      apb_bus.pwdata[n] = '0;
      apb_bus.pstrb[n] = '0;
      init_pending[n] = 1'b1;
      parent_of[n] = n == 0 ? -1 : (n == 1 ? 0 : 1);
      mac_ready_percent[n] = 100;
      virtual_mask[n] = '0;
    end
    producer_batch = 64;
    receiver_ring_log2 = 10;
    for (int g = 0; g < GROUPS; g++) source_ring_log2[g] = 9;

    // power-on reset falls after time 0, so that every asynchronous reset sees its edge
    fork
      begin
        #1;
        for (int n = 0; n < NODES; n++) rst_n[n] = 1'b0;
      end
    join_none

    if (!$value$plusargs("TEST=%s", test_name)) begin
      fail("no test named, run with +TEST=<name>");
      $fatal(1, "TEST FAILED");
    end
    run_test(test_name);

    // After $finish the time step still runs to its end in Verilator, so a
    // test that called finish() can return here.
    if (!finished) begin
      fail($sformatf("test %s returned without calling finish()", test_name));
      $fatal(1, "TEST FAILED");
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      fail($sformatf("watchdog: %s still running after %0d cycles", test_name, watchdog_cycles));
      $fatal(1, "TEST FAILED");
    end
  end

  // SETTLING POINT OF AN EDGE
  always @(posedge clk) begin
    #1ps;
    ->settle;
  end

  // Until the first register access completes after reset, nothing may leave a node.
  always @(posedge clk) begin
    for (int n = 0; n < int'(nodes); n++) begin
      if (model_rst_n[n] && init_pending[n] && (sal_mac_tvalid[n] || awvalid[n] || wvalid[n] || arvalid[n] ||
                                          bready[n] || rready[n])) begin
        fail($sformatf("node %0d drives a valid or ready before its initialisation ended (tvalid %b aw %b w %b ar %b b %b r %b)",
                       n, sal_mac_tvalid[n], awvalid[n], wvalid[n], arvalid[n], bready[n], rready[n]));
      end
    end
  end

  // SOFTWARE
  // The tests call these tasks, which hand each call to the software model
  task automatic setup(input int unsigned receiver_count, input longint unsigned watchdog,
                       input longint unsigned default_seed);
    software.setup(receiver_count, watchdog, default_seed);
  endtask

  task automatic apb_access(input int node, input bit write, input logic [15:0] addr,
                            input logic [31:0] data, input logic [3:0] strobe,
                            output logic [31:0] read_data, output bit error);
    software.apb_access(node, write, addr, data, strobe, read_data, error);
  endtask

  task automatic reg_write(input int node, input logic [15:0] addr, input logic [31:0] data);
    software.reg_write(node, addr, data);
  endtask

  task automatic reg_read(input int node, input logic [15:0] addr, output logic [31:0] data);
    software.reg_read(node, addr, data);
  endtask

  task automatic reg_expect(input int node, input logic [15:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    software.reg_expect(node, addr, mask, expected, what);
  endtask

  task automatic reg_expect_error(input int node, input bit write, input logic [15:0] addr);
    software.reg_expect_error(node, write, addr);
  endtask

  task automatic stat_read(input int node, input stat_e stat, output int unsigned value);
    software.stat_read(node, stat, value);
  endtask

  task automatic stats_read(input int node, output int unsigned values[STATS]);
    software.stats_read(node, values);
  endtask

  task automatic stat_expect(input int node, input stat_e stat, input int unsigned expected);
    software.stat_expect(node, stat, expected);
  endtask

  task automatic reset_node(input int node, input int unsigned cycles);
    software.reset_node(node, cycles);
  endtask

  task automatic node_globals(input int node);
    software.node_globals(node);
  endtask

  // Every node leaves reset in a process of its own
  task automatic start();
    software.start_wait();
    fork
      begin
        for (int n = 0; n < int'(nodes); n++) begin
          automatic int node = n;
          fork
            software.reset_node(node, 8 + node);
          join_none
        end
        wait fork;
      end
    join
    software.start_software();
  endtask

  function automatic void plan_tree();
    software.plan_tree();
  endfunction

  function automatic logic [7:0] child_mask_of(input int node);
    return software.child_mask_of(node);
  endfunction

  task automatic group_common(input int node, input int unsigned group, input int unsigned ring_log2,
                              input psn_t start_psn);
    software.group_common(node, group, ring_log2, start_psn);
  endtask

  task automatic source_group(input int unsigned group, input psn_t start_psn, input int unsigned length,
                              input int unsigned share);
    software.source_group(group, start_psn, length, share);
  endtask

  task automatic receiver_group(input int node, input int unsigned group, input psn_t start_psn,
                                input bit join_mode);
    software.receiver_group(node, group, start_psn, join_mode);
  endtask

  task automatic open_group(input int unsigned group, input psn_t start_psn, input int unsigned length,
                            input int unsigned share);
    software.open_group(group, start_psn, length, share);
  endtask

  task automatic wait_disabled(input int node, input int unsigned group);
    software.wait_disabled(node, group);
  endtask

  task automatic close_source_group(input int unsigned group);
    software.close_source_group(group);
  endtask

  task automatic close_receiver_group(input int node, input int unsigned group);
    software.close_receiver_group(node, group);
  endtask

  function automatic logic [31:0] salt_for(input int unsigned group, input psn_t psn);
    return software.salt_for(group, psn);
  endfunction

  task automatic stream(input int unsigned group, input int unsigned count);
    target[group] = psn_add(target[group], count);
  endtask

  task automatic add_segments(input int unsigned group, input int unsigned count);
    software.add_segments(group, count);
  endtask

  function automatic bit group_done(input int unsigned group);
    return software.group_done(group);
  endfunction

  task automatic wait_done(input int unsigned group, input longint unsigned limit);
    software.wait_done(group, limit);
  endtask

  task automatic wait_prefix(input int node, input int unsigned group, input psn_t psn);
    software.wait_prefix(node, group, psn);
  endtask

  task automatic wait_sent(input int unsigned group, input psn_t psn);
    software.wait_sent(group, psn);
  endtask

  task automatic wait_cycles(input int unsigned count);
    software.wait_cycles(count);
  endtask

  function automatic sal_tb_frame source_frame(input int unsigned group, input int unsigned opcode,
                                              input psn_t psn, input bitmap_t bitmap,
                                              input int unsigned flags);
    return software.source_frame(group, opcode, psn, bitmap, flags);
  endfunction

  function automatic sal_tb_frame child_frame(input int node, input int unsigned child, input int unsigned group,
                                             input int unsigned opcode, input psn_t psn, input bitmap_t bitmap);
    return software.child_frame(node, child, group, opcode, psn, bitmap);
  endfunction

  task automatic clear_stats();
    software.clear_stats();
  endtask

  task automatic expect_clean(input int node, input bit buffer_drops = 1'b0);
    software.expect_clean(node, buffer_drops);
  endtask

  task automatic finish();
    software.finish();
  endtask

  // PRODUCER AND CONSUMERS
  initial begin
    forever begin
      repeat (48) @(posedge clk);
      if (producer_on) software.produce();
    end
  end

  initial begin
    forever begin
      repeat (64) @(posedge clk);
      if (consumer_on) software.consume();
    end
  end

endmodule
