// Assertions bound to every sal_ram_2p.
module sal_ram_2p_checker #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  localparam bit USES_MACRO = WORDS * WIDTH > 4096;

  default clocking @(posedge clk);
  endclocking

  a_known_write :
  assert property (wr_en |-> !$isunknown(wr_addr) && 32'(wr_addr) < WORDS);

  a_known_read :
  assert property (rd_en |-> !$isunknown(rd_addr) && 32'(rd_addr) < WORDS);

  // The macro gives no defined result when both ports meet on one address
  if (USES_MACRO) begin : g_macro
    a_no_collision :
    assert property (!(wr_en && rd_en && wr_addr == rd_addr));
  end

endmodule
