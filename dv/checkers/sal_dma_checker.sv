// Assertions bound to the host DMA at its ports.
module sal_dma_checker
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SOURCE
) (
    input logic clk,
    input logic rst_n,

    input logic                  dma_sched_job_ready,
    input logic                  dma_repair_release_ready,
    input logic                  dma_track_place_ready,
    input logic                  dma_sched_done_valid,
    input logic                  dma_tx_seg_valid,
    input logic                  dma_track_done_valid,
    input logic                  dma_rx_free_valid,
    input logic                  dma_buf_wr_en,
    input logic                  dma_buf_rd_en,
    input logic                  dma_unit_error_valid,
    input logic [     STATS-1:0] dma_regs_stat,
    input logic [IRQ_CAUSES-1:0] dma_regs_irq,

    input logic [ AXI_ID_W-1:0] dma_mem_awid,
    input logic [   ADDR_W-1:0] dma_mem_awaddr,
    input logic [AXI_LEN_W-1:0] dma_mem_awlen,
    input logic [          2:0] dma_mem_awsize,
    input logic [          1:0] dma_mem_awburst,
    input logic                 dma_mem_awvalid,
    input logic                 mem_dma_awready,
    input logic [   DATA_W-1:0] dma_mem_wdata,
    input logic [   KEEP_W-1:0] dma_mem_wstrb,
    input logic                 dma_mem_wlast,
    input logic                 dma_mem_wvalid,
    input logic                 mem_dma_wready,
    input logic                 mem_dma_bvalid,
    input logic                 dma_mem_bready,
    input logic [ AXI_ID_W-1:0] dma_mem_arid,
    input logic [   ADDR_W-1:0] dma_mem_araddr,
    input logic [AXI_LEN_W-1:0] dma_mem_arlen,
    input logic [          2:0] dma_mem_arsize,
    input logic [          1:0] dma_mem_arburst,
    input logic                 dma_mem_arvalid,
    input logic                 mem_dma_arready,
    input logic                 mem_dma_rlast,
    input logic                 mem_dma_rvalid,
    input logic                 dma_mem_rready
);

  localparam int unsigned COUNT_W = 8;

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic checks_on = 1'b0;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // BUS COUNTERS
  logic               ar_take;
  logic               r_end;
  logic               aw_take;
  logic               w_take;
  logic               w_end;
  logic               b_take;
  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] w_bursts_owed;

  assign ar_take = dma_mem_arvalid && mem_dma_arready;
  assign r_end   = mem_dma_rvalid && dma_mem_rready && mem_dma_rlast;
  assign aw_take = dma_mem_awvalid && mem_dma_awready;
  assign w_take  = dma_mem_wvalid && mem_dma_wready;
  assign w_end   = w_take && dma_mem_wlast;
  assign b_take  = mem_dma_bvalid && dma_mem_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open    <= '0;
      writes_open   <= '0;
      w_bursts_owed <= '0;
    end else begin
      reads_open    <= reads_open + COUNT_W'(ar_take) - COUNT_W'(r_end);
      writes_open   <= writes_open + COUNT_W'(aw_take) - COUNT_W'(b_take);
      w_bursts_owed <= w_bursts_owed + COUNT_W'(aw_take) - COUNT_W'(w_end);
    end
  end

  // RESET
  // From a random start a reset that is already low at time zero reaches the
  // flops at the first clock edge, so these hold from the second clock edge of
  // the run. Later resets fall with an edge and are checked from their first.
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) reset_edge_seen <= 1'b1;

  a_closed_in_reset :
  assert property (@(posedge clk) !checks_on && reset_edge_seen |-> !dma_mem_arvalid && !dma_mem_awvalid && !dma_mem_wvalid
      && !dma_mem_rready && !dma_mem_bready && !dma_sched_job_ready && !dma_repair_release_ready
      && !dma_track_place_ready);

  a_quiet_in_reset :
  assert property (@(posedge clk) !checks_on && reset_edge_seen |-> !dma_sched_done_valid && !dma_tx_seg_valid
      && !dma_track_done_valid && !dma_rx_free_valid && !dma_buf_wr_en && !dma_buf_rd_en
      && !dma_unit_error_valid);

  // READ ADDRESS
  a_ar_held :
  assert property (@(posedge clk) disable iff (!checks_on) dma_mem_arvalid && !mem_dma_arready |=>
      dma_mem_arvalid && $stable(
      {dma_mem_arid, dma_mem_araddr, dma_mem_arlen}
  ));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!checks_on) dma_mem_arvalid |->
      dma_mem_arsize == 3'd4 && dma_mem_arburst == 2'b01 && dma_mem_araddr[3:0] == '0
      && dma_mem_arlen < AXI_LEN_W'(BURST_BEATS)
      && ({1'b0, dma_mem_araddr[11:0]} + {dma_mem_arlen, 4'h0} + 13'd16 <= 13'h1000));

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!checks_on) reads_open <= COUNT_W'(READS_MAX));

  a_read_data_expected :
  assert property (@(posedge clk) disable iff (!checks_on)
      mem_dma_rvalid && dma_mem_rready |-> reads_open != '0);

  // WRITE ADDRESS AND DATA
  a_aw_held :
  assert property (@(posedge clk) disable iff (!checks_on) dma_mem_awvalid && !mem_dma_awready |=>
      dma_mem_awvalid && $stable(
      {dma_mem_awid, dma_mem_awaddr, dma_mem_awlen}
  ));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!checks_on) dma_mem_awvalid |->
      dma_mem_awid == '0 && dma_mem_awsize == 3'd4 && dma_mem_awburst == 2'b01
      && dma_mem_awaddr[3:0] == '0 && dma_mem_awlen < AXI_LEN_W'(BURST_BEATS)
      && ({1'b0, dma_mem_awaddr[11:0]} + {dma_mem_awlen, 4'h0} + 13'd16 <= 13'h1000));

  a_wlast_low_when_idle :
  assert property (@(posedge clk) disable iff (!checks_on) !dma_mem_wvalid |-> !dma_mem_wlast);

  a_w_held :
  assert property (@(posedge clk) disable iff (!checks_on) dma_mem_wvalid && !mem_dma_wready |=>
      dma_mem_wvalid && $stable(
      {dma_mem_wdata, dma_mem_wstrb, dma_mem_wlast}
  ));

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!checks_on)
      dma_mem_wvalid |-> w_bursts_owed != '0 || dma_mem_awvalid);

  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!checks_on) writes_open <= COUNT_W'(WRITES_MAX));

  a_response_expected :
  assert property (@(posedge clk) disable iff (!checks_on) b_take |-> writes_open != '0);

  // EVENTS
  a_stat_axi_error_only :
  assert property (@(posedge clk) disable iff (!checks_on)
      (dma_regs_stat & ~(STATS'(1) << ST_AXI_ERROR)) == '0);

  a_irq_error :
  assert property (@(posedge clk) disable iff (!checks_on) dma_regs_irq[IRQ_ERROR] == dma_unit_error_valid);

  a_irq_completion :
  assert property (@(posedge clk) disable iff (!checks_on) dma_regs_irq[IRQ_COMPLETION] == dma_track_done_valid);

  // BUILD
  if (BUILD == BUILD_SOURCE) begin : g_source
    a_no_placement :
    assert property (@(posedge clk) !dma_track_place_ready && !dma_track_done_valid && !dma_rx_free_valid
        && !dma_buf_rd_en);
  end else begin : g_receiver
    a_no_segments :
    assert property (@(posedge clk) !dma_sched_job_ready && !dma_sched_done_valid && !dma_tx_seg_valid
        && !dma_buf_wr_en && !dma_repair_release_ready && !dma_mem_arvalid && !dma_mem_rready);

    // AXI_ERROR counts each write answered in error, two cycles after its
    // response. The response code is read by upward reference to the unit.
    a_axi_error_per_write :
    assert property (@(posedge clk) disable iff (!checks_on) dma_regs_stat[ST_AXI_ERROR] == $past(
        b_take && sal_host_dma.mem_dma_bresp[1], 2
    ));
  end

  a_known_control :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(
      {
        dma_sched_job_ready,
        dma_repair_release_ready,
        dma_track_place_ready,
        dma_sched_done_valid,
        dma_tx_seg_valid,
        dma_track_done_valid,
        dma_rx_free_valid,
        dma_buf_wr_en,
        dma_buf_rd_en,
        dma_unit_error_valid,
        dma_mem_arvalid,
        dma_mem_awvalid,
        dma_mem_wvalid,
        dma_mem_rready,
        dma_mem_bready
      }
  ));

endmodule
