// Two-port RAM with one write port, one read port and one-cycle read.
module sal_ram_2p #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // A read and a write of one address in the same cycle return the old word
  // from the model and the flop array. The two-port macro has no collision
  // handling, so the bound checker refuses that case wherever macros are used.

`ifndef SYNTHESIS

  // BEHAVIORAL MODEL
  logic [WIDTH-1:0] memory[WORDS];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      memory[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= memory[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`else

  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = TILES * MACRO_WIDTH;
  localparam int unsigned MACRO_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  if (WORDS * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] word_q[WORDS];

    for (genvar word = 0; word < WORDS; word++) begin : g_word
      logic word_write;

      assign word_write = wr_en && (wr_addr == ADDR_W'(unsigned'(word)));

      sal_reg_nr #(
          .WIDTH(WIDTH)
      ) u_word (
          .clk(clk),
          .en (word_write),
          .d  (wr_data),
          .q  (word_q[word])
      );
    end

    sal_reg_nr #(
        .WIDTH(WIDTH)
    ) u_rd_data (
        .clk(clk),
        .en (rd_en),
        .d  (word_q[rd_addr]),
        .q  (rd_data)
    );

  end else begin : g_macros

    // SRAM MACROS
    if (WORDS > 1024) begin : g_too_deep
      $error("sal_ram_2p: no two-port macro holds %0d words", WORDS);
    end

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [PADDED_WIDTH-1:0] macro_din;
    logic [PADDED_WIDTH-1:0] macro_dout;

    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    assign macro_din     = PADDED_WIDTH'(wr_data);
    assign rd_data       = macro_dout[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_dout_padding;
      assign unused_dout_padding = ^macro_dout[PADDED_WIDTH-1:WIDTH];
    end

    // Port A writes and port B reads. The kit requires DLY tied high. BIST
    // stays disabled.
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic [MACRO_WIDTH-1:0] tile_din;
      logic [MACRO_WIDTH-1:0] tile_dout;
      logic [MACRO_WIDTH-1:0] unused_tile_dout_a;

      assign tile_din = macro_din[tile*MACRO_WIDTH+:MACRO_WIDTH];
      assign macro_dout[tile*MACRO_WIDTH+:MACRO_WIDTH] = tile_dout;

      if (MACRO_DEPTH == 256) begin : g_256
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (macro_wr_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_tile_dout_a),
            .A_BM       ('1),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (macro_rd_addr),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (tile_dout),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else if (MACRO_DEPTH == 512) begin : g_512
        RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (macro_wr_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_tile_dout_a),
            .A_BM       ('1),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (macro_rd_addr),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (tile_dout),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else begin : g_1024
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (wr_en),
            .A_WEN      (wr_en),
            .A_REN      (1'b0),
            .A_ADDR     (macro_wr_addr),
            .A_DIN      (tile_din),
            .A_DLY      (1'b1),
            .A_DOUT     (unused_tile_dout_a),
            .A_BM       ('1),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (rd_en),
            .B_WEN      (1'b0),
            .B_REN      (rd_en),
            .B_ADDR     (macro_rd_addr),
            .B_DIN      ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (tile_dout),
            .B_BM       ('0),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end
    end

  end

`endif

endmodule
