// Receiver-aggregator build: places segments, tracks losses and merges its children.
module sal_receiver_top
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
  usec_t                 unused_now_us;  // the wheel counts ticks only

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
  logic                  regs_aggr_req_valid;
  logic                  regs_aggr_req_write;
  logic [11:0]           regs_aggr_req_addr;
  logic [APB_DATA_W-1:0] regs_aggr_req_wdata;
  logic                  aggr_regs_rsp_valid;
  logic [APB_DATA_W-1:0] aggr_regs_rsp_data;

  sal_timebase u_timebase (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .cfg_prescale(regs_gcfg.prescale),
    .tick_us     (tick_us),
    .now_us      (unused_now_us)
  );

  // FRAME RECEIVER OUTPUTS
  logic                  rx_track_seg_valid;
  rx_seg_t               rx_track_seg;
  logic                  track_rx_seg_ready;
  epoch_t   [GROUPS-1:0] track_rx_epoch;
  logic                  rx_track_ctl_valid;
  ctl_evt_t              rx_track_ctl;
  logic                  track_rx_ctl_ready;
  logic                  rx_aggr_ctl_valid;
  ctl_evt_t              rx_aggr_ctl;
  logic                  aggr_rx_ctl_ready;
  logic                  rx_buf_wr_en;
  block_addr_t           rx_buf_wr_addr;
  slot_list_t [BUF_SLOTS-1:0] rx_buf_entry_list;
  logic [BUF_ADDR_W-1:0] buf_wr_addr;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [DATA_W-1:0]     rx_buf_wr_data;
  logic                  track_rx_free_valid;
  buf_slot_t             track_rx_free_slot;
  logic                  dma_rx_free_valid;
  buf_slot_t             dma_rx_free_slot;

  // TRACKER, TIMER WHEEL AND AGGREGATOR
  logic                  track_init_done;
  logic                  wheel_init_done;
  logic                  aggr_init_done;
  logic                  track_dma_place_valid;
  place_job_t            track_dma_place;
  logic                  dma_track_place_ready;
  logic                  dma_track_done_valid;
  place_done_t           dma_track_done;
  logic                  dma_track_error_valid;
  group_t                dma_track_error_group;
  logic                  track_wheel_cmd_valid;
  wheel_cmd_t            track_wheel_cmd;
  logic                  wheel_track_cmd_ready;
  logic [WHEEL_W-1:0]    wheel_track_slot_now;
  logic                  wheel_track_exp_valid;
  expiry_t               wheel_track_exp;
  logic                  track_wheel_exp_ready;
  logic                  track_aggr_ack_valid;
  group_psn_t            track_aggr_ack;
  logic                  track_aggr_nack_valid;
  nack_t                 track_aggr_nack;
  logic                  aggr_track_nack_ready;
  psn_t     [GROUPS-1:0] track_aggr_highest;
  logic                  track_aggr_data_valid;
  group_t                track_aggr_data_group;
  logic                  track_aggr_data_last;
  logic                  track_aggr_sync_valid;
  group_t                track_aggr_sync_group;
  seg_seq_t              track_aggr_seg_seq;
  seg_seq_t              rx_aggr_seg_seq;
  psn_t     [GROUPS-1:0] track_regs_base;
  psn_t     [GROUPS-1:0] aggr_regs_reported;
  logic     [GROUPS-1:0] track_regs_disable_done;
  logic     [GROUPS-1:0] track_regs_error;
  logic                  aggr_tx_ctl_valid;
  tx_ctl_t               aggr_tx_ctl;
  logic                  tx_aggr_ctl_ready;

  // HOST DMA
  logic                  dma_buf_rd_en;
  block_addr_t           dma_buf_rd_addr;
  logic [DATA_W-1:0]     buf_dma_rd_data;

  // STATISTICS AND INTERRUPTS
  logic [STATS-1:0]      rx_regs_stat;
  logic [STATS-1:0]      tx_regs_stat;
  logic [STATS-1:0]      track_regs_stat;
  logic [STATS-1:0]      aggr_regs_stat;
  logic [STATS-1:0]      dma_regs_stat;
  logic [IRQ_CAUSES-1:0] track_regs_irq;
  logic [IRQ_CAUSES-1:0] aggr_regs_irq;
  logic [IRQ_CAUSES-1:0] dma_regs_irq;

  // Transmit-only ports of the shared units. A receiver sends no segments
  // and reads no host memory.
  logic                  dma_unused_job_ready;
  inflight_t [GROUPS-1:0] dma_unused_inflight;
  logic                  dma_unused_done_valid;
  group_t                dma_unused_done_group;
  psn_hold_t [TX_SLOTS-1:0] dma_unused_busy;
  logic                  dma_unused_buf_wr_en;
  block_addr_t           dma_unused_buf_wr_addr;
  slot_list_t [TX_SLOTS-1:0] dma_unused_entry_list;
  logic     [GROUPS-1:0] dma_unused_room;
  logic [DATA_W-1:0]     dma_unused_buf_wr_data;
  logic                  dma_unused_seg_valid;
  tx_seg_t               dma_unused_seg;
  logic                  dma_unused_release_ready;
  logic     [GROUPS-1:0] dma_unused_release_busy;
  logic                  tx_unused_seg_ready;
  logic                  tx_unused_buf_rd_en;
  block_addr_t           tx_unused_buf_rd_addr;
  logic                  tx_unused_free_valid;
  tx_slot_t              tx_unused_free_slot;

  assign unit_init_done = track_init_done & wheel_init_done & aggr_init_done;

  // REGISTERS
  sal_regs #(
    .BUILD        (BUILD_RECEIVER),
    .STATS_PRESENT(RECEIVER_STATS)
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
    .unit_regs_psn_a       (track_regs_base),
    .unit_regs_psn_b       (track_aggr_highest),
    .unit_regs_psn_c       (aggr_regs_reported),
    .unit_regs_disable_done(track_regs_disable_done),
    .unit_regs_group_error (track_regs_error),
    .unit_regs_stat        (rx_regs_stat | tx_regs_stat | track_regs_stat | aggr_regs_stat | dma_regs_stat),
    .unit_regs_irq         (track_regs_irq | aggr_regs_irq | dma_regs_irq),
    .regs_unit_req_valid   (regs_aggr_req_valid),
    .regs_unit_req_write   (regs_aggr_req_write),
    .regs_unit_req_addr    (regs_aggr_req_addr),
    .regs_unit_req_wdata   (regs_aggr_req_wdata),
    .unit_regs_rsp_valid   (aggr_regs_rsp_valid),
    .unit_regs_rsp_data    (aggr_regs_rsp_data),
    .regs_host_irq         (sal_host_irq)
  );

  // FRAME RECEIVER
  sal_frame_rx #(
    .BUILD(BUILD_RECEIVER)
  ) u_frame_rx (
    .clk                 (clk),
    .rst_n               (core_rst_n),
    .regs_rx_gcfg        (regs_gcfg),
    .regs_rx_grp_cfg     (regs_grp_cfg),
    .regs_rx_grp_ctl     (regs_grp_ctl),
    .track_rx_epoch      (track_rx_epoch),
    .unit_rx_init_done   (unit_init_done),
    .mac_rx_tdata        (mac_sal_tdata),
    .mac_rx_tkeep        (mac_sal_tkeep),
    .mac_rx_tvalid       (mac_sal_tvalid),
    .mac_rx_tlast        (mac_sal_tlast),
    .mac_rx_tuser        (mac_sal_tuser),
    .rx_up_ctl_valid     (rx_aggr_ctl_valid),
    .rx_up_ctl           (rx_aggr_ctl),
    .up_rx_ctl_ready     (aggr_rx_ctl_ready),
    .rx_down_ctl_valid   (rx_track_ctl_valid),
    .rx_down_ctl         (rx_track_ctl),
    .down_rx_ctl_ready   (track_rx_ctl_ready),
    .rx_track_seg_valid  (rx_track_seg_valid),
    .rx_track_seg        (rx_track_seg),
    .track_rx_seg_ready  (track_rx_seg_ready),
    .rx_aggr_seg_seq     (rx_aggr_seg_seq),
    .rx_buf_wr_en        (rx_buf_wr_en),
    .rx_buf_wr_addr      (rx_buf_wr_addr),
    .rx_buf_entry_list   (rx_buf_entry_list),
    .rx_buf_wr_data      (rx_buf_wr_data),
    .track_rx_free_valid (track_rx_free_valid),
    .track_rx_free_slot  (track_rx_free_slot),
    .dma_rx_free_valid   (dma_rx_free_valid),
    .dma_rx_free_slot    (dma_rx_free_slot),
    .rx_regs_stat        (rx_regs_stat)
  );

  // RECEIVE BUFFER
  sal_slot_map u_wr_map (
    .entry_list(rx_buf_entry_list),
    .block_addr(rx_buf_wr_addr),
    .buf_addr  (buf_wr_addr)
  );

  sal_slot_map u_rd_map (
    .entry_list(rx_buf_entry_list),
    .block_addr(dma_buf_rd_addr),
    .buf_addr  (buf_rd_addr)
  );

  sal_ram_2p #(
    .WORDS(BUF_WORDS),
    .WIDTH(DATA_W)
  ) u_rx_buffer (
    .clk    (clk),
    .wr_en  (rx_buf_wr_en),
    .wr_addr(buf_wr_addr),
    .wr_data(rx_buf_wr_data),
    .rd_en  (dma_buf_rd_en),
    .rd_addr(buf_rd_addr),
    .rd_data(buf_dma_rd_data)
  );

  // RECEIVE TRACKER
  sal_tracker u_tracker (
    .clk                     (clk),
    .rst_n                   (core_rst_n),
    .regs_track_gcfg         (regs_gcfg),
    .regs_track_grp_cfg      (regs_grp_cfg),
    .regs_track_grp_ctl      (regs_grp_ctl),
    .regs_track_grp_open     (regs_grp_open),
    .regs_track_grp_close    (regs_grp_close),
    .track_init_done         (track_init_done),
    .rx_track_seg_valid      (rx_track_seg_valid),
    .rx_track_seg            (rx_track_seg),
    .track_rx_seg_ready      (track_rx_seg_ready),
    .rx_track_ctl_valid      (rx_track_ctl_valid),
    .rx_track_ctl            (rx_track_ctl),
    .track_rx_ctl_ready      (track_rx_ctl_ready),
    .track_rx_free_valid     (track_rx_free_valid),
    .track_rx_free_slot      (track_rx_free_slot),
    .track_rx_epoch          (track_rx_epoch),
    .track_dma_place_valid   (track_dma_place_valid),
    .track_dma_place         (track_dma_place),
    .dma_track_place_ready   (dma_track_place_ready),
    .dma_track_done_valid    (dma_track_done_valid),
    .dma_track_done          (dma_track_done),
    .dma_track_error_valid   (dma_track_error_valid),
    .dma_track_error_group   (dma_track_error_group),
    .track_wheel_cmd_valid   (track_wheel_cmd_valid),
    .track_wheel_cmd         (track_wheel_cmd),
    .wheel_track_cmd_ready   (wheel_track_cmd_ready),
    .wheel_track_slot_now    (wheel_track_slot_now),
    .wheel_track_exp_valid   (wheel_track_exp_valid),
    .wheel_track_exp         (wheel_track_exp),
    .track_wheel_exp_ready   (track_wheel_exp_ready),
    .track_aggr_ack_valid    (track_aggr_ack_valid),
    .track_aggr_ack          (track_aggr_ack),
    .track_aggr_nack_valid   (track_aggr_nack_valid),
    .track_aggr_nack         (track_aggr_nack),
    .aggr_track_nack_ready   (aggr_track_nack_ready),
    .track_aggr_highest      (track_aggr_highest),
    .track_aggr_data_valid   (track_aggr_data_valid),
    .track_aggr_data_group   (track_aggr_data_group),
    .track_aggr_data_last    (track_aggr_data_last),
    .track_aggr_sync_valid   (track_aggr_sync_valid),
    .track_aggr_sync_group   (track_aggr_sync_group),
    .track_aggr_seg_seq      (track_aggr_seg_seq),
    .track_regs_base         (track_regs_base),
    .track_regs_disable_done (track_regs_disable_done),
    .track_regs_error        (track_regs_error),
    .track_regs_stat         (track_regs_stat),
    .track_regs_irq          (track_regs_irq)
  );

  // SUPPRESSION TIMER WHEEL
  sal_wheel u_wheel (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .tick_us               (tick_us),
    .wheel_init_done       (wheel_init_done),
    .track_wheel_cmd_valid (track_wheel_cmd_valid),
    .track_wheel_cmd       (track_wheel_cmd),
    .wheel_track_cmd_ready (wheel_track_cmd_ready),
    .wheel_track_slot_now  (wheel_track_slot_now),
    .wheel_track_exp_valid (wheel_track_exp_valid),
    .wheel_track_exp       (wheel_track_exp),
    .track_wheel_exp_ready (track_wheel_exp_ready)
  );

  // AGGREGATOR
  sal_aggr u_aggr (
    .clk                   (clk),
    .rst_n                 (core_rst_n),
    .tick_us               (tick_us),
    .regs_aggr_gcfg        (regs_gcfg),
    .regs_aggr_grp_ctl     (regs_grp_ctl),
    .regs_aggr_grp_open    (regs_grp_open),
    .regs_aggr_grp_close   (regs_grp_close),
    .aggr_init_done        (aggr_init_done),
    .rx_aggr_ctl_valid     (rx_aggr_ctl_valid),
    .rx_aggr_ctl           (rx_aggr_ctl),
    .aggr_rx_ctl_ready     (aggr_rx_ctl_ready),
    .track_aggr_ack_valid  (track_aggr_ack_valid),
    .track_aggr_ack        (track_aggr_ack),
    .track_aggr_nack_valid (track_aggr_nack_valid),
    .track_aggr_nack       (track_aggr_nack),
    .aggr_track_nack_ready (aggr_track_nack_ready),
    .track_aggr_highest    (track_aggr_highest),
    .track_aggr_data_valid (track_aggr_data_valid),
    .track_aggr_data_group (track_aggr_data_group),
    .track_aggr_data_last  (track_aggr_data_last),
    .track_aggr_sync_valid (track_aggr_sync_valid),
    .track_aggr_sync_group (track_aggr_sync_group),
    .track_aggr_seg_seq    (track_aggr_seg_seq),
    .rx_aggr_seg_seq       (rx_aggr_seg_seq),
    .track_aggr_epoch      (track_rx_epoch),
    .aggr_tx_ctl_valid     (aggr_tx_ctl_valid),
    .aggr_tx_ctl           (aggr_tx_ctl),
    .tx_aggr_ctl_ready     (tx_aggr_ctl_ready),
    .regs_aggr_req_valid   (regs_aggr_req_valid),
    .regs_aggr_req_write   (regs_aggr_req_write),
    .regs_aggr_req_addr    (regs_aggr_req_addr),
    .regs_aggr_req_wdata   (regs_aggr_req_wdata),
    .aggr_regs_rsp_valid   (aggr_regs_rsp_valid),
    .aggr_regs_rsp_data    (aggr_regs_rsp_data),
    .aggr_regs_reported    (aggr_regs_reported),
    .aggr_regs_stat        (aggr_regs_stat),
    .aggr_regs_irq         (aggr_regs_irq)
  );

  // HOST DMA
  sal_host_dma #(
    .BUILD(BUILD_RECEIVER)
  ) u_host_dma (
    .clk                      (clk),
    .rst_n                    (core_rst_n),
    .regs_dma_grp_cfg         (regs_grp_cfg),
    .regs_dma_grp_open        (regs_grp_open),
    .regs_dma_grp_close       (regs_grp_close),
    .sched_dma_job_valid      (1'b0),
    .sched_dma_job            ('0),
    .dma_sched_job_ready      (dma_unused_job_ready),
    .sched_dma_epoch          ('0),
    .dma_sched_inflight       (dma_unused_inflight),
    .dma_sched_done_valid     (dma_unused_done_valid),
    .dma_sched_done_group     (dma_unused_done_group),
    .dma_unit_error_valid     (dma_track_error_valid),
    .dma_unit_error_group     (dma_track_error_group),
    .dma_repair_busy          (dma_unused_busy),
    .sched_dma_active         ('0),
    .sched_dma_owed           ('0),
    .dma_sched_room           (dma_unused_room),
    .dma_buf_wr_en            (dma_unused_buf_wr_en),
    .dma_buf_wr_addr          (dma_unused_buf_wr_addr),
    .dma_buf_wr_data          (dma_unused_buf_wr_data),
    .dma_buf_entry_list       (dma_unused_entry_list),
    .dma_tx_seg_valid         (dma_unused_seg_valid),
    .dma_tx_seg               (dma_unused_seg),
    .tx_dma_seg_ready         (1'b0),
    .tx_dma_free_valid        (1'b0),
    .tx_dma_free_slot         ('0),
    .repair_dma_release_valid (1'b0),
    .repair_dma_release       ('0),
    .dma_repair_release_ready (dma_unused_release_ready),
    .dma_sched_release_busy   (dma_unused_release_busy),
    .track_dma_place_valid    (track_dma_place_valid),
    .track_dma_place          (track_dma_place),
    .dma_track_place_ready    (dma_track_place_ready),
    .dma_track_done_valid     (dma_track_done_valid),
    .dma_track_done           (dma_track_done),
    .dma_buf_rd_en            (dma_buf_rd_en),
    .dma_buf_rd_addr          (dma_buf_rd_addr),
    .buf_dma_rd_data          (buf_dma_rd_data),
    .dma_rx_free_valid        (dma_rx_free_valid),
    .dma_rx_free_slot         (dma_rx_free_slot),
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

  // FRAME TRANSMITTER
  // A close drops the group's control frames that have not started.
  sal_frame_tx #(
    .BUILD(BUILD_RECEIVER)
  ) u_frame_tx (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .regs_tx_gcfg      (regs_gcfg),
    .regs_tx_grp_cfg   (regs_grp_cfg),
    .unit_tx_ctl_valid (aggr_tx_ctl_valid),
    .unit_tx_ctl       (aggr_tx_ctl),
    .tx_unit_ctl_ready (tx_aggr_ctl_ready),
    .unit_tx_last_ok   ('1),
    .unit_tx_grp_stop  (regs_grp_close),
    .dma_tx_seg_valid  (1'b0),
    .dma_tx_seg        ('0),
    .tx_dma_seg_ready  (tx_unused_seg_ready),
    .tx_buf_rd_en      (tx_unused_buf_rd_en),
    .tx_buf_rd_addr    (tx_unused_buf_rd_addr),
    .buf_tx_rd_data    ('0),
    .tx_dma_free_valid (tx_unused_free_valid),
    .tx_dma_free_slot  (tx_unused_free_slot),
    .tx_mac_tdata      (sal_mac_tdata),
    .tx_mac_tkeep      (sal_mac_tkeep),
    .tx_mac_tvalid     (sal_mac_tvalid),
    .tx_mac_tlast      (sal_mac_tlast),
    .mac_tx_tready     (mac_sal_tready),
    .tx_regs_stat      (tx_regs_stat)
  );

endmodule
