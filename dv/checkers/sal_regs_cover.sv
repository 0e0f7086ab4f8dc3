// Cover points of the register block.
module sal_regs_cover
  import sal_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              apb_access,
    input logic              apb_write,
    input logic              apb_ready,
    input logic              apb_error,
    input logic              stats_clear,
    input logic [ STATS-1:0] stat_pulse,
    input logic [ STATS-1:0] stat_low_full,
    input logic [GROUPS-1:0] grp_open,
    input logic [GROUPS-1:0] grp_close,
    input logic              unit_req_valid,
    input logic              host_irq
);

  // APB MEETS A COUNTER UPDATE
  c_read_meets_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && !apb_write && (stat_pulse != '0));

  c_clear_meets_count :
  cover property (@(posedge clk) disable iff (!rst_n) stats_clear && (stat_pulse != '0));

  c_count_carry :
  cover property (@(posedge clk) disable iff (!rst_n) (stat_pulse & stat_low_full) != '0);

  c_read_meets_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_access && !apb_write && ((stat_pulse & stat_low_full) != '0));

  // ACCESSES
  c_access_wait :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && !apb_ready);

  c_access_refused :
  cover property (@(posedge clk) disable iff (!rst_n) apb_error);

  c_unit_request :
  cover property (@(posedge clk) disable iff (!rst_n) unit_req_valid);

  // GROUP CONTROL
  c_group_open :
  cover property (@(posedge clk) disable iff (!rst_n) grp_open != '0);

  c_group_close :
  cover property (@(posedge clk) disable iff (!rst_n) grp_close != '0);

  c_interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) host_irq);

endmodule
