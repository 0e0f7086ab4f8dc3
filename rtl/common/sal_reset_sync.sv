// Reset synchronizer with asynchronous assertion and two-flop release.
module sal_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [1:0] sync_q;  // [1] drives the output

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // The input is ANDed in so that assertion reaches every flop at once, even
  // when the release flops already hold zero and see no edge of their own.
  assign rst_n_out = sync_q[1] & rst_n_in;

endmodule
