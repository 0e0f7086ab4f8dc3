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
    PHASE_CORNERS,
    PHASE_DONE
  } phase_e;

  // Directed steps at the full and empty corners
  typedef enum int unsigned {
    CORNER_FILL,
    CORNER_FULL_BOTH,
    CORNER_DRAIN,
    CORNER_EMPTY_BOTH
  } corner_e;

  localparam int unsigned CORNER_CYCLES = 4;
  localparam int unsigned CORNER_FULL_REFUSED = 0;
  localparam int unsigned CORNER_FULL_PAIRS = 1;
  localparam int unsigned CORNER_EMPTY_PUSHES = 2;
  localparam int unsigned CORNER_EMPTY_PAIRS = 3;

  logic        clk;
  logic        rst_n;
  phase_e      phase;
  bit          measuring;
  int unsigned passed;
  int unsigned failed;
  int unsigned corner_counts[LANES][4];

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
    corner_e                   corner;
    int unsigned               corner_step;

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
      corner = CORNER_DRAIN;
      corner_step = 0;
      corner_counts[lane] = '{default: 0};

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
          check(in_ready == (queue.size() < DEPTH), $sformatf("lane %0d in_ready", lane));
          if (queue.size() == DEPTH) begin
            was_full = 1'b1;
          end
          if (measuring) begin
            stream_cycles++;
            // The first pop at full refuses the push beside it, and the
            // stream then runs one entry below full.
            if (phase == PHASE_FULL_STREAM) begin
              check(count == COUNT_W'(DEPTH - 1), $sformatf("lane %0d streams below full", lane));
            end
          end
          if (phase == PHASE_CORNERS) begin
            case (corner)
              CORNER_FULL_BOTH: begin
                if (corner_step == 0) begin
                  check(queue.size() == DEPTH && in_valid && !in_ready && out_valid && out_ready,
                        $sformatf("lane %0d pops at full and refuses the push", lane));
                  corner_counts[lane][CORNER_FULL_REFUSED]++;
                end else begin
                  check(queue.size() == DEPTH - 1 && in_valid && in_ready && out_valid && out_ready,
                        $sformatf("lane %0d pushes and pops below full", lane));
                  corner_counts[lane][CORNER_FULL_PAIRS]++;
                end
              end
              CORNER_EMPTY_BOTH: begin
                if (corner_step == 0) begin
                  check(queue.size() == 0 && in_valid && in_ready && !out_valid,
                        $sformatf("lane %0d pushes at empty with nothing to pop", lane));
                  corner_counts[lane][CORNER_EMPTY_PUSHES]++;
                end else begin
                  check(queue.size() == 1 && in_valid && in_ready && out_valid && out_ready,
                        $sformatf("lane %0d pushes and pops at one entry", lane));
                  corner_counts[lane][CORNER_EMPTY_PAIRS]++;
                end
              end
              default: ;
            endcase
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
        if (phase == PHASE_CORNERS && rst_n) begin
          corner_step++;
          case (corner)
            CORNER_FILL: begin
              if (queue.size() == DEPTH) begin
                corner = CORNER_FULL_BOTH;
                corner_step = 0;
              end
            end
            CORNER_FULL_BOTH: begin
              if (corner_step == CORNER_CYCLES) begin
                corner = CORNER_DRAIN;
                corner_step = 0;
              end
            end
            CORNER_DRAIN: begin
              if (queue.size() == 0) begin
                corner = CORNER_EMPTY_BOTH;
                corner_step = 0;
              end
            end
            default: begin
              if (corner_step == CORNER_CYCLES) begin
                corner = CORNER_FILL;
                corner_step = 0;
              end
            end
          endcase
        end
        if (!rst_n) begin
          in_valid = 1'b0;
        end else if (phase == PHASE_CORNERS) begin
          if (!in_valid || pushed) begin
            in_data = WIDTH'({$urandom, $urandom});
          end
          in_valid = corner != CORNER_DRAIN;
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
          PHASE_CORNERS: out_ready = corner != CORNER_FILL;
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
    reset_lanes();
    run_phase(PHASE_CORNERS, 1'b0);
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
    for (int lane = 0; lane < LANES; lane++) begin
      check(corner_counts[lane][CORNER_FULL_REFUSED] > 10
            && corner_counts[lane][CORNER_FULL_PAIRS]
            >= (CORNER_CYCLES - 1) * (corner_counts[lane][CORNER_FULL_REFUSED] - 1),
            $sformatf("lane %0d corners at full", lane));
      check(corner_counts[lane][CORNER_EMPTY_PUSHES] > 10
            && corner_counts[lane][CORNER_EMPTY_PAIRS]
            >= (CORNER_CYCLES - 1) * (corner_counts[lane][CORNER_EMPTY_PUSHES] - 1),
            $sformatf("lane %0d corners at empty", lane));
      $display("lane %0d: %0d pops at full, %0d pushes at empty", lane,
               corner_counts[lane][CORNER_FULL_REFUSED], corner_counts[lane][CORNER_EMPTY_PUSHES]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
