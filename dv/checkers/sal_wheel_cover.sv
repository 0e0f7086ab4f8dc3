// Cover points of the suppression timer wheel.
module sal_wheel_cover
  import sal_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  counted_tick,
    input logic                                  drain_busy,
    input logic       [               WHEEL_W:0] lag,
    input logic                                  starved,
    input logic                                  command,
    input logic                                  command_hit,
    input wheel_cmd_t                            cmd,
    input logic       [             WHEEL_W-1:0] slot_now,
    input logic       [GROUPS*WINDOW_BLOCKS-1:0] drain,
    input logic                                  exp_valid,
    input logic                                  exp_ready,
    input expiry_t                               exp
);

  logic arm;
  logic cancel;
  logic cancel_draining;
  logic cancel_presented;

  assign arm = command && (cmd.op == WHEEL_ARM);
  assign cancel = command && (cmd.op == WHEEL_CANCEL);
  assign cancel_draining = cancel && drain[{cmd.group, cmd.block}];
  assign cancel_presented = cancel && exp_valid && (exp.group == cmd.group) && (exp.block == cmd.block);

  // POINTER
  c_tick_during_drain :
  cover property (@(posedge clk) disable iff (!rst_n) counted_tick && drain_busy);

  c_drain_across_ticks :
  cover property (@(posedge clk) disable iff (!rst_n) counted_tick && (drain != '0) && exp_valid && !exp_ready);

  c_advance_starved :
  cover property (@(posedge clk) disable iff (!rst_n) starved);

  // ARM AND CANCEL
  c_arm_next_slot :
  cover property (@(posedge clk) disable iff (!rst_n) arm && (cmd.slot == slot_now + 1'b1));

  c_arm_shared_slot :
  cover property (@(posedge clk) disable iff (!rst_n) arm && command_hit);

  c_cancel_meets_drain :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_draining);

  c_cancel_meets_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_presented);

  // EXPIRY
  c_expiry_held :
  cover property (@(posedge clk) disable iff (!rst_n) exp_valid && !exp_ready);

endmodule
