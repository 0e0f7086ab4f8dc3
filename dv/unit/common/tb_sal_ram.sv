// Unit test of sal_ram_1p and sal_ram_2p against associative-array models.
module tb_sal_ram;

  localparam int unsigned SEED = 41;
  localparam int unsigned CYCLES = 12000;
  localparam int unsigned LANES_1P = 8;
  localparam int unsigned LANES_2P = 4;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  logic        clk;
  bit          random_done[LANES_1P + LANES_2P];
  int unsigned passed;
  int unsigned failed;

  // Shapes reach the flop array and every macro depth once mapped. The last
  // two lanes are small arrays forced onto macros, as the aggregator's tables.
  function automatic int unsigned words_1p(input int unsigned lane);
    case (lane)
      0: return 16;
      1: return 40;
      2: return 128;
      3: return 300;
      4: return 1000;
      5: return 1500;
      6: return 16;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned width_1p(input int unsigned lane);
    case (lane)
      0: return 8;
      1: return 110;
      2: return 155;
      3: return 20;
      4: return 8;
      5: return 70;
      6: return 192;
      default: return 32;
    endcase
  endfunction

  function automatic bit macro_1p(input int unsigned lane);
    return lane >= 6;
  endfunction

  function automatic int unsigned words_2p(input int unsigned lane);
    case (lane)
      0: return 16;
      1: return 200;
      2: return 500;
      default: return 1024;
    endcase
  endfunction

  function automatic int unsigned width_2p(input int unsigned lane);
    case (lane)
      0: return 8;
      1: return 40;
      2: return 32;
      default: return 128;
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

  function automatic logic [255:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // SINGLE-PORT LANES
  for (genvar lane = 0; lane < LANES_1P; lane++) begin : g_1p
    localparam int unsigned WORDS = words_1p(lane);
    localparam int unsigned WIDTH = width_1p(lane);
    localparam int unsigned ADDR_W = $clog2(WORDS);

    logic              req;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] wmask;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model_data     [int unsigned];
    logic [ WIDTH-1:0] model_known    [int unsigned];
    logic [ WIDTH-1:0] expected_rdata;
    logic [ WIDTH-1:0] expected_known;
    logic [ADDR_W-1:0] hot_address    [8];

    sal_ram_1p #(
        .WORDS(WORDS),
        .WIDTH(WIDTH),
        .MACRO(macro_1p(lane))
    ) u_ram (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .wmask(wmask),
        .rdata(rdata)
    );

    // Model update at the edge, after checking the word held from the last read
    task automatic sample_edge();
      int unsigned key;

      @(posedge clk);
      key = 32'(addr);
      check(((rdata ^ expected_rdata) & expected_known) == '0, $sformatf(
            "1p lane %0d read data", lane));
      if (req && !we) begin
        expected_rdata = model_data.exists(key) ? model_data[key] : '0;
        expected_known = model_known.exists(key) ? model_known[key] : '0;
      end
      if (req && we) begin
        if (!model_data.exists(key)) begin
          model_data[key]  = '0;
          model_known[key] = '0;
        end
        model_data[key]  = (model_data[key] & ~wmask) | (wdata & wmask);
        model_known[key] = model_known[key] | wmask;
      end
    endtask

    task automatic drive_write(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data,
                               input logic [WIDTH-1:0] mask);
      @(negedge clk);
      req   = 1'b1;
      we    = 1'b1;
      addr  = address;
      wdata = data;
      wmask = mask;
      sample_edge();
    endtask

    task automatic drive_read(input logic [ADDR_W-1:0] address);
      @(negedge clk);
      req   = 1'b1;
      we    = 1'b0;
      addr  = address;
      wdata = WIDTH'(random_word());
      wmask = WIDTH'(random_word());
      sample_edge();
    endtask

    task automatic drive_idle();
      @(negedge clk);
      req   = 1'b0;
      we    = chance(50);
      addr  = ADDR_W'($urandom_range(0, WORDS - 1));
      wdata = WIDTH'(random_word());
      wmask = WIDTH'(random_word());
      sample_edge();
    endtask

    initial begin
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      wmask = '0;
      expected_rdata = '0;
      expected_known = '0;
      random_done[lane] = 1'b0;
      for (int slot = 0; slot < 8; slot++) begin
        hot_address[slot] = ADDR_W'($urandom_range(0, WORDS - 1));
      end

      // Every word written and read back, so each macro tile and row is reached
      for (int unsigned word = 0; word < WORDS; word++) begin
        drive_write(ADDR_W'(word), WIDTH'({word, random_word()}), '1);
      end
      for (int unsigned word = 0; word < WORDS; word++) begin
        drive_read(ADDR_W'(word));
      end

      // Read data holds through idle cycles and writes
      drive_read(hot_address[0]);
      repeat (3) drive_idle();
      drive_write(hot_address[0], ~model_data[32'(hot_address[0])], '1);
      repeat (2) drive_idle();
      drive_read(hot_address[0]);
      drive_idle();

      // Random traffic with masked writes on a few hot words
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        logic [ADDR_W-1:0] address;
        logic [ WIDTH-1:0] mask;

        address = chance(70) ? hot_address[$urandom_range(0, 7)] :
            ADDR_W'($urandom_range(0, WORDS - 1));
        case ($urandom_range(
            0, 3
        ))
          0: mask = '1;
          1: mask = WIDTH'(random_word());
          2: mask = WIDTH'(random_word() & random_word());
          default: mask = WIDTH'(1) << $urandom_range(0, WIDTH - 1);
        endcase
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: drive_read(address);
          4, 5, 6, 7: drive_write(address, WIDTH'(random_word()), mask);
          default: drive_idle();
        endcase
      end
      drive_idle();
      drive_idle();
      random_done[lane] = 1'b1;
    end
  end

  // TWO-PORT LANES
  for (genvar lane = 0; lane < LANES_2P; lane++) begin : g_2p
    localparam int unsigned WORDS = words_2p(lane);
    localparam int unsigned WIDTH = width_2p(lane);
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam bit COLLISIONS_ALLOWED = WORDS * WIDTH <= FLOP_LIMIT_BITS;

    logic                     wr_en;
    logic        [ADDR_W-1:0] wr_addr;
    logic        [ WIDTH-1:0] wr_data;
    logic                     rd_en;
    logic        [ADDR_W-1:0] rd_addr;
    logic        [ WIDTH-1:0] rd_data;
    logic        [ WIDTH-1:0] model_data     [int unsigned];
    logic        [ WIDTH-1:0] expected_rdata;
    bit                       expected_known;
    int unsigned              collisions;
    logic        [ADDR_W-1:0] hot_address    [4];

    sal_ram_2p #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // A read in the same cycle as a write of its word returns the old word
    task automatic sample_edge();
      int unsigned write_key;
      int unsigned read_key;

      @(posedge clk);
      write_key = 32'(wr_addr);
      read_key  = 32'(rd_addr);
      if (expected_known) begin
        check(rd_data == expected_rdata, $sformatf("2p lane %0d read data", lane));
      end
      if (rd_en) begin
        expected_known = model_data.exists(read_key);
        expected_rdata = expected_known ? model_data[read_key] : '0;
        if (wr_en && write_key == read_key) collisions++;
      end
      if (wr_en) begin
        model_data[write_key] = wr_data;
      end
    endtask

    task automatic drive(input bit write, input logic [ADDR_W-1:0] write_address, input bit read,
                         input logic [ADDR_W-1:0] read_address);
      @(negedge clk);
      wr_en   = write;
      wr_addr = write_address;
      wr_data = WIDTH'(random_word());
      rd_en   = read;
      rd_addr = read_address;
      sample_edge();
    endtask

    initial begin
      wr_en = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      rd_en = 1'b0;
      rd_addr = '0;
      expected_rdata = '0;
      expected_known = 1'b0;
      collisions = 0;
      random_done[LANES_1P+lane] = 1'b0;
      for (int slot = 0; slot < 4; slot++) begin
        hot_address[slot] = ADDR_W'($urandom_range(0, WORDS - 1));
      end

      // Sweep while reading one word behind the writes
      for (int unsigned word = 0; word <= WORDS; word++) begin
        drive(word < WORDS, ADDR_W'(word), word > 0, ADDR_W'(word - 1));
      end

      // Read data holds while the word is rewritten
      drive(1'b0, '0, 1'b1, hot_address[0]);
      drive(1'b1, hot_address[0], 1'b0, '0);
      drive(1'b0, '0, 1'b0, '0);
      drive(1'b0, '0, 1'b1, hot_address[0]);

      // Random traffic on both ports
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        logic [ADDR_W-1:0] write_address;
        logic [ADDR_W-1:0] read_address;

        write_address = chance(60) ? hot_address[$urandom_range(0, 3)] :
            ADDR_W'($urandom_range(0, WORDS - 1));
        read_address = chance(60) ? hot_address[$urandom_range(0, 3)] :
            ADDR_W'($urandom_range(0, WORDS - 1));
        if (!COLLISIONS_ALLOWED && read_address == write_address) begin
          read_address = ADDR_W'((32'(read_address) + 1) % WORDS);
        end
        drive(chance(60), write_address, chance(60), read_address);
      end
      drive(1'b0, '0, 1'b0, '0);
      drive(1'b0, '0, 1'b0, '0);
      if (COLLISIONS_ALLOWED) begin
        check(collisions > 100, $sformatf("2p lane %0d collisions exercised", lane));
      end
      random_done[LANES_1P+lane] = 1'b1;
    end
  end

  // END OF TEST
  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    #20;
    wait (random_done.and() == 1'b1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
