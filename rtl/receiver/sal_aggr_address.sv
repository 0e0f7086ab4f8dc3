// Child address table of the aggregator and the address check of child frames.
module sal_aggr_address
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input  grp_ctl_t [GROUPS-1:0] regs_address_grp_ctl,
    output logic                  address_table_init_done,

    // CHILD FRAMES
    input  logic     rx_address_ctl_valid,
    input  ctl_evt_t rx_address_ctl,
    output logic     address_rx_ctl_ready,

    // SOFTWARE ACCESS
    input  logic                  regs_address_req_valid,
    input  logic                  regs_address_req_write,
    input  logic [           6:0] regs_address_req_index,
    input  logic [APB_DATA_W-1:0] regs_address_req_wdata,
    output logic                  address_regs_rsp_valid,
    output logic [APB_DATA_W-1:0] address_regs_rsp_data,

    // CHECKED FRAME
    output logic     address_table_valid,
    output ctl_evt_t address_table_event,
    output logic     address_table_ok,     // source address and child mask match
    input  logic     table_address_take
);

  localparam int unsigned ADDR_WORDS = GROUPS * CHILDREN;
  localparam int unsigned ADDR_INDEX_W = $clog2(ADDR_WORDS);

  // INIT SWEEP
  logic                  init_active;
  logic [ADDR_INDEX_W:0] init_count_q;

  assign init_active             = !init_count_q[ADDR_INDEX_W];
  assign address_table_init_done = !init_active;

  sal_reg #(
      .WIDTH(ADDR_INDEX_W + 1)
  ) u_init_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (init_active),
      .d    (init_count_q + 1'b1),
      .q    (init_count_q)
  );

  // FRAME STAGES
  // Stage one reads the child's configured address, stage two holds the
  // checked frame until its consumer takes it. A new frame enters when stage
  // one is empty and stage two is empty or taken in the same cycle, so frames
  // can follow every second cycle.
  logic                      frame_accept;
  logic                      s1_valid_q;
  ctl_evt_t                  s1_event_q;
  logic                      s2_valid_q;
  logic                      address_ok_s1;
  logic     [APB_DATA_W-1:0] address_rdata;

  logic                      sw_pending_q;
  logic                      sw_write_q;
  logic     [           6:0] sw_index_q;
  logic     [APB_DATA_W-1:0] sw_wdata_q;
  logic                      sw_grant;
  logic                      sw_read_done_q;

  assign address_rx_ctl_ready = address_table_init_done && !s1_valid_q &&
                                (!s2_valid_q || table_address_take);
  assign frame_accept = rx_address_ctl_valid && address_rx_ctl_ready;
  assign sw_grant = sw_pending_q && address_table_init_done && !frame_accept;

  // CHILD ADDRESS RAM
  logic                    address_req;
  logic                    address_we;
  logic [ADDR_INDEX_W-1:0] address_index;
  logic [  APB_DATA_W-1:0] address_wdata;

  always_comb begin
    address_req   = 1'b0;
    address_we    = 1'b0;
    address_index = {rx_address_ctl.group, rx_address_ctl.child};
    address_wdata = '0;
    if (init_active) begin
      address_req   = 1'b1;
      address_we    = 1'b1;
      address_index = init_count_q[ADDR_INDEX_W-1:0];
    end else if (frame_accept) begin
      address_req = 1'b1;
    end else if (sw_grant) begin
      address_req   = 1'b1;
      address_we    = sw_write_q;
      address_index = sw_index_q;
      address_wdata = sw_wdata_q;
    end
  end

  sal_ram_1p #(
      .WORDS(ADDR_WORDS),
      .WIDTH(APB_DATA_W),
      .MACRO(1'b1)
  ) u_address_ram (
      .clk  (clk),
      .req  (address_req),
      .we   (address_we),
      .addr (address_index),
      .wdata(address_wdata),
      .wmask('1),
      .rdata(address_rdata)
  );

  // SOFTWARE REQUEST
  sal_reg #(
      .WIDTH(1)
  ) u_sw_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (regs_address_req_valid || sw_grant),
      .d    (regs_address_req_valid),
      .q    (sw_pending_q)
  );

  sal_reg_nr #(
      .WIDTH(1 + 7 + APB_DATA_W)
  ) u_sw_request (
      .clk(clk),
      .en (regs_address_req_valid),
      .d  ({regs_address_req_write, regs_address_req_index, regs_address_req_wdata}),
      .q  ({sw_write_q, sw_index_q, sw_wdata_q})
  );

  sal_reg #(
      .WIDTH(1)
  ) u_sw_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sw_grant || sw_read_done_q),
      .d    (sw_grant),
      .q    (sw_read_done_q)
  );

  assign address_regs_rsp_valid = sw_read_done_q;
  assign address_regs_rsp_data  = sw_write_q ? sw_wdata_q : address_rdata;

  // STAGE ONE
  sal_reg #(
      .WIDTH(1)
  ) u_s1_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (frame_accept || s1_valid_q),
      .d    (frame_accept),
      .q    (s1_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(ctl_evt_t))
  ) u_s1_event (
      .clk(clk),
      .en (frame_accept),
      .d  (rx_address_ctl),
      .q  (s1_event_q)
  );

  assign address_ok_s1 = (address_rdata == s1_event_q.src_ip) &&
                         regs_address_grp_ctl[s1_event_q.group].child_mask[s1_event_q.child];

  // STAGE TWO
  sal_reg #(
      .WIDTH(1)
  ) u_s2_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s1_valid_q || table_address_take),
      .d    (s1_valid_q),
      .q    (s2_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(ctl_evt_t) + 1)
  ) u_s2_event (
      .clk(clk),
      .en (s1_valid_q),
      .d  ({s1_event_q, address_ok_s1}),
      .q  ({address_table_event, address_table_ok})
  );

  assign address_table_valid = s2_valid_q;

endmodule
