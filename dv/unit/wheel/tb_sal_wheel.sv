// Unit test of sal_wheel against a slot-by-slot model of the armed ranges.
module tb_sal_wheel;

  import sal_pkg::*;

  localparam int unsigned RANGES = GROUPS * WINDOW_BLOCKS;
  localparam int unsigned SEED = 7;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk;
  logic rst_n;
  logic tick_us;
  logic wheel_init_done;
  logic cmd_valid;
  wheel_cmd_t cmd;
  logic cmd_ready;
  logic [WHEEL_W-1:0] slot_now;
  logic exp_valid;
  expiry_t exp;
  logic exp_ready;

  bit monitor_on;
  int unsigned passed;
  int unsigned failed;
  int unsigned tick_period;
  int unsigned exp_ready_percent;

  // MODEL
  // armed[s] holds the ranges armed into slot s, due holds the ranges whose
  // slot the pointer has reached and whose expiry has not been taken.
  logic [RANGES-1:0] armed[WHEEL_SLOTS];
  logic [RANGES-1:0] due;
  int unsigned ticks_owed;
  int unsigned expiries;
  int unsigned target[WHEEL_SLOTS][RANGES];  // advance count at which an arm fires
  int unsigned due_target[RANGES];
  logic [WHEEL_W-1:0] arm_slot[RANGES];
  int unsigned advances;
  logic [WHEEL_W-1:0] model_now;
  int unsigned ticks_seen;
  int unsigned arm_ticks[RANGES];  // ticks seen before the arm's cycle
  int unsigned arm_steps[RANGES];  // 1 + delay
  int unsigned withheld_cycles;

  sal_wheel u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tick_us              (tick_us),
      .wheel_init_done      (wheel_init_done),
      .track_wheel_cmd_valid(cmd_valid),
      .track_wheel_cmd      (cmd),
      .wheel_track_cmd_ready(cmd_ready),
      .wheel_track_slot_now (slot_now),
      .wheel_track_exp_valid(exp_valid),
      .wheel_track_exp      (exp),
      .track_wheel_exp_ready(exp_ready)
  );

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL: %s at %0t", what, $time);
    end
  endfunction

  // CLOCK AND TICKS
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned count;
    tick_us = 1'b0;
    count   = 0;
    forever begin
      @(posedge clk);
      #1;
      count++;
      tick_us = (tick_period != 0) && (count % tick_period == 0);
    end
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed + 1));
    forever begin
      @(posedge clk);
      #1;
      exp_ready = $urandom_range(0, 99) < exp_ready_percent;
    end
  end

  // MONITOR
  // Values sampled at an edge belong to the cycle that ends there, so a step
  // of the pointer is applied before the expiry and the command of that cycle.
  always @(posedge clk) begin
    if (monitor_on && wheel_init_done) begin
      if (slot_now != model_now) begin
        check(slot_now == model_now + 1'b1, "pointer steps one slot");
        check(ticks_owed > 0, "pointer moves only on a tick");
        ticks_owed--;
        advances++;
        model_now = slot_now;
        for (int r = 0; r < RANGES; r++) begin
          if (armed[slot_now][r]) begin
            check(!due[r], $sformatf("range %0d due once", r));
            due[r]        = 1'b1;
            due_target[r] = target[slot_now][r];
          end
        end
        armed[slot_now] = '0;
      end

      if (tick_us) begin
        ticks_owed++;
        ticks_seen++;
      end

      if (exp_valid && exp_ready) begin
        logic [6:0] index;
        index = {exp.group, exp.block};
        check(exp.slot == arm_slot[index], "expiry carries the slot of its arm");
        check(due[index], $sformatf("expiry of range %0d owed in slot %0d", index, exp.slot));
        check(advances >= due_target[index], $sformatf(
              "range %0d fired at slot step %0d, due at %0d", index, advances, due_target[index]));
        // A tick owed to the pointer when the arm is taken counts for it, so
        // one tick of slack
        check(ticks_seen - arm_ticks[index] + 1 >= arm_steps[index], $sformatf(
              "range %0d fired %0d ticks after its arm, delay %0d",
              index,
              ticks_seen - arm_ticks[index],
              arm_steps[index] - 1
              ));
        due[index] = 1'b0;
        expiries++;
      end

      // A due range is shown within a few cycles of its slot read, except
      // while commands hold the search.
      if (exp_valid || (due == '0)) begin
        withheld_cycles = 0;
      end else if (!cmd_valid) begin
        withheld_cycles++;
        check(withheld_cycles < 4, "a due range is shown");
      end

      if (cmd_valid) begin
        logic [6:0] index;
        index = {cmd.group, cmd.block};
        check(cmd_ready, "command taken in the cycle it is raised");
        if (cmd.op == WHEEL_ARM) begin
          // A new arm ends the range's earlier timer, as the tracker arms a
          // range again without a cancel after a group closes.
          check(cmd.slot != slot_now, "no arm into the current slot");
          for (int s = 0; s < WHEEL_SLOTS; s++) begin
            armed[s][index] = 1'b0;
          end
          due[index] = 1'b0;
          armed[cmd.slot][index] = 1'b1;
          arm_ticks[index] = ticks_seen - int'(tick_us);
          arm_steps[index] = int'(WHEEL_W'(cmd.slot - slot_now));
        end else begin
          armed[cmd.slot][index] = 1'b0;
          due[index] = 1'b0;
        end
      end
    end
  end

  // STIMULUS
  task automatic send(input wheel_op_e op, input logic [6:0] index, input int unsigned delay);
    // The slot of an arm is taken from the pointer in the cycle the wheel takes it.
    while (!cmd_ready) begin
      @(posedge clk);
      #2;
    end
    cmd_valid = 1'b1;
    cmd.op    = op;
    cmd.group = index[6:3];
    cmd.block = index[2:0];
    if (op == WHEEL_ARM) begin
      cmd.slot = slot_now + 1'b1 + WHEEL_W'(delay);
      target[cmd.slot][index] = advances + int'(8'(slot_now - model_now)) + delay + 1;
      arm_slot[index] = cmd.slot;
    end else begin
      cmd.slot = arm_slot[index];
    end
    @(posedge clk);
    #2;
    cmd_valid = 1'b0;
  endtask

  // Commands are driven two steps after an edge. A step without a command and
  // without a gap takes no time, because its delay would otherwise creep onto
  // the next clock edge and race the wheel's flops.
  task automatic pause(input int unsigned cycles);
    if (cycles > 0) begin
      repeat (cycles) @(posedge clk);
      #2;
    end
  endtask

  task automatic reset_dut();
    rst_n      = 1'b0;
    monitor_on = 1'b0;
    cmd_valid  = 1'b0;
    cmd        = '0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    for (int s = 0; s < WHEEL_SLOTS; s++) begin
      armed[s] = '0;
    end
    due             = '0;
    ticks_owed      = 0;
    ticks_seen      = 0;
    withheld_cycles = 0;
    advances        = 0;
    model_now       = '0;
    monitor_on      = 1'b1;
    check(!cmd_ready, "no command taken in the first cycle after reset");
    while (!wheel_init_done) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic wait_quiet(input int unsigned cycles);
    int unsigned idle;
    idle = 0;
    while (idle < cycles) begin
      @(posedge clk);
      #2;
      idle = (exp_valid || due != '0) ? 0 : idle + 1;
    end
  endtask

  function automatic int unsigned pending_count();
    int unsigned count;
    count = $countones(due);
    for (int s = 0; s < WHEEL_SLOTS; s++) begin
      count += $countones(armed[s]);
    end
    return count;
  endfunction

  // Ranges armed by the model and not yet fired
  function automatic bit range_armed(input logic [6:0] index);
    if (due[index]) begin
      return 1'b1;
    end
    for (int s = 0; s < WHEEL_SLOTS; s++) begin
      if (armed[s][index]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // TESTS
  task automatic test_timing();
    // FIRST CYCLE AFTER INIT
    reset_dut();
    send(WHEEL_ARM, 7'd5, 0);
    check(slot_now == model_now, "pointer at rest after init");

    // ZERO DELAY: fires at the next slot
    send(WHEEL_ARM, 7'd9, 0);
    wait_quiet(3 * tick_period);
    check(pending_count() == 0, "zero-delay arms fired");

    // ARM, CANCEL AND EXPIRY TIMING
    for (int round = 0; round < 400; round++) begin
      logic [6:0] index;
      index = 7'($urandom_range(0, RANGES - 1));
      if (range_armed(index)) begin
        if ($urandom_range(0, 2) == 0) begin
          send(WHEEL_CANCEL, index, 0);
        end
      end else begin
        send(WHEEL_ARM, index, $urandom_range(0, 254) % (($urandom_range(0, 3) == 0) ? 3 : 255));
      end
      pause($urandom_range(0, 12));
    end
    repeat (300 * tick_period) @(posedge clk);
    wait_quiet(2 * tick_period);
    check(pending_count() == 0, "every armed range fired or was canceled");

    // DRAIN OF 128 RANGES IN ONE SLOT ACROSS TICKS
    tick_period       = 24;
    exp_ready_percent = 50;
    for (int index = 0; index < RANGES; index++) begin
      send(WHEEL_ARM, 7'(index), 3);
    end
    repeat (100 * tick_period) @(posedge clk);
    wait_quiet(2 * tick_period);
    check(pending_count() == 0, "full slot drained");

    // A range has one timer at a time, so the later slot takes other ranges
    for (int index = 0; index < RANGES; index++) begin
      send(WHEEL_ARM, 7'(index), (index % 4 == 0) ? 6 : 3);
    end
    repeat (100 * tick_period) @(posedge clk);
    wait_quiet(2 * tick_period);
    check(pending_count() == 0, "slot drained across ticks and the next slots not skipped");

    // RESET IN MID-TRAFFIC
    exp_ready_percent = 70;
    tick_period       = 6;
    for (int index = 0; index < 40; index++) begin
      send(WHEEL_ARM, 7'(index * 3), 0);
    end
    repeat (3) @(posedge clk);
    #2;
    reset_dut();
    send(WHEEL_ARM, 7'd100, 1);
    send(WHEEL_ARM, 7'd1, 254);
    repeat (300 * tick_period) @(posedge clk);
    wait_quiet(2 * tick_period);
    check(pending_count() == 0, "traffic after a reset in mid-traffic");
    check(expiries > RANGES, "expiries seen");
  endtask

  // Ticks that arrive during a long drain leave the pointer behind, and it then
  // catches up one slot a cycle. Commands keep coming through the drain and the
  // catch-up, most of them zero-delay arms that land in the slot after the pointer,
  // with gap_min to gap_max idle cycles after each.
  task automatic test_lag(input int unsigned gap_min, input int unsigned gap_max);
    localparam int unsigned DRAINED = 96;  // ranges armed into the slow slot
    localparam int unsigned LAG_ROUNDS = 40;
    logic [WHEEL_W-1:0] slow_slot;
    reset_dut();
    for (int round = 0; round < int'(LAG_ROUNDS); round++) begin
      tick_period       = 16 + 8 * (round % 3);
      exp_ready_percent = 35 + 5 * (round % 4);
      // every drained range goes into one slot, a few ticks ahead
      slow_slot         = slot_now + WHEEL_W'(12);
      for (int index = 0; index < int'(DRAINED); index++) begin
        send(WHEEL_ARM, 7'(index), int'(WHEEL_W'(slow_slot - slot_now - 1'b1)));
      end
      for (int step = 0; step < 1500; step++) begin
        logic [6:0] index;
        index = 7'(DRAINED + $urandom_range(0, RANGES - DRAINED - 1));
        if (range_armed(index)) begin
          if ($urandom_range(0, 3) == 0) begin
            send(WHEEL_CANCEL, index, 0);
          end
        end else begin
          send(WHEEL_ARM, index, ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0);
        end
        pause($urandom_range(gap_min, gap_max));
      end
      wait_quiet(4 * tick_period);
      check(pending_count() == 0, $sformatf("round %0d: every range fired after the catch-up", round
            ));
    end
    check(expiries > LAG_ROUNDS * DRAINED, "expiries seen");
  endtask

  // The tracker takes no expiry for longer than a whole turn of the wheel,
  // while arms, cancels and arms over a live timer go on. Ranges fall due
  // through the stall, and every one fires once after it, none before its
  // delay.
  task automatic test_stall();
    localparam int unsigned STALL_TICKS[3] = '{300, 600, 64};
    reset_dut();
    tick_period = 16;
    for (int stall = 0; stall < 3; stall++) begin
      exp_ready_percent = 100;
      for (int index = 0; index < 48; index++) begin
        send(WHEEL_ARM, 7'(index), $urandom_range(0, 254));
        pause($urandom_range(0, 3));
      end
      exp_ready_percent = 0;
      for (int step = 0; step < int'(STALL_TICKS[stall] * tick_period / 24); step++) begin
        logic [6:0] index;
        index = 7'($urandom_range(0, RANGES - 1));
        if (range_armed(index)) begin
          case ($urandom_range(
              0, 2
          ))
            0: send(WHEEL_CANCEL, index, 0);
            1: send(WHEEL_ARM, index, $urandom_range(0, 254));
            default: ;
          endcase
        end else begin
          send(WHEEL_ARM, index, $urandom_range(0, 254) % (($urandom_range(0, 3) == 0) ? 4 : 255));
        end
        pause(22);
      end
      exp_ready_percent = 60;
      repeat (300 * tick_period) @(posedge clk);
      wait_quiet(2 * tick_period);
      check(pending_count() == 0, $sformatf("stall %0d: every range fired or was canceled", stall));
    end
    check(expiries > 100, "expiries seen");
  endtask

  initial begin
    string name;
    int unsigned seed;
    seed = SEED;
    if ($value$plusargs("SEED=%d", seed)) $display("seed %0d from the command line", seed);
    void'($urandom(seed));
    // A falling reset before the first edge clears every checker's enable.
    rst_n = 1'b1;
    #1;
    rst_n             = 1'b0;
    passed            = 0;
    failed            = 0;
    expiries          = 0;
    tick_period       = 20;
    exp_ready_percent = 100;
    rst_n             = 1'b0;
    cmd_valid         = 1'b0;
    cmd               = '0;
    model_now         = '0;
    due               = '0;

    if (!$value$plusargs("TEST=%s", name)) name = "";
    case (name)
      "timing": test_timing();
      "lag": test_lag(1, 2);
      "lag_busy": test_lag(0, 1);
      "stall": test_stall();
      default: begin
        $error("unknown test '%s', run with +TEST=timing, lag, lag_busy or stall", name);
        $fatal(1, "TEST FAILED");
      end
    endcase

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

  // WATCHDOG
  // Declared last, so that the random streams of the processes above stay as they were.
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: still running after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "TEST FAILED");
  end

endmodule
