// Source release-record writer of the host DMA.
module sal_dma_release
  import sal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  running,
    input grp_cfg_t [GROUPS-1:0] regs_dma_grp_cfg,

    // RELEASE REQUESTS
    input  logic                    repair_dma_release_valid,
    input  group_psn_t              repair_dma_release,
    output logic                    dma_repair_release_ready,
    output logic       [GROUPS-1:0] release_busy,

    // ERROR EVENTS
    input  logic   release_error_hold,
    output logic   release_error_valid,
    output group_t release_error_group,

    // AXI WRITE
    output logic [ AXI_ID_W-1:0] dma_mem_awid,
    output logic [   ADDR_W-1:0] dma_mem_awaddr,
    output logic [AXI_LEN_W-1:0] dma_mem_awlen,
    output logic                 dma_mem_awvalid,
    input  logic                 mem_dma_awready,
    output logic [   DATA_W-1:0] dma_mem_wdata,
    output logic [   KEEP_W-1:0] dma_mem_wstrb,
    output logic                 dma_mem_wlast,
    output logic                 dma_mem_wvalid,
    input  logic                 mem_dma_wready,
    input  logic [          1:0] mem_dma_bresp,
    input  logic                 mem_dma_bvalid,
    output logic                 dma_mem_bready
);

  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned OUTSTANDING_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam logic [7:0] RELEASE_TAG = 8'd3;

  // REQUEST
  logic                                 release_take;
  logic                                 aw_in_ready;
  logic                                 w_in_ready;
  logic                                 track_in_ready;
  logic                                 track_valid;
  group_t                               track_group;
  logic       [OUTSTANDING_COUNT_W-1:0] track_count;
  group_psn_t                           w_record;

  // The address and data of a record enter their output registers in the same
  // cycle, so WVALID never rises before the AW it belongs to is queued.
  assign dma_repair_release_ready = running && aw_in_ready && w_in_ready && track_in_ready;
  assign release_take = repair_dma_release_valid && dma_repair_release_ready;

  sal_skid #(
      .WIDTH(ADDR_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_take),
      .in_ready (aw_in_ready),
      .in_data  ({regs_dma_grp_cfg[repair_dma_release.group].record_base, RECORD_SHIFT'(0)}),
      .out_valid(dma_mem_awvalid),
      .out_ready(mem_dma_awready),
      .out_data (dma_mem_awaddr)
  );

  sal_skid #(
      .WIDTH($bits(group_psn_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_take),
      .in_ready (w_in_ready),
      .in_data  (repair_dma_release),
      .out_valid(dma_mem_wvalid),
      .out_ready(mem_dma_wready),
      .out_data (w_record)
  );

  assign dma_mem_awid  = '0;
  assign dma_mem_awlen = '0;
  assign dma_mem_wdata = DATA_W'({8'(w_record.group), 24'h0, RELEASE_TAG, w_record.psn});
  assign dma_mem_wstrb = '1;
  assign dma_mem_wlast = dma_mem_wvalid;

  // OUTSTANDING WRITES
  logic b_valid_q;
  logic b_error_q;
  logic b_take;
  logic b_stall;
  logic error_next;
  logic error_valid_q;
  logic error_out;

  sal_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(OUTSTANDING)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_take),
      .in_ready (track_in_ready),
      .in_data  (repair_dma_release.group),
      .out_valid(track_valid),
      .out_ready(b_valid_q && !b_stall),
      .out_data (track_group),
      .count    (track_count)
  );

  // WRITE RESPONSE
  // The hold is the read side's registered error pulse. A failed response
  // waits in the error register while the read side pulses, so the two
  // sources never pulse together, and a second failed response waits here
  // with BREADY low meanwhile.
  assign error_out = error_valid_q && !release_error_hold;
  assign b_stall = b_valid_q && b_error_q && error_valid_q && release_error_hold;
  assign dma_mem_bready = running && track_valid && !b_stall;
  assign b_take = mem_dma_bvalid && dma_mem_bready;

  sal_reg u_b_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (b_take || (b_valid_q && !b_stall)),
      .d    (b_take),
      .q    (b_valid_q)
  );

  sal_reg_nr u_b_error (
      .clk(clk),
      .en (b_take),
      .d  (mem_dma_bresp[1]),
      .q  (b_error_q)
  );

  // ERROR REPORT
  assign error_next = b_valid_q && b_error_q && !b_stall;

  sal_reg u_error_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (error_next || error_out),
      .d    (error_next),
      .q    (error_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W)
  ) u_error_group (
      .clk(clk),
      .en (error_next),
      .d  (track_group),
      .q  (release_error_group)
  );

  assign release_error_valid = error_out;

  logic unused_track_count;
  assign unused_track_count = ^{track_count, mem_dma_bresp[0]};

  // RECORDS IN FLIGHT
  // A group counts from the cycle its record is taken until the cycle after
  // its B response, when the record leaves the tracking FIFO.
  logic track_pop;

  assign track_pop = track_valid && b_valid_q && !b_stall;

  for (genvar g = 0; g < GROUPS; g++) begin : g_busy
    logic                           take_group;
    logic                           pop_group;
    logic [OUTSTANDING_COUNT_W-1:0] flight_q;

    assign take_group = release_take && (repair_dma_release.group == group_t'(g));
    assign pop_group  = track_pop && (track_group == group_t'(g));

    sal_reg #(
        .WIDTH(OUTSTANDING_COUNT_W)
    ) u_flight (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (take_group != pop_group),
        .d    (take_group ? flight_q + 1'b1 : flight_q - 1'b1),
        .q    (flight_q)
    );

    assign release_busy[g] = flight_q != '0;
  end

endmodule
