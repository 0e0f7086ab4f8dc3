// Unit test of sal_skid against a two-entry queue model.
module tb_sal_skid;

  localparam int unsigned SEED = 37;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned PHASE_CYCLES = 2000;

  typedef enum int unsigned {
    PHASE_RANDOM,
    PHASE_STALLS,
    PHASE_STREAM,
    PHASE_DONE
  } phase_e;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_ready;
  logic        [WIDTH-1:0] in_data;
  logic                    out_valid;
  logic                    out_ready;
  logic        [WIDTH-1:0] out_data;

  phase_e                  phase;
  bit                      measuring;
  logic        [WIDTH-1:0] queue         [$];
  bit                      pushed;
  int unsigned             stream_cycles;
  int unsigned             stream_pushes;
  int unsigned             stream_pops;
  int unsigned             passed;
  int unsigned             failed;

  // DUT
  sal_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s at %0t", what, $time);
    end
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // REGISTERED READY
  // Out of reset, in_ready may only move at a rising clock edge (5 modulo 10).
  always @(in_ready) begin
    if (rst_n === 1'b1 && $time > 0) begin
      check(($time % 10) == 5, "in_ready moved between clock edges");
    end
  end

  // SOURCE, SINK AND MODEL
  initial begin
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    queue.delete();
    stream_cycles = 0;
    stream_pushes = 0;
    stream_pops   = 0;

    forever begin
      @(posedge clk);
      pushed = 1'b0;
      if (!rst_n) begin
        queue.delete();
      end else begin
        check(in_ready == (queue.size() < 2), "in_ready");
        check(out_valid == (queue.size() != 0), "out_valid");
        if (measuring) stream_cycles++;
        if (out_valid && out_ready) begin
          check(queue.size() != 0 && out_data == queue[0], "data order");
          void'(queue.pop_front());
          if (measuring) stream_pops++;
        end
        if (in_valid && in_ready) begin
          queue.push_back(in_data);
          pushed = 1'b1;
          if (measuring) stream_pushes++;
        end
      end

      @(negedge clk);
      if (!rst_n) begin
        in_valid = 1'b0;
      end else if (!in_valid || pushed) begin
        case (phase)
          PHASE_STREAM: in_valid = 1'b1;
          PHASE_STALLS: in_valid = chance(85);
          PHASE_DONE: in_valid = 1'b0;
          default: in_valid = chance(50);
        endcase
        in_data = WIDTH'($urandom);
      end
      case (phase)
        PHASE_STREAM, PHASE_DONE: out_ready = 1'b1;
        PHASE_STALLS: out_ready = chance(40);
        default: out_ready = chance(50);
      endcase
    end
  end

  // PHASES AND RESETS
  task automatic run_phase(input phase_e next_phase, input bit with_resets);
    phase = next_phase;
    for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      measuring = next_phase == PHASE_STREAM && cycle >= 10 && cycle < PHASE_CYCLES - 10;
      if (with_resets && chance(1)) begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    phase = PHASE_RANDOM;
    measuring = 1'b0;
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase(PHASE_RANDOM, 1'b1);
    run_phase(PHASE_STALLS, 1'b1);
    run_phase(PHASE_STREAM, 1'b0);
    run_phase(PHASE_RANDOM, 1'b1);
    run_phase(PHASE_DONE, 1'b0);

    check(stream_pushes == stream_cycles && stream_cycles > 1900, "push rate");
    check(stream_pops == stream_cycles, "pop rate");
    check(queue.size() == 0, "drained at the end");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
