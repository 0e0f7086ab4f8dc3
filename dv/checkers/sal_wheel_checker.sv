// Assertions bound to the suppression timer wheel.
module sal_wheel_checker
  import sal_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         wheel_init_done,
    input logic                         track_wheel_cmd_valid,
    input wheel_cmd_t                   track_wheel_cmd,
    input logic                         wheel_track_cmd_ready,
    input logic       [    WHEEL_W-1:0] wheel_track_slot_now,
    input logic                         wheel_track_exp_valid,
    input expiry_t                      wheel_track_exp,
    input logic                         track_wheel_exp_ready,
    input logic       [      WHEEL_W:0] lag,
    input logic                         advance,
    input logic                         read_pending,
    input logic       [WHEEL_SLOTS-1:0] occupied,
    input logic       [GROUPS*WINDOW_BLOCKS-1:0] drain
);

  localparam int unsigned RANGE_W = GROUP_W + BLOCK_IDX_W;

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

  // COMMANDS
  a_no_command_in_init :
  assert property (@(posedge clk) disable iff (!checks_on) !wheel_init_done |-> !wheel_track_cmd_ready);

  // The current slot has been read, or is being read, so an arm there would
  // wait a whole turn.
  a_no_arm_into_drained_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      track_wheel_cmd_valid && wheel_track_cmd_ready && track_wheel_cmd.op == WHEEL_ARM
      |-> track_wheel_cmd.slot != wheel_track_slot_now);

  a_command_known :
  assert property (@(posedge clk) disable iff (!checks_on) track_wheel_cmd_valid |-> !$isunknown(
      track_wheel_cmd
  ));

  // SLOT POINTER
  a_lag_bounded :
  assert property (@(posedge clk) disable iff (!checks_on) lag < (WHEEL_W + 1)'(WHEEL_SLOTS));

  a_pointer_steps_by_one :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |=> wheel_track_slot_now == $past(
      wheel_track_slot_now
  ) + WHEEL_W'($past(
      advance
  )));

  a_current_slot_empty :
  assert property (@(posedge clk) disable iff (!checks_on) advance |=> !occupied[wheel_track_slot_now]);

  // EXPIRIES
  a_exp_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      wheel_track_exp_valid && !track_wheel_exp_ready |=> wheel_track_exp_valid && $stable(
      wheel_track_exp
  ));

  a_exp_after_read :
  assert property (@(posedge clk) disable iff (!checks_on) read_pending |-> !wheel_track_exp_valid);

  a_exp_current_slot :
  assert property (@(posedge clk) disable iff (!checks_on)
      wheel_track_exp_valid |-> wheel_track_exp.slot == wheel_track_slot_now);

  // ARMED TIMERS
  // Every arm taken is kept by range and slot until its expiry is taken. A
  // cancel removes it, unless it names the slot being drained and the range's
  // bit was already read, in which case the expiry still comes. The drain
  // input holds the ranges read and not yet taken, the one waiting at the
  // output included.
  logic                     armed_q      [logic [RANGE_W+WHEEL_W-1:0]];
  logic [RANGE_W-1:0]       cmd_range;
  logic [RANGE_W-1:0]       exp_range;
  logic                     cmd_taken;
  logic                     exp_taken;
  logic                     exp_armed;

  assign cmd_range = {track_wheel_cmd.group, track_wheel_cmd.block};
  assign exp_range = {wheel_track_exp.group, wheel_track_exp.block};
  assign cmd_taken = track_wheel_cmd_valid && wheel_track_cmd_ready;
  assign exp_taken = wheel_track_exp_valid && track_wheel_exp_ready;

  always_comb begin
    exp_armed = armed_q.exists({exp_range, wheel_track_exp.slot});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q.delete();
    end else begin
      if (exp_taken) begin
        armed_q.delete({exp_range, wheel_track_exp.slot});
      end
      if (cmd_taken && (track_wheel_cmd.op == WHEEL_ARM)) begin
        armed_q[{cmd_range, track_wheel_cmd.slot}] = 1'b1;
      end else if (cmd_taken && !((track_wheel_cmd.slot == wheel_track_slot_now)
                                  && (read_pending || drain[cmd_range]))) begin
        armed_q.delete({cmd_range, track_wheel_cmd.slot});
      end
    end
  end

  // The wheel never shows an expiry that was not armed, or that was
  // canceled before its slot was read.
  a_exp_armed :
  assert property (@(posedge clk) disable iff (!checks_on) exp_taken |-> exp_armed);

endmodule
