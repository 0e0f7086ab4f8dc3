// Assertions bound to every sal_ram_1p.
module sal_ram_1p_checker #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input logic              clk,
    input logic              req,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wmask
);

  default clocking @(posedge clk);
  endclocking

  a_known_request :
  assert property (req |-> !$isunknown({we, addr}));

  a_known_mask :
  assert property (req && we |-> !$isunknown(wmask));

  a_address_in_range :
  assert property (req |-> 32'(addr) < WORDS);

endmodule
