// Assertions bound to the suppression timer wheel.
module sal_wheel_checker
  import sal_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  wheel_init_done,
    input logic                                  track_wheel_cmd_valid,
    input wheel_cmd_t                            track_wheel_cmd,
    input logic                                  wheel_track_cmd_ready,
    input logic       [             WHEEL_W-1:0] wheel_track_slot_now,
    input logic                                  wheel_track_exp_valid,
    input expiry_t                               wheel_track_exp,
    input logic                                  track_wheel_exp_ready,
    input logic       [               WHEEL_W:0] lag,
    input logic                                  advance,
    input logic                                  read_pending,
    input logic       [         WHEEL_SLOTS-1:0] occupied,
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
  // The pointer waits only for a slot read and for a command, never for the
  // tracker, so an owed tick is worked off within two cycles and the pointer
  // stays well inside one turn of the ticks however long expiries wait.
  a_lag_bounded :
  assert property (@(posedge clk) disable iff (!checks_on) lag < (WHEEL_W + 1)'(WHEEL_SLOTS));

  a_lag_worked_off :
  assert property (@(posedge clk) disable iff (!checks_on) lag != '0 |-> ##[0:2] advance);

  a_pointer_steps_by_one :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |=> wheel_track_slot_now == $past(
      wheel_track_slot_now
  ) + WHEEL_W'($past(
      advance
  )));

  a_current_slot_empty :
  assert property (@(posedge clk) disable iff (!checks_on) advance |=> !occupied[wheel_track_slot_now]);

  // EXPIRIES
  // An expiry on offer stays until it is taken or a command names its range.
  // An arm or a cancel ends the range's earlier timer and withdraws it.
  logic cmd_names_shown;

  assign cmd_names_shown = track_wheel_cmd_valid && wheel_track_cmd_ready
      && (track_wheel_cmd.group == wheel_track_exp.group)
      && (track_wheel_cmd.block == wheel_track_exp.block);

  a_exp_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      wheel_track_exp_valid && !track_wheel_exp_ready && !cmd_names_shown |=> wheel_track_exp_valid
      && $stable(
      wheel_track_exp
  ));

  a_exp_withdrawn :
  assert property (@(posedge clk) disable iff (!checks_on)
      wheel_track_exp_valid && !track_wheel_exp_ready && cmd_names_shown |=> !wheel_track_exp_valid);

  // ARMED TIMERS
  // Every arm taken is kept by range and slot until its expiry is taken, it
  // is canceled or the range is armed again. An expiry taken in the cycle of
  // such a command still counts.
  logic               armed_q   [logic [RANGE_W+WHEEL_W-1:0]];
  logic [RANGE_W-1:0] cmd_range;
  logic [RANGE_W-1:0] exp_range;
  logic               cmd_taken;
  logic               exp_taken;
  logic               exp_armed;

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
        foreach (armed_q[key]) begin
          if (key[RANGE_W+WHEEL_W-1-:RANGE_W] == cmd_range) begin
            armed_q.delete(key);
          end
        end
        armed_q[{cmd_range, track_wheel_cmd.slot}] = 1'b1;
      end else if (cmd_taken) begin
        armed_q.delete({cmd_range, track_wheel_cmd.slot});
      end
    end
  end

  // STEPS OWED PER RANGE
  // An arm into slot s owes the pointer steps up to s, and its expiry may be
  // shown only once they are made.
  logic [GROUPS*WINDOW_BLOCKS-1:0][WHEEL_W-1:0] steps_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_owed_q <= '0;
    end else begin
      for (int range = 0; range < GROUPS * WINDOW_BLOCKS; range++) begin
        if (cmd_taken && (track_wheel_cmd.op == WHEEL_ARM) && (cmd_range == RANGE_W'(range))) begin
          steps_owed_q[range] <= track_wheel_cmd.slot - wheel_track_slot_now;
        end else if (advance && (steps_owed_q[range] != '0)) begin
          steps_owed_q[range] <= steps_owed_q[range] - 1'b1;
        end
      end
    end
  end

  a_exp_not_early :
  assert property (@(posedge clk) disable iff (!checks_on)
      wheel_track_exp_valid |-> steps_owed_q[exp_range] == '0);

  // The wheel never shows an expiry that was not armed, or whose timer was
  // canceled or armed again.
  a_exp_armed :
  assert property (@(posedge clk) disable iff (!checks_on) exp_taken |-> exp_armed);

endmodule
