// Reset bench of one synthesized netlist, started from unknown state.
module sal_gls_reset_tb
  import sal_pkg::*;
  import sal_tb_pkg::*;
();

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_CYCLES_MAX = 300;
  localparam int unsigned APB_WAIT_MAX = 2000;
  localparam int unsigned IDLE_CYCLES = 2000;
  localparam int unsigned FRAME_BEATS_MAX = 8;
  localparam int unsigned CONTROL_OUTPUTS = 11;
  localparam int unsigned TRANSFER_OUTPUTS = 7;
  localparam int unsigned PREADY = 6;  // index of pready among the transfer outputs
  localparam logic [23:0] ID_PREFIX = 24'h5341_01;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5.208 clk = ~clk;

  // DESIGN PORTS
  logic [DATA_W-1:0]     sal_mac_tdata;
  logic [KEEP_W-1:0]     sal_mac_tkeep;
  logic                  sal_mac_tvalid;
  logic                  sal_mac_tlast;
  logic                  mac_sal_tready;
  logic [DATA_W-1:0]     mac_sal_tdata;
  logic [KEEP_W-1:0]     mac_sal_tkeep;
  logic                  mac_sal_tvalid;
  logic                  mac_sal_tlast;
  logic                  mac_sal_tuser;
  logic [AXI_ID_W-1:0]   awid;
  logic [ADDR_W-1:0]     awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  awvalid;
  logic                  awready;
  logic [DATA_W-1:0]     wdata;
  logic [KEEP_W-1:0]     wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [ADDR_W-1:0]     araddr;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [DATA_W-1:0]     rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  host_irq;

  // DESIGN
  // The gate-level run names the build's top with SAL_GLS_TOP.
  `SAL_GLS_TOP u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .sal_mac_tdata  (sal_mac_tdata),
    .sal_mac_tkeep  (sal_mac_tkeep),
    .sal_mac_tvalid (sal_mac_tvalid),
    .sal_mac_tlast  (sal_mac_tlast),
    .mac_sal_tready (mac_sal_tready),
    .mac_sal_tdata  (mac_sal_tdata),
    .mac_sal_tkeep  (mac_sal_tkeep),
    .mac_sal_tvalid (mac_sal_tvalid),
    .mac_sal_tlast  (mac_sal_tlast),
    .mac_sal_tuser  (mac_sal_tuser),
    .sal_mem_awid   (awid),
    .sal_mem_awaddr (awaddr),
    .sal_mem_awlen  (awlen),
    .sal_mem_awsize (awsize),
    .sal_mem_awburst(awburst),
    .sal_mem_awvalid(awvalid),
    .mem_sal_awready(awready),
    .sal_mem_wdata  (wdata),
    .sal_mem_wstrb  (wstrb),
    .sal_mem_wlast  (wlast),
    .sal_mem_wvalid (wvalid),
    .mem_sal_wready (wready),
    .mem_sal_bid    (bid),
    .mem_sal_bresp  (bresp),
    .mem_sal_bvalid (bvalid),
    .sal_mem_bready (bready),
    .sal_mem_arid   (arid),
    .sal_mem_araddr (araddr),
    .sal_mem_arlen  (arlen),
    .sal_mem_arsize (arsize),
    .sal_mem_arburst(arburst),
    .sal_mem_arvalid(arvalid),
    .mem_sal_arready(arready),
    .mem_sal_rid    (rid),
    .mem_sal_rdata  (rdata),
    .mem_sal_rresp  (rresp),
    .mem_sal_rlast  (rlast),
    .mem_sal_rvalid (rvalid),
    .sal_mem_rready (rready),
    .apb_sal_psel   (psel),
    .apb_sal_penable(penable),
    .apb_sal_pwrite (pwrite),
    .apb_sal_paddr  (paddr),
    .apb_sal_pwdata (pwdata),
    .apb_sal_pstrb  (pstrb),
    .sal_apb_prdata (prdata),
    .sal_apb_pready (pready),
    .sal_apb_pslverr(pslverr),
    .sal_host_irq   (host_irq)
  );

  // BENCH STATE
  int unsigned     errors;
  int unsigned     checks;
  longint unsigned cycle;
  longint unsigned release_cycle;
  bit              in_reset;    // rst_n low and the first clock edge seen
  bit              checking;    // from the first edge after reset release
  bit              init_done;   // first pready seen
  int unsigned     unknown_count[CONTROL_OUTPUTS];
  int unsigned     early_count[TRANSFER_OUTPUTS];
  string           control_name[CONTROL_OUTPUTS] = '{
    "sal_mac_tvalid", "sal_mac_tlast", "sal_mem_awvalid", "sal_mem_wvalid", "sal_mem_wlast", "sal_mem_bready",
    "sal_mem_arvalid", "sal_mem_rready", "sal_apb_pready", "sal_apb_pslverr", "sal_host_irq"
  };
  string           transfer_name[TRANSFER_OUTPUTS] = '{
    "sal_mac_tvalid", "sal_mem_awvalid", "sal_mem_wvalid", "sal_mem_arvalid", "sal_mem_bready",
    "sal_mem_rready", "sal_apb_pready"
  };

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) in_reset <= 1'b1;
    if (rst_n && in_reset) checking <= 1'b1;
  end

  // OUTPUT CHECKS
  // Outputs are sampled at the falling edge, half a cycle after the flops
  // changed, because the cells have no delay and a sample at the rising edge
  // would race with them. pslverr counts only with pready.
  logic control[CONTROL_OUTPUTS];
  logic control_used[CONTROL_OUTPUTS];
  logic transfer[TRANSFER_OUTPUTS];
  logic first_ready;

  assign control = '{sal_mac_tvalid, sal_mac_tlast, awvalid, wvalid, wlast, bready, arvalid, rready, pready,
                     pslverr, host_irq};
  assign control_used = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, pready === 1'b1, 1'b1};
  assign transfer = '{sal_mac_tvalid, awvalid, wvalid, arvalid, bready, rready, pready};
  assign first_ready = psel === 1'b1 && penable === 1'b1 && pready === 1'b1;

  always @(negedge clk) begin
    if (checking) begin
      for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
        checks++;
        if (control_used[i] && $isunknown(control[i])) begin
          if (unknown_count[i] == 0) fail($sformatf("%s is %b", control_name[i], control[i]));
          unknown_count[i]++;
        end
      end
    end

    // Until initialisation ends every valid and ready stays low, in reset as
    // well. The first pready of an access ends that time, and the STATUS it
    // returns shows whether initialisation was done.
    if ((in_reset || checking) && !init_done) begin
      for (int i = 0; i < TRANSFER_OUTPUTS; i++) begin
        checks++;
        if (transfer[i] !== 1'b0 && !(i == PREADY && first_ready)) begin
          if (early_count[i] == 0) fail($sformatf("%s is %b before initialisation ended", transfer_name[i], transfer[i]));
          early_count[i]++;
        end
      end
      if (first_ready) init_done = 1'b1;
    end
  end

  // MAC RECEIVE
  // One frame of random bytes, which no open group takes
  task automatic send_frame(input int unsigned beats);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      mac_sal_tdata <= {$urandom, $urandom, $urandom, $urandom};
      mac_sal_tkeep <= beat == beats - 1 ? 16'h00FF : 16'hFFFF;
      mac_sal_tvalid <= 1'b1;
      mac_sal_tlast <= beat == beats - 1;
      mac_sal_tuser <= 1'b0;
      @(negedge clk);
    end
    mac_sal_tvalid <= 1'b0;
    mac_sal_tlast <= 1'b0;
  endtask

  // REGISTER ACCESS
  // Inputs change at the falling edge, and pready is sampled there as well
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error, output int unsigned waits);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? 4'hF : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(negedge clk);
      if (pready !== 1'b1) waits++;
      if (waits > APB_WAIT_MAX) begin
        fail($sformatf("APB access to 0x%03x never completes", addr));
        $fatal(1, "TEST FAILED");
      end
    end while (pready !== 1'b1);
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic error;
    int unsigned waits;
    apb_access(1'b0, addr, 32'h0, data, error, waits);
    checks++;
    if (error !== 1'b0 || (data & mask) !== (expected & mask)) begin
      fail($sformatf("%s reads 0x%08x with pslverr %b, expected 0x%08x", what, data, error, expected & mask));
    end
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input string what);
    logic [31:0] data;
    logic error;
    int unsigned waits;
    apb_access(write, addr, 32'hA5A5_5A5A, data, error, waits);
    checks++;
    if (error !== 1'b1) fail($sformatf("%s completes with pslverr %b", what, error));
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] status;
    logic [31:0] id;
    logic        error;
    int unsigned waits;
    errors = 0;
    checks = 0;
    cycle = 0;
    in_reset = 1'b0;
    checking = 1'b0;
    init_done = 1'b0;
    for (int i = 0; i < CONTROL_OUTPUTS; i++) unknown_count[i] = 0;
    for (int i = 0; i < TRANSFER_OUTPUTS; i++) early_count[i] = 0;

    // Inputs idle, with every ready of the partners high
    mac_sal_tready = 1'b1;
    mac_sal_tdata = '0;
    mac_sal_tkeep = '0;
    mac_sal_tvalid = 1'b0;
    mac_sal_tlast = 1'b0;
    mac_sal_tuser = 1'b0;
    awready = 1'b1;
    wready = 1'b1;
    bid = '0;
    bresp = '0;
    bvalid = 1'b0;
    arready = 1'b1;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    rvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;

    // Reset falls after time 0, so that every flop starts unknown
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    $display("cycle %0d: reset released", cycle);

    // A frame arrives during initialisation, and STATUS is read at once
    fork
      begin
        repeat (20) @(negedge clk);
        send_frame(FRAME_BEATS_MAX);
      end
      apb_access(1'b0, REG_STATUS, 32'h0, status, error, waits);
    join
    checks++;
    if (status[0] !== 1'b1 || error !== 1'b0) begin
      fail($sformatf("first STATUS read gives 0x%08x with pslverr %b", status, error));
    end
    $display("cycle %0d: STATUS 0x%08x, first access done %0d cycles after reset release", cycle, status,
             cycle - release_cycle);
    checks++;
    if (cycle - release_cycle > 64'(INIT_CYCLES_MAX + 2)) begin
      fail($sformatf("initialisation took %0d cycles", cycle - release_cycle));
    end

    // Registers after initialisation
    apb_access(1'b0, REG_ID, 32'h0, id, error, waits);
    checks++;
    if (id[31:8] !== ID_PREFIX || !(id[7:0] inside {8'd1, 8'd2}) || error !== 1'b0) begin
      fail($sformatf("ID reads 0x%08x with pslverr %b", id, error));
    end
    $display("ID 0x%08x", id);
    expect_read(REG_STATUS, 32'hFFFF_FFFF, 32'h1, "STATUS");
    expect_read(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS");
    expect_read(REG_GROUP_ENABLE, 32'hFFFF_FFFF, 32'h0, "GROUP_ENABLE");
    expect_error(1'b0, REG_STATUS + 16'h2, "unaligned read");
    expect_error(1'b1, REG_ID, "write to ID");

    // Idle, with a frame that nothing takes
    fork
      send_frame(FRAME_BEATS_MAX);
      repeat (IDLE_CYCLES) @(negedge clk);
    join

    for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
      if (unknown_count[i] != 0) $display("%s unknown in %0d cycles", control_name[i], unknown_count[i]);
    end
    for (int i = 0; i < TRANSFER_OUTPUTS; i++) begin
      if (early_count[i] != 0) $display("%s high or unknown before initialisation in %0d cycles", transfer_name[i],
                                        early_count[i]);
    end
    $display("%0d control outputs checked for unknown values over %0d cycles after reset release",
             CONTROL_OUTPUTS, cycle - release_cycle);
    $display("%0d checks passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
