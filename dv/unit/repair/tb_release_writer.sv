// Unit test of the release record writer and its records in flight.
module tb_release_writer #(
    parameter int unsigned SEED = 1
);
  import sal_pkg::*;

  localparam int RECORDS = 400;
  localparam int TIMEOUT = 20_000;

  // DUT PORTS
  logic                        clk;
  logic                        rst_n;
  grp_cfg_t    [   GROUPS-1:0] grp_cfg;
  logic                        release_valid;
  group_psn_t                  release_record;
  logic                        release_ready;
  logic        [   GROUPS-1:0] release_busy;
  logic                        error_valid;
  group_t                      error_group;
  logic        [ AXI_ID_W-1:0] awid;
  logic        [   ADDR_W-1:0] awaddr;
  logic        [AXI_LEN_W-1:0] awlen;
  logic                        awvalid;
  logic                        awready;
  logic        [   DATA_W-1:0] wdata;
  logic        [   KEEP_W-1:0] wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        wready;
  logic        [          1:0] bresp;
  logic                        bvalid;
  logic                        bready;

  // MODEL
  int                          m_taken        [GROUPS];  // records taken, by group
  int                          m_answered     [GROUPS];  // B responses, by group
  int                          m_answered_seen[GROUPS];
  bit                          busy_expected  [GROUPS];
  int                          b_owed         [     $];  // groups of written records
  int                          b_delay;
  int unsigned                 passed;
  int unsigned                 failed;
  int unsigned                 busy_cycles;
  int unsigned                 overlapped;

  sal_dma_release u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .running                 (1'b1),
      .regs_dma_grp_cfg        (grp_cfg),
      .repair_dma_release_valid(release_valid),
      .repair_dma_release      (release_record),
      .dma_repair_release_ready(release_ready),
      .release_busy            (release_busy),
      .release_error_hold      (1'b0),
      .release_error_valid     (error_valid),
      .release_error_group     (error_group),
      .dma_mem_awid            (awid),
      .dma_mem_awaddr          (awaddr),
      .dma_mem_awlen           (awlen),
      .dma_mem_awvalid         (awvalid),
      .mem_dma_awready         (awready),
      .dma_mem_wdata           (wdata),
      .dma_mem_wstrb           (wstrb),
      .dma_mem_wlast           (wlast),
      .dma_mem_wvalid          (wvalid),
      .mem_dma_wready          (wready),
      .mem_dma_bresp           (bresp),
      .mem_dma_bvalid          (bvalid),
      .dma_mem_bready          (bready)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  `define CHECK(condition, what) \
    if (condition) passed++; \
    else fail(what);

  function automatic void fail(input string what);
    failed++;
    if (failed <= 20) $error("%s at %0t", what, $time);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // MEMORY SIDE
  // Handshakes are taken at the rising edge. W beats must carry the records
  // in the order they were taken, and B responses come in order after a
  // random delay. Inputs change at the falling edge.
  int take_group;
  bit take_now;
  int w_expect[$];

  always @(posedge clk) begin
    if (rst_n) begin
      take_now   = release_valid && release_ready;
      take_group = int'(release_record.group);
      if (take_now) begin
        m_taken[take_group]++;
        w_expect.push_back(take_group);
      end
      if (wvalid && wready) begin
        `CHECK(w_expect.size() != 0 && int'(wdata[63:56]) == w_expect[0] && wdata[31:24] == 8'd3,
               "W beat carries the next record taken")
        if (w_expect.size() != 0) b_owed.push_back(w_expect.pop_front());
      end
      if (bvalid && bready) begin
        m_answered[b_owed.pop_front()]++;
        b_delay = $urandom_range(12, 0);
      end
    end
  end

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bresp   = 2'b00;
    b_delay = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) continue;

      // A group is busy from the cycle after its record is taken until the
      // second cycle after its B response.
      for (int g = 0; g < GROUPS; g++) begin
        busy_expected[g] = m_taken[g] != m_answered_seen[g];
        if (busy_expected[g]) busy_cycles++;
        `CHECK(release_busy[g] == busy_expected[g], $sformatf(
               "group %0d busy %0d with %0d records taken and %0d answered",
               g,
               release_busy[g],
               m_taken[g],
               m_answered_seen[g]
               ))
        m_answered_seen[g] = m_answered[g];
      end
      if ($countones(release_busy) > 1) overlapped++;

      awready = chance(70);
      wready  = chance(70);
      if (bvalid && bready) bvalid = 1'b0;
      if (!bvalid) begin
        if (b_owed.size() > int'(bvalid) && b_delay == 0) begin
          bvalid = 1'b1;
        end else if (b_delay > 0) begin
          b_delay--;
        end
      end
    end
  end

  // REQUESTS
  task automatic offer(input int g, input int psn);
    int cycles;
    release_valid = 1'b1;
    release_record.group = group_t'(g);
    release_record.psn = psn_t'(psn);
    cycles = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (!take_now && cycles < TIMEOUT);
    `CHECK(cycles < TIMEOUT, "record taken")
    release_valid = 1'b0;
  endtask

  initial begin
    int group;
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    busy_cycles = 0;
    overlapped = 0;
    take_now = 1'b0;
    rst_n = 1'b0;
    release_valid = 1'b0;
    release_record = '0;
    for (int g = 0; g < GROUPS; g++) begin
      grp_cfg[g] = '0;
      grp_cfg[g].record_base = (ADDR_W - RECORD_SHIFT)'(48'h1000 + g);
      m_taken[g] = 0;
      m_answered[g] = 0;
      m_answered_seen[g] = 0;
      busy_expected[g] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    `CHECK(release_busy == '0, "no record in flight after reset")

    // One record of group 3 with a slow response, then records of several
    // groups back to back, with some groups holding more than one.
    offer(3, 100);
    repeat (40) @(negedge clk);
    for (int index = 0; index < RECORDS; index++) begin
      group = chance(30) ? 3 : $urandom_range(GROUPS - 1, 0);
      offer(group, 200 + index);
      repeat ($urandom_range(3, 0)) @(negedge clk);
    end
    repeat (200) @(negedge clk);
    `CHECK(release_busy == '0, "no record in flight at the end")
    `CHECK(!error_valid, "no write error")
    `CHECK(overlapped > 0, "records of several groups in flight at once")

    $display("%0d cycles of a group busy, %0d cycles with several groups busy", busy_cycles,
             overlapped);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
