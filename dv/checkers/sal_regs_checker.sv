// Assertions bound to the register block at its ports.
module sal_regs_checker
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SOURCE
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_regs_psel,
    input logic                  apb_regs_penable,
    input logic                  apb_regs_pwrite,
    input logic [APB_ADDR_W-1:0] apb_regs_paddr,
    input logic [APB_DATA_W-1:0] apb_regs_pwdata,
    input logic [           3:0] apb_regs_pstrb,
    input logic [APB_DATA_W-1:0] regs_apb_prdata,
    input logic                  regs_apb_pready,
    input logic                  regs_apb_pslverr,

    input logic                      unit_regs_init_done,
    input gcfg_t                     regs_unit_gcfg,
    input grp_cfg_t [    GROUPS-1:0] regs_unit_grp_cfg,
    input grp_ctl_t [    GROUPS-1:0] regs_unit_grp_ctl,
    input logic     [    GROUPS-1:0] regs_unit_grp_open,
    input logic     [    GROUPS-1:0] regs_unit_grp_close,
    input logic     [IRQ_CAUSES-1:0] unit_regs_irq,
    input logic                      regs_unit_req_valid,
    input logic                      regs_unit_req_write,
    input logic     [          11:0] regs_unit_req_addr,
    input logic                      unit_regs_rsp_valid,
    input logic                      regs_host_irq,

    input logic                      stats_clear,
    input logic     [     STATS-1:0] stat_pulse_q,
    input logic     [     STATS-1:0] stat_low_full_q,
    input logic     [          31:0] stat_q         [STATS]
);

  localparam logic [APB_ADDR_W-1:0] CHILD_BASE = APB_ADDR_W'('h0C00);
  localparam logic [APB_ADDR_W-1:0] CHILD_END = CHILD_BASE + APB_ADDR_W'(GROUPS * CHILDREN * 4);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic                  checks_on = 1'b0;
  logic                  opened;  // init_done was sampled, so the slave may answer
  logic                  settled;  // a cycle later, when the slave must answer
  logic                  answered;  // the unit answered the current child access
  logic                  access;
  logic                  child_access;
  logic                  done;
  logic                  write_done;
  logic                  cause;
  logic                  outputs_known;
  logic                  read_known;
  logic     [       1:0] write_done_q;  // bit 0 one cycle ago, bit 1 two
  logic     [       1:0] cause_q;
  logic                  host_irq_q;
  logic                  reset_q = 1'b0;  // rst_n was low at the previous edge
  logic                  reset_seen = 1'b0;  // the counters have been reset once
  gcfg_t                 gcfg_q;
  grp_cfg_t [GROUPS-1:0] grp_cfg_q;
  grp_ctl_t [GROUPS-1:0] grp_ctl_q;

  assign access = apb_regs_psel && apb_regs_penable;
  assign child_access = access && BUILD == BUILD_RECEIVER && apb_regs_paddr >= CHILD_BASE
      && apb_regs_paddr < CHILD_END;
  assign done = access && regs_apb_pready;
  assign write_done = done && apb_regs_pwrite;
  assign cause = unit_regs_irq != '0;
  assign outputs_known = !$isunknown(
      {regs_apb_pready, regs_unit_req_valid, regs_host_irq, regs_unit_grp_open, regs_unit_grp_close}
  );
  assign read_known = !$isunknown({regs_apb_prdata, regs_apb_pslverr});

  // Assertions sample these flops instead of the reset, which the flops of
  // the block take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on    <= 1'b0;
      opened       <= 1'b0;
      settled      <= 1'b0;
      answered     <= 1'b0;
      write_done_q <= '0;
      cause_q      <= '0;
      host_irq_q   <= 1'b0;
    end else begin
      checks_on    <= 1'b1;
      write_done_q <= {write_done_q[0], write_done};
      cause_q      <= {cause_q[0], cause};
      host_irq_q   <= regs_host_irq;
      if (unit_regs_init_done) opened <= 1'b1;
      if (opened) settled <= 1'b1;
      if (done) begin
        answered <= 1'b0;
      end else if (child_access && unit_regs_rsp_valid) begin
        answered <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    reset_q   <= !rst_n;
    gcfg_q    <= regs_unit_gcfg;
    grp_cfg_q <= regs_unit_grp_cfg;
    grp_ctl_q <= regs_unit_grp_ctl;
  end

  // RESET AND INITIALISATION
  // From the second edge of a reset only, because a reset that is already low
  // at time zero reaches the flops at the first edge.
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n && reset_q |-> !regs_apb_pready && !regs_unit_req_valid
      && regs_unit_grp_open == '0 && regs_unit_grp_close == '0 && !regs_host_irq);

  a_closed_until_init :
  assert property (@(posedge clk) disable iff (!checks_on) regs_apb_pready |-> opened);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!checks_on) outputs_known);

  a_read_known :
  assert property (@(posedge clk) disable iff (!checks_on) done && !apb_regs_pwrite |-> read_known);

  // APB MASTER
  // The slave decodes a transfer and loads the group pulses before the access
  // completes, so the master must follow its setup phase with the access and
  // hold every control until pready.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!checks_on)
      apb_regs_psel && !apb_regs_penable |=> access
      && $stable({apb_regs_pwrite, apb_regs_paddr, apb_regs_pwdata, apb_regs_pstrb}));

  a_access_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      access && !regs_apb_pready |=> access
      && $stable({apb_regs_pwrite, apb_regs_paddr, apb_regs_pwdata, apb_regs_pstrb}));

  // APB TIMING
  a_flops_answer_at_once :
  assert property (@(posedge clk) disable iff (!checks_on)
      access && settled && !child_access |-> regs_apb_pready);

  // A partial or unaligned child write is refused at once with pslverr
  a_child_waits_for_unit :
  assert property (@(posedge clk) disable iff (!checks_on)
      child_access && regs_apb_pready && (apb_regs_paddr[1:0] == 2'b00) &&
      !(apb_regs_pwrite && apb_regs_pstrb != 4'hf) |->
      answered || unit_regs_rsp_valid);

  // CHILD REQUESTS
  a_request_in_child_access :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_unit_req_valid |-> child_access && opened);

  a_request_index :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_unit_req_valid |-> regs_unit_req_addr == 12'((apb_regs_paddr - CHILD_BASE) >> 2));

  a_request_pulse :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_unit_req_valid |=> !regs_unit_req_valid);

  a_read_request :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_unit_req_valid && !apb_regs_pwrite |-> !regs_unit_req_write);

  // GROUP OPEN AND CLOSE
  a_open_or_close :
  assert property (@(posedge clk) disable iff (!checks_on)
      (regs_unit_grp_open & regs_unit_grp_close) == '0);

  a_events_follow_write :
  assert property (@(posedge clk) disable iff (!checks_on)
      (regs_unit_grp_open | regs_unit_grp_close) != '0 |-> write_done);

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    a_open_enables :
    assert property (@(posedge clk) disable iff (!checks_on)
        regs_unit_grp_open[group] |-> !regs_unit_grp_ctl[group].enable ##1
        regs_unit_grp_ctl[group].enable);

    a_close_disables :
    assert property (@(posedge clk) disable iff (!checks_on)
        regs_unit_grp_close[group] |-> regs_unit_grp_ctl[group].enable ##1
        !regs_unit_grp_ctl[group].enable);

    a_open_pulse :
    assert property (@(posedge clk) disable iff (!checks_on)
        regs_unit_grp_open[group] |=> !regs_unit_grp_open[group]);

    a_close_pulse :
    assert property (@(posedge clk) disable iff (!checks_on)
        regs_unit_grp_close[group] |=> !regs_unit_grp_close[group]);
  end

  // CONFIGURATION
  // Configuration moves only with a register write, so an idle block holds it.
  a_config_after_write :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_unit_gcfg != gcfg_q || regs_unit_grp_cfg != grp_cfg_q || regs_unit_grp_ctl != grp_ctl_q
      |-> write_done || write_done_q[0]);

  // INTERRUPT
  a_irq_rise :
  assert property (@(posedge clk) disable iff (!checks_on)
      regs_host_irq && !host_irq_q |-> cause_q != '0 || write_done_q != '0);

  a_irq_fall :
  assert property (@(posedge clk) disable iff (!checks_on)
      !regs_host_irq && host_irq_q |-> write_done_q != '0);

  // STATISTICS
  // Exact counting, and the flag that carries into the upper half
  for (genvar index = 0; index < STATS; index++) begin : g_stat
    logic [31:0] count;
    logic [31:0] count_next;  // value due after the last edge unless cleared

    assign count = stat_q[index];

    always_ff @(posedge clk) begin
      count_next <= count + 32'(stat_pulse_q[index]);
    end

    a_low_full_flag :
    assert property (@(posedge clk) disable iff (!checks_on || !reset_seen)
        stat_low_full_q[index] == (count[15:0] == 16'hffff));

    a_count_step :
    assert property (@(posedge clk) disable iff (!checks_on || !reset_seen)
        !stats_clear |=> count == count_next);

    a_count_clear :
    assert property (@(posedge clk) disable iff (!checks_on || !reset_seen)
        stats_clear |=> count == '0);
  end

endmodule
