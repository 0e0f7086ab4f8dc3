// Single-port RAM with bit-masked write and one-cycle read.
module sal_ram_1p #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned WIDTH  = 64,
    parameter  bit          MACRO  = 1'b0,  // macros whatever the size
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              req,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  logic ram_read;
  logic ram_write;

  assign ram_read  = req & ~we;
  assign ram_write = req & we;

  // A forced mapping must fit one macro depth in simulation as well
  if (MACRO && (WORDS > 2048)) begin : g_no_macro
    $error("sal_ram_1p: no one-port macro holds %0d words", WORDS);
  end

`ifndef SYNTHESIS

  // BEHAVIORAL MODEL
  logic [WIDTH-1:0] memory  [WORDS];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (ram_write) begin
      memory[addr] <= (memory[addr] & ~wmask) | (wdata & wmask);
    end
    if (ram_read) begin
      rdata_q <= memory[addr];
    end
  end

  assign rdata = rdata_q;

`else

  // Narrow arrays of up to 256 words take the 256 x 32 macro, all others
  // 64-bit tiles of the shallowest macro that holds them.
  localparam bit NARROW = (WIDTH <= 32) && (WORDS <= 256);
  localparam int unsigned MACRO_WIDTH = NARROW ? 32 : 64;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = TILES * MACRO_WIDTH;
  localparam int unsigned MACRO_DEPTH =
      NARROW ? 256 :
      (WORDS <= 64) ? 64 : (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : (WORDS <= 1024) ? 1024 : 2048;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  if (!MACRO && (WORDS * WIDTH <= FLOP_LIMIT_BITS)) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] word_q[WORDS];

    for (genvar word = 0; word < WORDS; word++) begin : g_word
      logic word_write;

      assign word_write = ram_write && (addr == ADDR_W'(unsigned'(word)));

      sal_reg_nr #(
          .WIDTH(WIDTH)
      ) u_word (
          .clk(clk),
          .en (word_write),
          .d  ((word_q[word] & ~wmask) | (wdata & wmask)),
          .q  (word_q[word])
      );
    end

    sal_reg_nr #(
        .WIDTH(WIDTH)
    ) u_rdata (
        .clk(clk),
        .en (ram_read),
        .d  (word_q[addr]),
        .q  (rdata)
    );

  end else begin : g_macros

    // SRAM MACROS
    if (WORDS > 2048) begin : g_too_deep
      $error("sal_ram_1p: no one-port macro holds %0d words", WORDS);
    end

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PADDED_WIDTH-1:0] macro_din;
    logic [PADDED_WIDTH-1:0] macro_mask;
    logic [PADDED_WIDTH-1:0] macro_dout;

    assign macro_addr = MACRO_ADDR_W'(addr);
    assign macro_din  = PADDED_WIDTH'(wdata);
    assign macro_mask = PADDED_WIDTH'(wmask);
    assign rdata      = macro_dout[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_dout_padding;
      assign unused_dout_padding = ^macro_dout[PADDED_WIDTH-1:WIDTH];
    end

    // The kit requires DLY tied high. BIST stays disabled.
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic [MACRO_WIDTH-1:0] tile_din;
      logic [MACRO_WIDTH-1:0] tile_mask;
      logic [MACRO_WIDTH-1:0] tile_dout;

      assign tile_din = macro_din[tile*MACRO_WIDTH+:MACRO_WIDTH];
      assign tile_mask = macro_mask[tile*MACRO_WIDTH+:MACRO_WIDTH];
      assign macro_dout[tile*MACRO_WIDTH+:MACRO_WIDTH] = tile_dout;

      if (NARROW) begin : g_256x32
        RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (req),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (macro_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_dout),
            .A_BM       (tile_mask),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_DEPTH == 64) begin : g_64
        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (req),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (macro_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_dout),
            .A_BM       (tile_mask),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_DEPTH == 256) begin : g_256
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (req),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (macro_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_dout),
            .A_BM       (tile_mask),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_DEPTH == 512) begin : g_512
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (req),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (macro_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_dout),
            .A_BM       (tile_mask),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_DEPTH == 1024) begin : g_1024
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (req),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (macro_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_dout),
            .A_BM       (tile_mask),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else begin : g_2048
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (req),
            .A_WEN      (ram_write),
            .A_REN      (ram_read),
            .A_ADDR     (macro_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_dout),
            .A_BM       (tile_mask),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end

  end

`endif

endmodule
