// Host DMA: AXI4 master for segment reads and release records, or placement and completion records.
module sal_host_dma
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SOURCE
) (
    input logic                  clk,
    input logic                  rst_n,
    input grp_cfg_t [GROUPS-1:0] regs_dma_grp_cfg,
    input logic     [GROUPS-1:0] regs_dma_grp_open,
    input logic     [GROUPS-1:0] regs_dma_grp_close,

    // SOURCE JOBS
    input  logic                      sched_dma_job_valid,
    input  tx_job_t                   sched_dma_job,
    output logic                      dma_sched_job_ready,
    input  epoch_t    [   GROUPS-1:0] sched_dma_epoch,
    output inflight_t [   GROUPS-1:0] dma_sched_inflight,
    output logic                      dma_sched_done_valid,
    output group_t                    dma_sched_done_group,
    output logic                      dma_unit_error_valid,
    output group_t                    dma_unit_error_group,
    output psn_hold_t [ TX_SLOTS-1:0] dma_repair_busy,
    input  logic      [   GROUPS-1:0] sched_dma_active,
    input  logic      [   GROUPS-1:0] sched_dma_owed,
    output logic      [   GROUPS-1:0] dma_sched_room,

    // TRANSMIT BUFFER AND FRAME ENGINE
    output logic                       dma_buf_wr_en,
    output block_addr_t                dma_buf_wr_addr,
    output logic      [    DATA_W-1:0] dma_buf_wr_data,
    output slot_list_t [ TX_SLOTS-1:0] dma_buf_entry_list,
    output logic                       dma_tx_seg_valid,
    output tx_seg_t                    dma_tx_seg,
    input  logic                       tx_dma_seg_ready,
    input  logic                       tx_dma_free_valid,
    input  tx_slot_t                   tx_dma_free_slot,

    // RELEASE RECORDS
    input  logic                    repair_dma_release_valid,
    input  group_psn_t              repair_dma_release,
    output logic                    dma_repair_release_ready,
    output logic       [GROUPS-1:0] dma_sched_release_busy,

    // PLACEMENT
    input  logic                         track_dma_place_valid,
    input  place_job_t                   track_dma_place,
    output logic                         dma_track_place_ready,
    output logic                         dma_track_done_valid,
    output place_done_t                  dma_track_done,
    output logic                         dma_buf_rd_en,
    output block_addr_t                  dma_buf_rd_addr,
    input  logic        [    DATA_W-1:0] buf_dma_rd_data,
    output logic                         dma_rx_free_valid,
    output buf_slot_t                    dma_rx_free_slot,

    // AXI WRITE
    output logic [ AXI_ID_W-1:0] dma_mem_awid,
    output logic [   ADDR_W-1:0] dma_mem_awaddr,
    output logic [AXI_LEN_W-1:0] dma_mem_awlen,
    output logic [          2:0] dma_mem_awsize,
    output logic [          1:0] dma_mem_awburst,
    output logic                 dma_mem_awvalid,
    input  logic                 mem_dma_awready,
    output logic [   DATA_W-1:0] dma_mem_wdata,
    output logic [   KEEP_W-1:0] dma_mem_wstrb,
    output logic                 dma_mem_wlast,
    output logic                 dma_mem_wvalid,
    input  logic                 mem_dma_wready,
    input  logic [ AXI_ID_W-1:0] mem_dma_bid,
    input  logic [          1:0] mem_dma_bresp,
    input  logic                 mem_dma_bvalid,
    output logic                 dma_mem_bready,

    // AXI READ
    output logic [ AXI_ID_W-1:0] dma_mem_arid,
    output logic [   ADDR_W-1:0] dma_mem_araddr,
    output logic [AXI_LEN_W-1:0] dma_mem_arlen,
    output logic [          2:0] dma_mem_arsize,
    output logic [          1:0] dma_mem_arburst,
    output logic                 dma_mem_arvalid,
    input  logic                 mem_dma_arready,
    input  logic [ AXI_ID_W-1:0] mem_dma_rid,
    input  logic [   DATA_W-1:0] mem_dma_rdata,
    input  logic [          1:0] mem_dma_rresp,
    input  logic                 mem_dma_rlast,
    input  logic                 mem_dma_rvalid,
    output logic                 dma_mem_rready,

    // STATISTICS AND INTERRUPTS
    output logic [     STATS-1:0] dma_regs_stat,
    output logic [IRQ_CAUSES-1:0] dma_regs_irq
);

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // RUN ENABLE
  // Every port stays closed for the first cycle after reset, so nothing is
  // taken while the reset is still being released.
  logic running_q;

  sal_reg u_running (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!running_q),
      .d    (1'b1),
      .q    (running_q)
  );

  assign dma_mem_awsize  = AXI_SIZE_16;
  assign dma_mem_awburst = AXI_BURST_INCR;
  assign dma_mem_arsize  = AXI_SIZE_16;
  assign dma_mem_arburst = AXI_BURST_INCR;

  // Error and completion pulses of the active build
  logic   unit_error_valid;
  group_t unit_error_group;
  logic   axi_error_count;
  logic   completion;

  if (BUILD == BUILD_SOURCE) begin : g_source

    // SEGMENT READS
    logic   read_error_valid;
    group_t read_error_group;
    logic   read_error_count;
    logic   release_error_valid;
    group_t release_error_group;

    sal_dma_read u_read (
        .clk                 (clk),
        .rst_n               (rst_n),
        .running             (running_q),
        .regs_dma_grp_cfg    (regs_dma_grp_cfg),
        .sched_dma_job_valid (sched_dma_job_valid),
        .sched_dma_job       (sched_dma_job),
        .dma_sched_job_ready (dma_sched_job_ready),
        .sched_dma_epoch     (sched_dma_epoch),
        .dma_sched_inflight  (dma_sched_inflight),
        .dma_sched_done_valid(dma_sched_done_valid),
        .dma_sched_done_group(dma_sched_done_group),
        .dma_repair_busy     (dma_repair_busy),
        .sched_dma_active    (sched_dma_active),
        .sched_dma_owed      (sched_dma_owed),
        .dma_sched_room      (dma_sched_room),
        .read_error_valid    (read_error_valid),
        .read_error_group    (read_error_group),
        .read_error_count    (read_error_count),
        .dma_buf_wr_en       (dma_buf_wr_en),
        .dma_buf_wr_addr     (dma_buf_wr_addr),
        .dma_buf_wr_data     (dma_buf_wr_data),
        .dma_buf_entry_list  (dma_buf_entry_list),
        .dma_tx_seg_valid    (dma_tx_seg_valid),
        .dma_tx_seg          (dma_tx_seg),
        .tx_dma_seg_ready    (tx_dma_seg_ready),
        .tx_dma_free_valid   (tx_dma_free_valid),
        .tx_dma_free_slot    (tx_dma_free_slot),
        .dma_mem_arid        (dma_mem_arid),
        .dma_mem_araddr      (dma_mem_araddr),
        .dma_mem_arlen       (dma_mem_arlen),
        .dma_mem_arvalid     (dma_mem_arvalid),
        .mem_dma_arready     (mem_dma_arready),
        .mem_dma_rid         (mem_dma_rid),
        .mem_dma_rdata       (mem_dma_rdata),
        .mem_dma_rresp       (mem_dma_rresp),
        .mem_dma_rlast       (mem_dma_rlast),
        .mem_dma_rvalid      (mem_dma_rvalid),
        .dma_mem_rready      (dma_mem_rready)
    );

    // RELEASE RECORDS
    sal_dma_release u_release (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .running                 (running_q),
        .regs_dma_grp_cfg        (regs_dma_grp_cfg),
        .repair_dma_release_valid(repair_dma_release_valid),
        .repair_dma_release      (repair_dma_release),
        .dma_repair_release_ready(dma_repair_release_ready),
        .release_busy            (dma_sched_release_busy),
        .release_error_hold      (read_error_count),
        .release_error_valid     (release_error_valid),
        .release_error_group     (release_error_group),
        .dma_mem_awid            (dma_mem_awid),
        .dma_mem_awaddr          (dma_mem_awaddr),
        .dma_mem_awlen           (dma_mem_awlen),
        .dma_mem_awvalid         (dma_mem_awvalid),
        .mem_dma_awready         (mem_dma_awready),
        .dma_mem_wdata           (dma_mem_wdata),
        .dma_mem_wstrb           (dma_mem_wstrb),
        .dma_mem_wlast           (dma_mem_wlast),
        .dma_mem_wvalid          (dma_mem_wvalid),
        .mem_dma_wready          (mem_dma_wready),
        .mem_dma_bresp           (mem_dma_bresp),
        .mem_dma_bvalid          (mem_dma_bvalid),
        .dma_mem_bready          (dma_mem_bready)
    );

    // A release error waits in its register while a read error pulses, so
    // the two error sources never pulse together.
    assign unit_error_valid = read_error_valid || release_error_valid;
    assign unit_error_group = release_error_valid ? release_error_group : read_error_group;
    assign axi_error_count = read_error_count || release_error_valid;
    assign completion = 1'b0;

    // RECEIVER OUTPUTS
    assign dma_track_place_ready = 1'b0;
    assign dma_track_done_valid = 1'b0;
    assign dma_track_done = '0;
    assign dma_buf_rd_en = 1'b0;
    assign dma_buf_rd_addr = '0;
    assign dma_rx_free_valid = 1'b0;
    assign dma_rx_free_slot = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    assign unused_inputs = ^{
      track_dma_place_valid,
      track_dma_place,
      buf_dma_rd_data,
      mem_dma_bid,
      regs_dma_grp_open,
      regs_dma_grp_close
    };
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_receiver

    // PLACEMENT
    logic   place_error_valid;
    group_t place_error_group;
    logic   place_error_count;

    sal_dma_place u_place (
        .clk                  (clk),
        .rst_n                (rst_n),
        .running              (running_q),
        .regs_dma_grp_cfg     (regs_dma_grp_cfg),
        .regs_dma_grp_open    (regs_dma_grp_open),
        .regs_dma_grp_close   (regs_dma_grp_close),
        .track_dma_place_valid(track_dma_place_valid),
        .track_dma_place      (track_dma_place),
        .dma_track_place_ready(dma_track_place_ready),
        .dma_track_done_valid (dma_track_done_valid),
        .dma_track_done       (dma_track_done),
        .place_error_valid    (place_error_valid),
        .place_error_group    (place_error_group),
        .place_error_count    (place_error_count),
        .dma_buf_rd_en        (dma_buf_rd_en),
        .dma_buf_rd_addr      (dma_buf_rd_addr),
        .buf_dma_rd_data      (buf_dma_rd_data),
        .dma_rx_free_valid    (dma_rx_free_valid),
        .dma_rx_free_slot     (dma_rx_free_slot),
        .dma_mem_awid         (dma_mem_awid),
        .dma_mem_awaddr       (dma_mem_awaddr),
        .dma_mem_awlen        (dma_mem_awlen),
        .dma_mem_awvalid      (dma_mem_awvalid),
        .mem_dma_awready      (mem_dma_awready),
        .dma_mem_wdata        (dma_mem_wdata),
        .dma_mem_wstrb        (dma_mem_wstrb),
        .dma_mem_wlast        (dma_mem_wlast),
        .dma_mem_wvalid       (dma_mem_wvalid),
        .mem_dma_wready       (mem_dma_wready),
        .mem_dma_bresp        (mem_dma_bresp),
        .mem_dma_bvalid       (mem_dma_bvalid),
        .dma_mem_bready       (dma_mem_bready)
    );

    assign unit_error_valid = place_error_valid;
    assign unit_error_group = place_error_group;
    assign axi_error_count = place_error_count;
    assign completion = dma_track_done_valid;

    // SOURCE OUTPUTS
    assign dma_sched_job_ready = 1'b0;
    assign dma_sched_inflight = '0;
    assign dma_sched_done_valid = 1'b0;
    assign dma_sched_done_group = '0;
    assign dma_repair_busy = '0;
    assign dma_sched_room = '0;
    assign dma_buf_entry_list = '0;
    assign dma_sched_release_busy = '0;
    assign dma_buf_wr_en = 1'b0;
    assign dma_buf_wr_addr = '0;
    assign dma_buf_wr_data = '0;
    assign dma_tx_seg_valid = 1'b0;
    assign dma_tx_seg = '0;
    assign dma_repair_release_ready = 1'b0;
    assign dma_mem_arid = '0;
    assign dma_mem_araddr = '0;
    assign dma_mem_arlen = '0;
    assign dma_mem_arvalid = 1'b0;
    assign dma_mem_rready = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    assign unused_inputs = ^{
      sched_dma_active,
      sched_dma_owed,
      sched_dma_job_valid,
      sched_dma_job,
      sched_dma_epoch,
      tx_dma_seg_ready,
      tx_dma_free_valid,
      tx_dma_free_slot,
      repair_dma_release_valid,
      repair_dma_release,
      mem_dma_arready,
      mem_dma_rid,
      mem_dma_rdata,
      mem_dma_rresp,
      mem_dma_rlast,
      mem_dma_rvalid,
      mem_dma_bid
    };
    /* verilator lint_on UNUSEDSIGNAL */

  end

  // STATISTICS AND INTERRUPTS
  always_comb begin
    dma_regs_stat = '0;
    dma_regs_stat[ST_AXI_ERROR] = axi_error_count;
    dma_regs_irq = '0;
    dma_regs_irq[IRQ_COMPLETION] = completion;
    dma_regs_irq[IRQ_ERROR] = unit_error_valid;
  end

  assign dma_unit_error_valid = unit_error_valid;
  assign dma_unit_error_group = unit_error_group;

endmodule
