// Unit test of sal_held against a per-PSN model with explicit time stamps.
module tb_sal_held;

  localparam int unsigned SEED = 47;
  localparam int unsigned GROUPS = 16;
  localparam int unsigned ENTRIES = GROUPS * 8;
  localparam int unsigned RSP_LATENCY = 3;

  typedef struct {
    logic [3:0]  group;
    logic [23:0] base;
    logic [63:0] bitmap;
    int unsigned accept_cycle;
    bit          cancel;
  } request_t;

  typedef struct {
    logic [63:0] fresh;
    logic [63:0] held;
    int unsigned due_cycle;
  } response_t;

  // One entry per (group, block). A PSN stamp is the tick count at insertion.
  typedef struct {
    logic [17:0] tag;
    bit          present[64];
    int unsigned stamp[64];
    int unsigned stamp_epoch[64];
    int unsigned last_epoch;
  } entry_t;

  logic               clk;
  logic               rst_n;
  logic               tick_us;
  logic        [ 7:0] cfg_holdoff_us;
  logic        [15:0] group_clear;
  logic               init_done;
  logic               req_valid;
  logic               req_ready;
  logic        [ 3:0] req_group;
  logic        [23:0] req_base;
  logic        [63:0] req_bitmap;
  logic               rsp_valid;
  logic        [63:0] rsp_fresh;
  logic        [63:0] rsp_held;

  int unsigned        passed;
  int unsigned        failed;
  int unsigned        cycle;  // edges since the last reset release
  int unsigned        ticks_total;  // ticks sampled since the last reset release
  // Epoch model: the epoch advances every holdoff ticks and stops two epochs
  // after the last write, when nothing can still be held.
  int unsigned        model_epoch;
  int unsigned        model_count;
  int unsigned        model_quiet;
  int unsigned        init_done_cycle;
  int unsigned        first_accept_cycle;
  int unsigned        responses_seen;
  logic        [63:0] last_fresh;
  logic        [63:0] last_held;
  request_t           pending                                                    [$];
  response_t          expected                                                   [$];
  entry_t             entries                                                    [int unsigned];

  // DUT
  sal_held #(
      .GROUPS(GROUPS)
  ) u_held (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick_us       (tick_us),
      .cfg_holdoff_us(cfg_holdoff_us),
      .group_clear   (group_clear),
      .init_done     (init_done),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_group     (req_group),
      .req_base      (req_base),
      .req_bitmap    (req_bitmap),
      .rsp_valid     (rsp_valid),
      .rsp_fresh     (rsp_fresh),
      .rsp_held      (rsp_held)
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

  function automatic int unsigned holdoff_ticks();
    return (cfg_holdoff_us == 8'd0) ? 1 : 32'(cfg_holdoff_us);
  endfunction

  // MODEL
  // A PSN is held while the epoch of now is at most one past the epoch of its
  // stamp, however many epochs lie between. Independently of epochs, a PSN
  // younger than one holdoff must be held and one of two holdoffs or older
  // must not be. A request whose group is cleared before its write stage ends
  // stores nothing.
  function automatic response_t evaluate(input request_t request, input int unsigned now_ticks,
                                         input bit store);
    response_t          response;
    int unsigned        key;
    int unsigned        holdoff;
    int unsigned        now_epoch;
    logic        [17:0] tag;
    entry_t             entry;

    holdoff = holdoff_ticks();
    now_epoch = model_epoch;
    key = 32'({request.group, request.base[8:6]});
    tag = request.base[23:6];
    response.fresh = '0;
    response.held = '0;
    response.due_cycle = request.accept_cycle + RSP_LATENCY;

    if (entries.exists(key) && entries[key].tag == tag) begin
      entry = entries[key];
    end else begin
      entry.tag = tag;
      for (int psn = 0; psn < 64; psn++) begin
        entry.present[psn] = 1'b0;
        entry.stamp[psn] = 0;
        entry.stamp_epoch[psn] = 0;
      end
    end

    for (int psn = 0; psn < 64; psn++) begin
      if (request.bitmap[psn]) begin
        bit          held;
        int unsigned age;

        held = 1'b0;
        if (entry.present[psn]) begin
          age  = now_ticks - entry.stamp[psn];
          held = now_epoch - entry.stamp_epoch[psn] <= 1;
          if (age < holdoff) check(held, "model releases a PSN younger than one holdoff");
          if (age >= 2 * holdoff) check(!held, "model holds a PSN of two holdoffs");
        end
        if (held) begin
          response.held[psn] = 1'b1;
        end else begin
          response.fresh[psn] = 1'b1;
          entry.present[psn]  = 1'b1;
          entry.stamp[psn]    = now_ticks;
          entry.stamp_epoch[psn] = now_epoch;
        end
      end
    end
    entry.last_epoch = now_epoch;
    if (store) entries[key] = entry;
    return response;
  endfunction

  // MONITOR
  // At the edge that ends cycle n, a request taken at n - 2 is in its write
  // stage, whose epoch counts the ticks sampled up to cycle n - 1.
  bit write_now;
  bit advance_now;

  initial begin
    cycle = 0;
    ticks_total = 0;
    model_epoch = 0;
    model_count = 0;
    model_quiet = 2;
    init_done_cycle = 0;
    first_accept_cycle = 0;
    responses_seen = 0;
    last_fresh = '0;
    last_held = '0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cycle = 0;
        ticks_total = 0;
        model_epoch = 0;
        model_count = 0;
        model_quiet = 2;
        init_done_cycle = 0;
        first_accept_cycle = 0;
        pending.delete();
        expected.delete();
        entries.delete();
      end else begin
        cycle++;

        // Response
        if (rsp_valid) begin
          check(expected.size() != 0 && expected[0].due_cycle == cycle, "response timing");
          if (expected.size() != 0) begin
            check(rsp_fresh == expected[0].fresh, $sformatf(
                  "fresh %h, expected %h", rsp_fresh, expected[0].fresh));
            check(rsp_held == expected[0].held, $sformatf(
                  "held %h, expected %h", rsp_held, expected[0].held));
            void'(expected.pop_front());
          end
          last_fresh = rsp_fresh;
          last_held  = rsp_held;
          responses_seen++;
        end else begin
          check(expected.size() == 0 || expected[0].due_cycle != cycle, "missing response");
        end

        // Write stage of the request taken two cycles ago
        write_now = pending.size() != 0 && pending[0].accept_cycle + 2 == cycle;
        if (write_now) begin
          expected.push_back(
              evaluate(pending[0], ticks_total, !pending[0].cancel && !group_clear[pending[0].group]
              ));
          void'(pending.pop_front());
        end

        // Group clear, seen by the request in its read stage
        for (int group = 0; group < GROUPS; group++) begin
          if (group_clear[4'(group)]) begin
            for (int block = 0; block < 8; block++) begin
              entries.delete(32'(group * 8 + block));
            end
            foreach (pending[index]) begin
              if ((pending[index].group == 4'(group)) && (pending[index].accept_cycle + 1 == cycle))
                pending[index].cancel = 1'b1;
            end
          end
        end

        if (tick_us) ticks_total++;
        advance_now = tick_us && (model_quiet != 2 || write_now) && model_count + 1 >= holdoff_ticks();
        if (tick_us && (model_quiet != 2 || write_now))
          model_count = advance_now ? 0 : model_count + 1;
        if (advance_now) model_epoch++;
        if (write_now) model_quiet = 0;
        else if (advance_now) model_quiet++;

        // Init sweep and request handshake
        if (init_done && init_done_cycle == 0) init_done_cycle = cycle;
        if (!init_done) check(!req_ready, "ready before init done");
        if (req_valid && req_ready) begin
          pending.push_back('{req_group, req_base, req_bitmap, cycle, 1'b0});
          if (first_accept_cycle == 0) first_accept_cycle = cycle;
        end
      end
    end
  end

  // DRIVERS
  task automatic apply_reset(input logic [7:0] holdoff);
    @(negedge clk);
    #2 rst_n = 1'b0;
    req_valid = 1'b0;
    tick_us   = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    cfg_holdoff_us = holdoff;
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(negedge clk);
  endtask

  // Drives one request and returns at the negedge after it is taken
  task automatic send(input logic [3:0] group, input logic [23:0] base, input logic [63:0] bitmap);
    req_valid  = 1'b1;
    req_group  = group;
    req_base   = base;
    req_bitmap = bitmap;
    do begin
      @(posedge clk);
    end while (!(req_ready && rst_n));
    @(negedge clk);
    req_valid  = 1'b0;
    req_group  = 4'($urandom);
    req_base   = 24'($urandom);
    req_bitmap = {$urandom, $urandom};
  endtask

  // Sends and waits for its response
  task automatic query(input logic [3:0] group, input logic [23:0] base, input logic [63:0] bitmap,
                       output logic [63:0] fresh, output logic [63:0] held);
    int unsigned seen;

    seen = responses_seen;
    send(group, base, bitmap);
    while (responses_seen == seen) @(negedge clk);
    fresh = last_fresh;
    held  = last_held;
  endtask

  task automatic pulse_clear(input logic [3:0] group);
    @(negedge clk);
    group_clear[4'(group)] = 1'b1;
    @(negedge clk);
    group_clear = '0;
  endtask

  task automatic pulse_tick();
    @(negedge clk);
    tick_us = 1'b1;
    @(negedge clk);
    tick_us = 1'b0;
  endtask

  task automatic settle();
    repeat (RSP_LATENCY + 2) @(negedge clk);
    check(expected.size() == 0 && pending.size() == 0, "responses outstanding");
  endtask

  function automatic logic [23:0] block_base(input logic [17:0] tag);
    return {tag, 6'd0};
  endfunction

  // DIRECTED CASES
  // Inserts one PSN at a chosen tick phase, then asks for it once a tick
  // until it comes back fresh, and returns the ticks it was held.
  task automatic held_duration(input int unsigned ticks_before, output int unsigned held_ticks);
    logic [63:0] fresh;
    logic [63:0] held;
    int unsigned inserted;

    // A write to another entry starts the epoch counter, which stands still
    // while nothing is held
    query(4'd6, block_base(18'h00101), 64'h1, fresh, held);
    repeat (ticks_before) pulse_tick();
    inserted = ticks_total;
    query(4'd5, block_base(18'h00101), 64'h20, fresh, held);
    check(fresh == 64'h20, "first insertion is fresh");
    held_ticks = 0;
    do begin
      pulse_tick();
      query(4'd5, block_base(18'h00101), 64'h20, fresh, held);
    end while (held == 64'h20 && ticks_total - inserted < 1000);
    held_ticks = ticks_total - inserted;
  endtask

  task automatic directed_cases();
    logic [63:0] fresh;
    logic [63:0] held;
    int unsigned held_ticks;
    int unsigned long_gaps[3] = '{255, 256, 512};

    // Ready stays low through the sweep of every entry, and a request
    // waiting at reset release is taken in the first cycle after it
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    cfg_holdoff_us = 8'd5;
    req_valid = 1'b1;
    req_group = 4'd1;
    req_base = block_base(18'h00040);
    req_bitmap = 64'hf;
    rst_n = 1'b1;
    do @(posedge clk); while (!(req_ready && req_valid));
    @(negedge clk);
    req_valid = 1'b0;
    check(init_done_cycle == ENTRIES + 1, $sformatf("init done at cycle %0d", init_done_cycle));
    check(first_accept_cycle == ENTRIES + 1, "request taken in the first cycle after init");
    settle();

    // Just before an epoch rollover the PSN is held for one holdoff and one tick
    apply_reset(8'd5);
    wait_init();
    held_duration(4, held_ticks);
    check(held_ticks == 6, $sformatf("held %0d ticks, inserted before rollover", held_ticks));

    // Just after a rollover it is held for two holdoffs
    apply_reset(8'd5);
    wait_init();
    held_duration(5, held_ticks);
    check(held_ticks == 10, $sformatf("held %0d ticks, inserted after rollover", held_ticks));

    // A holdoff of 0 acts as 1
    apply_reset(8'd0);
    wait_init();
    held_duration(3, held_ticks);
    check(held_ticks == 2, $sformatf("held %0d ticks at holdoff 0", held_ticks));

    // Back-to-back requests to one entry see each other
    apply_reset(8'd3);
    wait_init();
    send(4'd2, block_base(18'h0000a), 64'h0000_0000_0000_00ff);
    send(4'd2, block_base(18'h0000a), 64'h0000_0000_0000_0ff0);
    send(4'd2, block_base(18'h0000a), 64'h0000_0000_0000_ffff);
    settle();
    query(4'd2, block_base(18'h0000a), 64'hffff, fresh, held);
    check(held == 64'hffff && fresh == '0, "back-to-back inserts all held");

    // A tag change reads as empty, and the old tag is gone afterwards
    query(4'd2, block_base(18'h0020a), 64'h00ff, fresh, held);
    check(fresh == 64'h00ff && held == '0, "new tag starts empty");
    query(4'd2, block_base(18'h0000a), 64'h00ff, fresh, held);
    check(fresh == 64'h00ff && held == '0, "old tag forgotten after a tag change");

    // Other groups and blocks are separate entries
    query(4'd3, block_base(18'h0000a), 64'h00ff, fresh, held);
    check(fresh == 64'h00ff, "other group is separate");
    query(4'd2, block_base(18'h0000b), 64'h00ff, fresh, held);
    check(fresh == 64'h00ff, "other block is separate");

    // The previous epoch is still held, older ones are not
    repeat (3) pulse_tick();
    query(4'd2, block_base(18'h0000a), 64'h01ff, fresh, held);
    check(held == 64'h00ff && fresh == 64'h0100, "previous epoch held");
    repeat (6) pulse_tick();
    query(4'd2, block_base(18'h0000a), 64'h01ff, fresh, held);
    check(fresh == 64'h01ff, "two epochs old released");
    settle();

    // An entry left untouched for 256 or 512 epochs while another entry keeps
    // the epochs running is released like any other old entry
    foreach (long_gaps[gap]) begin
      int unsigned start_epoch;
      apply_reset(8'd1);
      wait_init();
      query(4'd4, block_base(18'h00333), 64'h0ff0, fresh, held);
      check(fresh == 64'h0ff0, "first insertion is fresh");
      start_epoch = model_epoch;
      while (model_epoch - start_epoch < long_gaps[gap]) begin
        pulse_tick();
        send(4'd9, block_base(18'h00021), 64'h1);
      end
      settle();
      check(model_epoch - start_epoch == long_gaps[gap], $sformatf(
            "%0d epochs passed, expected %0d", model_epoch - start_epoch, long_gaps[gap]));
      query(4'd4, block_base(18'h00333), 64'h0ff0, fresh, held);
      check(fresh == 64'h0ff0 && held == '0, $sformatf(
            "entry untouched for %0d epochs still held %h", long_gaps[gap], held));
      settle();
    end

    // A cleared group forgets its entries, other groups keep theirs
    apply_reset(8'd20);
    wait_init();
    send(4'd7, block_base(18'h00044), 64'h00ff);
    send(4'd8, block_base(18'h00044), 64'h00ff);
    settle();
    pulse_clear(4'd7);
    query(4'd7, block_base(18'h00044), 64'h00ff, fresh, held);
    check(fresh == 64'h00ff && held == '0, "cleared group still held");
    query(4'd8, block_base(18'h00044), 64'h00ff, fresh, held);
    check(held == 64'h00ff && fresh == '0, "other group lost its entry on a clear");

    // A clear in the read or write stage of a request keeps it from storing
    for (int stage = 1; stage <= 2; stage++) begin
      send(4'd7, block_base(18'h00055), 64'hff00);
      repeat (stage - 1) @(negedge clk);
      group_clear[7] = 1'b1;
      @(negedge clk);
      group_clear = '0;
      settle();
      query(4'd7, block_base(18'h00055), 64'hff00, fresh, held);
      check(fresh == 64'hff00 && held == '0, $sformatf(
            "request stored in spite of a clear in stage %0d", stage));
      pulse_clear(4'd7);
      settle();
    end
  endtask

  // IDLE
  // Without requests or ticks no flop is enabled and the RAM is never used.
  task automatic idle_activity();

    apply_reset(8'd24);
    wait_init();
    @(negedge clk);
    sal_activity_pkg::reset_counts();
    repeat (500) @(negedge clk);
    check(sal_activity_pkg::read_enable_bits() == 0, "no flop enabled when idle");
    check(sal_activity_pkg::read_ram_accesses() == 0, "no RAM access when idle");

    // With nothing held the epoch counter stands still on ticks too
    sal_activity_pkg::reset_counts();
    repeat (60) begin
      repeat (95) @(negedge clk);
      pulse_tick();
    end
    @(negedge clk);
    check(sal_activity_pkg::read_enable_bits() == 0, $sformatf(
          "idle enable bits %0d on ticks", sal_activity_pkg::read_enable_bits()));
    check(sal_activity_pkg::read_ram_accesses() == 0, "no RAM access on ticks");
  endtask

  // RANDOM TRAFFIC
  // Few keys and tags, so entries are revisited often and tags collide.
  task automatic random_traffic(input logic [7:0] holdoff, input int unsigned cycles,
                                input int unsigned tick_gap_max, input bit with_resets);
    logic [17:0] tags[3];
    int unsigned tick_countdown;

    tags[0] = 18'($urandom);
    tags[1] = tags[0] ^ 18'h00008;  // same block index, other tag
    tags[2] = 18'($urandom);
    apply_reset(holdoff);
    tick_countdown = 1;
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      rst_n   = 1'b1;

      // Ticks
      tick_us = 1'b0;
      tick_countdown--;
      if (tick_countdown == 0) begin
        tick_us = 1'b1;
        tick_countdown = $urandom_range(1, tick_gap_max);
      end

      // Requests hold until taken
      if (!req_valid || (req_ready && rst_n)) begin
        req_valid = chance(70);
        req_group = chance(50) ? 4'd0 : 4'd15;
        req_base  = {tags[$urandom_range(0, 2)] ^ 18'($urandom_range(0, 3)), 6'd0};
        case ($urandom_range(
            0, 3
        ))
          0: req_bitmap = {$urandom, $urandom};
          1: req_bitmap = 64'(1) << $urandom_range(0, 63);
          2: req_bitmap = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
          default: req_bitmap = '1;
        endcase
      end

      // Group clears now and then
      group_clear = '0;
      if ($urandom_range(0, 299) == 0) group_clear[chance(50)?0 : 15] = 1'b1;

      // Reset under traffic
      if (with_resets && $urandom_range(0, 2999) == 0) begin
        #2 rst_n = 1'b0;
        req_valid = 1'b0;
        tick_us   = 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    @(negedge clk);
    req_valid = 1'b0;
    tick_us = 1'b0;
    group_clear = '0;
    settle();
  endtask

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    rst_n = 1'b1;
    tick_us = 1'b0;
    cfg_holdoff_us = 8'd24;
    group_clear = '0;
    req_valid = 1'b0;
    req_group = '0;
    req_base = '0;
    req_bitmap = '0;
    #2 rst_n = 1'b0;

    directed_cases();
    idle_activity();
    random_traffic(8'd1, 20000, 8, 1'b1);
    random_traffic(8'd2, 20000, 12, 1'b1);
    random_traffic(8'd5, 15000, 6, 1'b0);
    random_traffic(8'd0, 10000, 4, 1'b0);
    random_traffic(8'd24, 20000, 3, 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
