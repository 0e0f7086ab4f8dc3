// Unit test of sal_fifo at several depths, against a queue model.
module tb_sal_fifo;

  localparam int unsigned SEED = 31;
  localparam int unsigned LANES = 5;
  localparam int unsigned PHASE_CYCLES = 1500;

  typedef enum int unsigned {
    PHASE_RANDOM,
    PHASE_FILL,
    PHASE_DRAIN,
    PHASE_STREAM,
    PHASE_FULL_STREAM,
    PHASE_DONE
  } phase_e;

  logic        clk;
  logic        rst_n;
  phase_e      phase;
  bit          measuring;
  int unsigned passed;
  int unsigned failed;

  function automatic int unsigned lane_depth(input int unsigned lane);
    case (lane)
      0: return 2;
      1: return 3;
      2: return 4;
      3: return 5;
      default: return 8;
    endcase
  endfunction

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

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DEPTH = lane_depth(lane);
    localparam int unsigned WIDTH = 5 + 7 * lane;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic                      in_valid;
    logic                      in_ready;
    logic        [  WIDTH-1:0] in_data;
    logic                      out_valid;
    logic                      out_ready;
    logic        [  WIDTH-1:0] out_data;
    logic        [COUNT_W-1:0] count;
    logic        [  WIDTH-1:0] queue         [$];
    bit                        pushed;
    bit                        was_full;
    int unsigned               stream_cycles;
    int unsigned               stream_pushes;
    int unsigned               stream_pops;

    sal_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    initial begin
      in_valid  = 1'b0;
      in_data   = '0;
      out_ready = 1'b0;
      queue.delete();
      was_full = 1'b0;
      stream_cycles = 0;
      stream_pushes = 0;
      stream_pops = 0;

      forever begin
        // Sample and check against the queue
        @(posedge clk);
        pushed = 1'b0;
        if (!rst_n) begin
          queue.delete();
          was_full = 1'b0;
        end else begin
          check(count == COUNT_W'(queue.size()), $sformatf("lane %0d count", lane));
          check(out_valid == (queue.size() != 0), $sformatf("lane %0d out_valid", lane));
          check(in_ready == (queue.size() < DEPTH || out_ready), $sformatf("lane %0d in_ready", lane
                ));
          if (queue.size() == DEPTH) begin
            was_full = 1'b1;
          end
          if (measuring) begin
            stream_cycles++;
            if (phase == PHASE_FULL_STREAM) begin
              check(count == COUNT_W'(DEPTH), $sformatf("lane %0d stays full", lane));
            end
          end
          if (out_valid && out_ready) begin
            check(queue.size() != 0 && out_data == queue[0], $sformatf("lane %0d data order", lane
                  ));
            void'(queue.pop_front());
            if (measuring) stream_pops++;
          end
          if (in_valid && in_ready) begin
            queue.push_back(in_data);
            pushed = 1'b1;
            if (measuring) stream_pushes++;
          end
        end

        // Drive the next cycle. Valid and data hold until taken.
        @(negedge clk);
        if (!rst_n) begin
          in_valid = 1'b0;
        end else if (!in_valid || pushed) begin
          case (phase)
            PHASE_FILL: in_valid = chance(90);
            PHASE_DRAIN: in_valid = chance(10);
            PHASE_STREAM, PHASE_FULL_STREAM: in_valid = 1'b1;
            PHASE_DONE: in_valid = 1'b0;
            default: in_valid = chance(50);
          endcase
          in_data = WIDTH'({$urandom, $urandom});
        end
        case (phase)
          PHASE_FILL: out_ready = chance(10);
          PHASE_DRAIN: out_ready = chance(90);
          PHASE_STREAM: out_ready = 1'b1;
          PHASE_FULL_STREAM: out_ready = was_full;
          PHASE_DONE: out_ready = 1'b1;
          default: out_ready = chance(50);
        endcase
      end
    end
  end

  // PHASES AND RESETS
  task automatic run_phase(input phase_e next_phase, input bit with_resets);
    phase = next_phase;
    for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      measuring = (next_phase == PHASE_STREAM || next_phase == PHASE_FULL_STREAM)
          && cycle >= 20 && cycle < PHASE_CYCLES - 20;
      if (with_resets && chance(1)) begin
        #2 rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
  endtask

  task automatic reset_lanes();
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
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
    run_phase(PHASE_FILL, 1'b0);
    run_phase(PHASE_DRAIN, 1'b0);
    run_phase(PHASE_RANDOM, 1'b1);

    // Full throughput, from empty and then while full
    reset_lanes();
    run_phase(PHASE_STREAM, 1'b0);
    reset_lanes();
    run_phase(PHASE_FULL_STREAM, 1'b0);
    run_phase(PHASE_DONE, 1'b0);

    check(g_lane[0].stream_pushes == g_lane[0].stream_cycles && g_lane[0].stream_cycles > 2000,
          "depth 2 push rate");
    check(g_lane[0].stream_pops == g_lane[0].stream_cycles, "depth 2 pop rate");
    check(g_lane[1].stream_pushes == g_lane[1].stream_cycles && g_lane[1].stream_cycles > 2000,
          "depth 3 push rate");
    check(g_lane[1].stream_pops == g_lane[1].stream_cycles, "depth 3 pop rate");
    check(g_lane[2].stream_pushes == g_lane[2].stream_cycles && g_lane[2].stream_cycles > 2000,
          "depth 4 push rate");
    check(g_lane[2].stream_pops == g_lane[2].stream_cycles, "depth 4 pop rate");
    check(g_lane[3].stream_pushes == g_lane[3].stream_cycles && g_lane[3].stream_cycles > 2000,
          "depth 5 push rate");
    check(g_lane[3].stream_pops == g_lane[3].stream_cycles, "depth 5 pop rate");
    check(g_lane[4].stream_pushes == g_lane[4].stream_cycles && g_lane[4].stream_cycles > 2000,
          "depth 8 push rate");
    check(g_lane[4].stream_pops == g_lane[4].stream_cycles, "depth 8 pop rate");
    check(g_lane[4].queue.size() == 0, "drained at the end");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
