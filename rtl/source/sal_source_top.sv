// Source build: fetches segments from the host ring, sends and repairs them.
module sal_source_top
  import sal_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // MAC TRANSMIT
  output logic [DATA_W-1:0]     sal_mac_tdata,
  output logic [KEEP_W-1:0]     sal_mac_tkeep,
  output logic                  sal_mac_tvalid,
  output logic                  sal_mac_tlast,
  input  logic                  mac_sal_tready,

  // MAC RECEIVE
  input  logic [DATA_W-1:0]     mac_sal_tdata,
  input  logic [KEEP_W-1:0]     mac_sal_tkeep,
  input  logic                  mac_sal_tvalid,
  input  logic                  mac_sal_tlast,
  input  logic                  mac_sal_tuser,

  // HOST MEMORY WRITE
  output logic [AXI_ID_W-1:0]   sal_mem_awid,
  output logic [ADDR_W-1:0]     sal_mem_awaddr,
  output logic [AXI_LEN_W-1:0]  sal_mem_awlen,
  output logic [2:0]            sal_mem_awsize,
  output logic [1:0]            sal_mem_awburst,
  output logic                  sal_mem_awvalid,
  input  logic                  mem_sal_awready,
  output logic [DATA_W-1:0]     sal_mem_wdata,
  output logic [KEEP_W-1:0]     sal_mem_wstrb,
  output logic                  sal_mem_wlast,
  output logic                  sal_mem_wvalid,
  input  logic                  mem_sal_wready,
  input  logic [AXI_ID_W-1:0]   mem_sal_bid,
  input  logic [1:0]            mem_sal_bresp,
  input  logic                  mem_sal_bvalid,
  output logic                  sal_mem_bready,

  // HOST MEMORY READ
  output logic [AXI_ID_W-1:0]   sal_mem_arid,
  output logic [ADDR_W-1:0]     sal_mem_araddr,
  output logic [AXI_LEN_W-1:0]  sal_mem_arlen,
  output logic [2:0]            sal_mem_arsize,
  output logic [1:0]            sal_mem_arburst,
  output logic                  sal_mem_arvalid,
  input  logic                  mem_sal_arready,
  input  logic [AXI_ID_W-1:0]   mem_sal_rid,
  input  logic [DATA_W-1:0]     mem_sal_rdata,
  input  logic [1:0]            mem_sal_rresp,
  input  logic                  mem_sal_rlast,
  input  logic                  mem_sal_rvalid,
  output logic                  sal_mem_rready,

  // REGISTERS
  input  logic                  apb_sal_psel,
  input  logic                  apb_sal_penable,
  input  logic                  apb_sal_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_sal_paddr,
  input  logic [APB_DATA_W-1:0] apb_sal_pwdata,
  input  logic [3:0]            apb_sal_pstrb,
  output logic [APB_DATA_W-1:0] sal_apb_prdata,
  output logic                  sal_apb_pready,
  output logic                  sal_apb_pslverr,

  output logic                  sal_host_irq
);

  // RESET AND TIME BASE
  logic                  core_rst_n;
  logic                  tick_us;
  usec_t                 unused_now_us;  // the source times in ticks only

  sal_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(core_rst_n)
  );

  // REGISTER FILE OUTPUTS
  gcfg_t                 regs_gcfg;
  grp_cfg_t [GROUPS-1:0] regs_grp_cfg;
  grp_ctl_t [GROUPS-1:0] regs_grp_ctl;
  logic     [GROUPS-1:0] regs_grp_open;
  logic     [GROUPS-1:0] regs_grp_close;
  logic                  unit_init_done;

  sal_timebase u_timebase (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .cfg_prescale(regs_gcfg.prescale),
    .tick_us     (tick_us),
    .now_us      (unused_now_us)
  );

  // SCHEDULER AND REPAIR ENGINE
  logic                  sched_dma_job_valid;
  tx_job_t               sched_dma_job;
  logic                  dma_sched_job_ready;
  logic                  sched_repair_req_valid;
  group_t                sched_repair_req_group;
  logic                  repair_sched_rsp_valid;
  logic                  repair_sched_rsp_found;
  psn_t                  repair_sched_rsp_psn;
  logic     [GROUPS-1:0] repair_sched_pending;
  psn_t     [GROUPS-1:0] repair_sched_cumack;
  psn_t     [GROUPS-1:0] sched_repair_next;
  logic     [GROUPS-1:0] sched_repair_blocked;
  logic                  sched_repair_data_valid;
  group_t                sched_repair_data_group;
  psn_hold_t             sched_repair_hold;
  logic                  tx_repair_data_valid;
  logic                  tx_repair_data_last;
  logic     [GROUPS-1:0] repair_tx_last_ok;
  logic     [GROUPS-1:0] unit_tx_grp_stop;
  epoch_t   [GROUPS-1:0] sched_dma_epoch;
  logic     [GROUPS-1:0] sched_regs_disable_done;
  logic     [GROUPS-1:0] sched_regs_error;
  psn_t     [GROUPS-1:0] repair_regs_released;
  logic                  repair_init_done;

  // HOST DMA
  inflight_t [GROUPS-1:0]   dma_sched_inflight;
  logic      [GROUPS-1:0]   dma_sched_release_busy;
  logic                     dma_sched_done_valid;
  group_t                   dma_sched_done_group;
  logic                     dma_sched_error_valid;
  group_t                   dma_sched_error_group;
  psn_hold_t [TX_SLOTS-1:0] dma_repair_busy;
  logic                     repair_dma_release_valid;
  group_psn_t               repair_dma_release;
  logic                     dma_repair_release_ready;
  logic                     dma_tx_seg_valid;
  tx_seg_t                  dma_tx_seg;
  logic                     tx_dma_seg_ready;
  logic                     tx_dma_slot_free_valid;
  tx_slot_t                 tx_dma_slot_free;
  logic                     dma_buf_wr_en;
  block_addr_t              dma_buf_wr_addr;
  logic [DATA_W-1:0]        dma_buf_wr_data;
  slot_list_t [TX_SLOTS-1:0] dma_buf_entry_list;
  logic                     tx_buf_rd_en;
  block_addr_t              tx_buf_rd_addr;
  logic [DATA_W-1:0]        buf_tx_rd_data;
  logic [BUF_ADDR_W-1:0]    buf_wr_addr;
  logic [BUF_ADDR_W-1:0]    buf_rd_addr;
  logic [GROUPS-1:0]        sched_dma_active;
  logic [GROUPS-1:0]        sched_dma_owed;
  logic [GROUPS-1:0]        dma_sched_room;

  // CONTROL FRAMES
  logic                  rx_repair_ctl_valid;
  ctl_evt_t              rx_repair_ctl;
  logic                  repair_rx_ctl_ready;
  logic                  repair_tx_ctl_valid;
  tx_ctl_t               repair_tx_ctl;
  logic                  tx_repair_ctl_ready;

  // STATISTICS AND INTERRUPTS
  logic [STATS-1:0]      rx_regs_stat;
  logic [STATS-1:0]      tx_regs_stat;
  logic [STATS-1:0]      repair_regs_stat;
  logic [STATS-1:0]      dma_regs_stat;
  logic [IRQ_CAUSES-1:0] repair_regs_irq;
  logic [IRQ_CAUSES-1:0] dma_regs_irq;

  // Receive-only outputs of the shared frame receiver and host DMA. The
  // source takes no segments, CONFIRMs or SYNCs, and places nothing.
  logic                  rx_unused_seg_valid;
  rx_seg_t               rx_unused_seg;
  seg_seq_t              rx_unused_seg_seq;
  logic                  rx_unused_down_valid;
  ctl_evt_t              rx_unused_down;
  logic                  rx_unused_buf_wr_en;
  block_addr_t           rx_unused_buf_wr_addr;
  slot_list_t [BUF_SLOTS-1:0] rx_unused_entry_list;
  logic [DATA_W-1:0]     rx_unused_buf_wr_data;
  logic                  dma_unused_place_ready;
  logic                  dma_unused_done_valid;
  place_done_t           dma_unused_done;
  logic                  dma_unused_slot_free_valid;
  buf_slot_t             dma_unused_slot_free;
  logic                  dma_unused_buf_rd_en;
  block_addr_t              dma_unused_buf_rd_addr;
  logic                  unit_unused_rsp_valid;
  logic [APB_DATA_W-1:0] unit_unused_rsp_data;
  logic                  regs_unused_unit_valid;
  logic                  regs_unused_unit_write;
  logic [11:0]           regs_unused_unit_addr;
  logic [APB_DATA_W-1:0] regs_unused_unit_wdata;

  assign unit_init_done        = repair_init_done;
  assign unit_unused_rsp_valid = 1'b0;
  assign unit_unused_rsp_data  = '0;

  // REGISTERS
  sal_regs #(
    .BUILD        (BUILD_SOURCE),
    .STATS_PRESENT(SOURCE_STATS)
  ) u_regs (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .apb_regs_psel         (apb_sal_psel),
    .apb_regs_penable      (apb_sal_penable),
    .apb_regs_pwrite       (apb_sal_pwrite),
    .apb_regs_paddr        (apb_sal_paddr),
    .apb_regs_pwdata       (apb_sal_pwdata),
    .apb_regs_pstrb        (apb_sal_pstrb),
    .regs_apb_prdata       (sal_apb_prdata),
    .regs_apb_pready       (sal_apb_pready),
    .regs_apb_pslverr      (sal_apb_pslverr),
    .unit_regs_init_done   (unit_init_done),
    .regs_unit_gcfg        (regs_gcfg),
    .regs_unit_grp_cfg     (regs_grp_cfg),
    .regs_unit_grp_ctl     (regs_grp_ctl),
    .regs_unit_grp_open    (regs_grp_open),
    .regs_unit_grp_close   (regs_grp_close),
    .unit_regs_psn_a       (repair_sched_cumack),
    .unit_regs_psn_b       (sched_repair_next),
    .unit_regs_psn_c       (repair_regs_released),
    .unit_regs_disable_done(sched_regs_disable_done),
    .unit_regs_group_error (sched_regs_error),
    .unit_regs_stat        (rx_regs_stat | tx_regs_stat | repair_regs_stat | dma_regs_stat),
    .unit_regs_irq         (repair_regs_irq | dma_regs_irq),
    .regs_unit_req_valid   (regs_unused_unit_valid),
    .regs_unit_req_write   (regs_unused_unit_write),
    .regs_unit_req_addr    (regs_unused_unit_addr),
    .regs_unit_req_wdata   (regs_unused_unit_wdata),
    .unit_regs_rsp_valid   (unit_unused_rsp_valid),
    .unit_regs_rsp_data    (unit_unused_rsp_data),
    .regs_host_irq         (sal_host_irq)
  );

  // FRAME RECEIVER
  sal_frame_rx #(
    .BUILD(BUILD_SOURCE)
  ) u_frame_rx (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .regs_rx_gcfg        (regs_gcfg),
    .regs_rx_grp_cfg     (regs_grp_cfg),
    .regs_rx_grp_ctl     (regs_grp_ctl),
    .track_rx_epoch      ('0),
    .unit_rx_init_done   (unit_init_done),
    .mac_rx_tdata        (mac_sal_tdata),
    .mac_rx_tkeep        (mac_sal_tkeep),
    .mac_rx_tvalid       (mac_sal_tvalid),
    .mac_rx_tlast        (mac_sal_tlast),
    .mac_rx_tuser        (mac_sal_tuser),
    .rx_up_ctl_valid     (rx_repair_ctl_valid),
    .rx_up_ctl           (rx_repair_ctl),
    .up_rx_ctl_ready     (repair_rx_ctl_ready),
    .rx_down_ctl_valid   (rx_unused_down_valid),
    .rx_down_ctl         (rx_unused_down),
    .down_rx_ctl_ready   (1'b0),
    .rx_track_seg_valid  (rx_unused_seg_valid),
    .rx_track_seg        (rx_unused_seg),
    .track_rx_seg_ready  (1'b0),
    .rx_aggr_seg_seq     (rx_unused_seg_seq),
    .rx_buf_wr_en        (rx_unused_buf_wr_en),
    .rx_buf_wr_addr      (rx_unused_buf_wr_addr),
    .rx_buf_entry_list   (rx_unused_entry_list),
    .rx_buf_wr_data      (rx_unused_buf_wr_data),
    .track_rx_free_valid (1'b0),
    .track_rx_free_slot  ('0),
    .dma_rx_free_valid   (1'b0),
    .dma_rx_free_slot    ('0),
    .rx_regs_stat        (rx_regs_stat)
  );

  // SLOT SCHEDULER
  sal_sched u_sched (
    .clk                     (clk),
    .rst_n                   (core_rst_n),
    .regs_sched_gcfg         (regs_gcfg),
    .regs_sched_grp_ctl      (regs_grp_ctl),
    .regs_sched_grp_open     (regs_grp_open),
    .regs_sched_grp_close    (regs_grp_close),
    .sched_dma_job_valid     (sched_dma_job_valid),
    .sched_dma_job           (sched_dma_job),
    .dma_sched_job_ready     (dma_sched_job_ready),
    .dma_sched_inflight      (dma_sched_inflight),
    .dma_sched_release_busy  (dma_sched_release_busy),
    .dma_sched_done_valid    (dma_sched_done_valid),
    .dma_sched_done_group    (dma_sched_done_group),
    .dma_sched_error_valid   (dma_sched_error_valid),
    .dma_sched_error_group   (dma_sched_error_group),
    .sched_dma_epoch         (sched_dma_epoch),
    .sched_dma_active        (sched_dma_active),
    .sched_dma_owed          (sched_dma_owed),
    .dma_sched_room          (dma_sched_room),
    .sched_repair_req_valid  (sched_repair_req_valid),
    .sched_repair_req_group  (sched_repair_req_group),
    .repair_sched_rsp_valid  (repair_sched_rsp_valid),
    .repair_sched_rsp_found  (repair_sched_rsp_found),
    .repair_sched_rsp_psn    (repair_sched_rsp_psn),
    .repair_sched_pending    (repair_sched_pending),
    .repair_sched_cumack     (repair_sched_cumack),
    .sched_repair_next       (sched_repair_next),
    .sched_repair_blocked    (sched_repair_blocked),
    .sched_repair_data_valid (sched_repair_data_valid),
    .sched_repair_data_group (sched_repair_data_group),
    .sched_repair_hold       (sched_repair_hold),
    .sched_regs_disable_done (sched_regs_disable_done),
    .sched_regs_error        (sched_regs_error)
  );

  // REPAIR ENGINE
  sal_repair u_repair (
    .clk                      (clk),
    .rst_n                    (core_rst_n),
    .tick_us                  (tick_us),
    .regs_repair_gcfg         (regs_gcfg),
    .regs_repair_grp_ctl      (regs_grp_ctl),
    .regs_repair_grp_open     (regs_grp_open),
    .regs_repair_grp_close    (regs_grp_close),
    .dma_repair_error_valid   (dma_sched_error_valid),
    .dma_repair_error_group   (dma_sched_error_group),
    .repair_init_done         (repair_init_done),
    .rx_repair_ctl_valid      (rx_repair_ctl_valid),
    .rx_repair_ctl            (rx_repair_ctl),
    .repair_rx_ctl_ready      (repair_rx_ctl_ready),
    .sched_repair_next        (sched_repair_next),
    .sched_repair_blocked     (sched_repair_blocked),
    .sched_repair_data_valid  (sched_repair_data_valid),
    .sched_repair_data_group  (sched_repair_data_group),
    .tx_repair_data_valid     (tx_repair_data_valid),
    .tx_repair_data_group     (dma_tx_seg.group),
    .tx_repair_data_last      (tx_repair_data_last),
    .repair_tx_last_ok        (repair_tx_last_ok),
    .sched_repair_req_valid   (sched_repair_req_valid),
    .sched_repair_req_group   (sched_repair_req_group),
    .repair_sched_rsp_valid   (repair_sched_rsp_valid),
    .repair_sched_rsp_found   (repair_sched_rsp_found),
    .repair_sched_rsp_psn     (repair_sched_rsp_psn),
    .repair_sched_pending     (repair_sched_pending),
    .repair_sched_cumack      (repair_sched_cumack),
    .sched_repair_hold        (sched_repair_hold),
    .dma_repair_busy          (dma_repair_busy),
    .repair_regs_released     (repair_regs_released),
    .repair_tx_ctl_valid      (repair_tx_ctl_valid),
    .repair_tx_ctl            (repair_tx_ctl),
    .tx_repair_ctl_ready      (tx_repair_ctl_ready),
    .repair_dma_release_valid (repair_dma_release_valid),
    .repair_dma_release       (repair_dma_release),
    .dma_repair_release_ready (dma_repair_release_ready),
    .repair_regs_stat         (repair_regs_stat),
    .repair_regs_irq          (repair_regs_irq)
  );

  // HOST DMA
  sal_host_dma #(
    .BUILD(BUILD_SOURCE)
  ) u_host_dma (
    .clk                      (clk),
    .rst_n                    (core_rst_n),
    .regs_dma_grp_cfg         (regs_grp_cfg),
    .regs_dma_grp_open        (regs_grp_open),
    .regs_dma_grp_close       (regs_grp_close),
    .sched_dma_job_valid      (sched_dma_job_valid),
    .sched_dma_job            (sched_dma_job),
    .dma_sched_job_ready      (dma_sched_job_ready),
    .sched_dma_epoch          (sched_dma_epoch),
    .dma_sched_inflight       (dma_sched_inflight),
    .dma_sched_done_valid     (dma_sched_done_valid),
    .dma_sched_done_group     (dma_sched_done_group),
    .dma_unit_error_valid     (dma_sched_error_valid),
    .dma_unit_error_group     (dma_sched_error_group),
    .dma_repair_busy          (dma_repair_busy),
    .sched_dma_active         (sched_dma_active),
    .sched_dma_owed           (sched_dma_owed),
    .dma_sched_room           (dma_sched_room),
    .dma_buf_wr_en            (dma_buf_wr_en),
    .dma_buf_wr_addr          (dma_buf_wr_addr),
    .dma_buf_wr_data          (dma_buf_wr_data),
    .dma_buf_entry_list       (dma_buf_entry_list),
    .dma_tx_seg_valid         (dma_tx_seg_valid),
    .dma_tx_seg               (dma_tx_seg),
    .tx_dma_seg_ready         (tx_dma_seg_ready),
    .tx_dma_free_valid        (tx_dma_slot_free_valid),
    .tx_dma_free_slot         (tx_dma_slot_free),
    .repair_dma_release_valid (repair_dma_release_valid),
    .repair_dma_release       (repair_dma_release),
    .dma_repair_release_ready (dma_repair_release_ready),
    .dma_sched_release_busy   (dma_sched_release_busy),
    .track_dma_place_valid    (1'b0),
    .track_dma_place          ('0),
    .dma_track_place_ready    (dma_unused_place_ready),
    .dma_track_done_valid     (dma_unused_done_valid),
    .dma_track_done           (dma_unused_done),
    .dma_buf_rd_en            (dma_unused_buf_rd_en),
    .dma_buf_rd_addr          (dma_unused_buf_rd_addr),
    .buf_dma_rd_data          ('0),
    .dma_rx_free_valid        (dma_unused_slot_free_valid),
    .dma_rx_free_slot         (dma_unused_slot_free),
    .dma_mem_awid             (sal_mem_awid),
    .dma_mem_awaddr           (sal_mem_awaddr),
    .dma_mem_awlen            (sal_mem_awlen),
    .dma_mem_awsize           (sal_mem_awsize),
    .dma_mem_awburst          (sal_mem_awburst),
    .dma_mem_awvalid          (sal_mem_awvalid),
    .mem_dma_awready          (mem_sal_awready),
    .dma_mem_wdata            (sal_mem_wdata),
    .dma_mem_wstrb            (sal_mem_wstrb),
    .dma_mem_wlast            (sal_mem_wlast),
    .dma_mem_wvalid           (sal_mem_wvalid),
    .mem_dma_wready           (mem_sal_wready),
    .mem_dma_bid              (mem_sal_bid),
    .mem_dma_bresp            (mem_sal_bresp),
    .mem_dma_bvalid           (mem_sal_bvalid),
    .dma_mem_bready           (sal_mem_bready),
    .dma_mem_arid             (sal_mem_arid),
    .dma_mem_araddr           (sal_mem_araddr),
    .dma_mem_arlen            (sal_mem_arlen),
    .dma_mem_arsize           (sal_mem_arsize),
    .dma_mem_arburst          (sal_mem_arburst),
    .dma_mem_arvalid          (sal_mem_arvalid),
    .mem_dma_arready          (mem_sal_arready),
    .mem_dma_rid              (mem_sal_rid),
    .mem_dma_rdata            (mem_sal_rdata),
    .mem_dma_rresp            (mem_sal_rresp),
    .mem_dma_rlast            (mem_sal_rlast),
    .mem_dma_rvalid           (mem_sal_rvalid),
    .dma_mem_rready           (sal_mem_rready),
    .dma_regs_stat            (dma_regs_stat),
    .dma_regs_irq             (dma_regs_irq)
  );

  // TRANSMIT BUFFER
  sal_slot_map u_wr_map (
    .entry_list(dma_buf_entry_list),
    .block_addr(dma_buf_wr_addr),
    .buf_addr  (buf_wr_addr)
  );

  sal_slot_map u_rd_map (
    .entry_list(dma_buf_entry_list),
    .block_addr(tx_buf_rd_addr),
    .buf_addr  (buf_rd_addr)
  );

  sal_ram_2p #(
    .WORDS(BUF_WORDS),
    .WIDTH(DATA_W)
  ) u_tx_buffer (
    .clk    (clk),
    .wr_en  (dma_buf_wr_en),
    .wr_addr(buf_wr_addr),
    .wr_data(dma_buf_wr_data),
    .rd_en  (tx_buf_rd_en),
    .rd_addr(buf_rd_addr),
    .rd_data(buf_tx_rd_data)
  );

  // FRAME TRANSMITTER
  // The transmitter takes a segment in the cycle it picks it, and sets LAST
  // from the same spacing flag the repair engine sees here.
  assign tx_repair_data_valid = dma_tx_seg_valid && tx_dma_seg_ready && !dma_tx_seg.repair;
  assign tx_repair_data_last = dma_tx_seg.last && repair_tx_last_ok[dma_tx_seg.group];

  // Frames not yet started are dropped when their group is closed or stopped.
  always_comb begin
    unit_tx_grp_stop = regs_grp_close;
    if (dma_sched_error_valid) begin
      unit_tx_grp_stop[dma_sched_error_group] = 1'b1;
    end
  end

  sal_frame_tx #(
    .BUILD(BUILD_SOURCE)
  ) u_frame_tx (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .regs_tx_gcfg      (regs_gcfg),
    .regs_tx_grp_cfg   (regs_grp_cfg),
    .unit_tx_ctl_valid (repair_tx_ctl_valid),
    .unit_tx_ctl       (repair_tx_ctl),
    .tx_unit_ctl_ready (tx_repair_ctl_ready),
    .unit_tx_last_ok   (repair_tx_last_ok),
    .unit_tx_grp_stop  (unit_tx_grp_stop),
    .dma_tx_seg_valid  (dma_tx_seg_valid),
    .dma_tx_seg        (dma_tx_seg),
    .tx_dma_seg_ready  (tx_dma_seg_ready),
    .tx_buf_rd_en      (tx_buf_rd_en),
    .tx_buf_rd_addr    (tx_buf_rd_addr),
    .buf_tx_rd_data    (buf_tx_rd_data),
    .tx_dma_free_valid (tx_dma_slot_free_valid),
    .tx_dma_free_slot  (tx_dma_slot_free),
    .tx_mac_tdata      (sal_mac_tdata),
    .tx_mac_tkeep      (sal_mac_tkeep),
    .tx_mac_tvalid     (sal_mac_tvalid),
    .tx_mac_tlast      (sal_mac_tlast),
    .mac_tx_tready     (mac_sal_tready),
    .tx_regs_stat      (tx_regs_stat)
  );

endmodule
