// Single-port RAM of the proofs, holding only the rows of groups 0 and 1.
module sal_ram_1p #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned WIDTH  = 64,
    parameter  bit          MACRO  = 1'b0,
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

  // Every RAM of the proved units is addressed by the group in its upper
  // bits, so groups 0 and 1 use the lowest eighth of the words
  localparam int unsigned KEPT = (WORDS >= 16) ? WORDS / 8 : WORDS;

  logic [WIDTH-1:0] memory       [KEPT];
  logic [WIDTH-1:0] rdata_q;
  logic             kept;
  logic             unused_macro;

  assign kept         = 32'(addr) < KEPT;
  assign unused_macro = MACRO;

  always_ff @(posedge clk) begin
    if (req && we && kept) begin
      memory[addr] <= (memory[addr] & ~wmask) | (wdata & wmask);
    end
    if (req && !we) begin
      rdata_q <= kept ? memory[addr] : '0;
    end
  end

  assign rdata = rdata_q;

  // The init sweep writes every word, and the simulation that runs it
  // ignores this check. From the proof's start state on, a word outside the
  // kept rows must never be touched.
  always_comb begin
    assert (!req || kept);
  end

endmodule
