// Assertions bound to every sal_held.
module sal_held_checker #(
    parameter int unsigned RSP_LATENCY = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        req_valid,
    input logic        req_ready,
    input logic [63:0] req_bitmap,
    input logic        rsp_valid,
    input logic [63:0] rsp_fresh,
    input logic [63:0] rsp_held,
    input logic        valid_s1,
    input logic        valid_s2
);

  // Starts off: a reset that is already low at time zero from a random start
  // reaches the flops only at the first clock edge.
  logic checks_on = 1'b0;
  logic req_accept;

  // Assertions sample this flop instead of the reset, which the flops of the
  // design take asynchronously.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  assign req_accept = req_valid && req_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!checks_on);

  // INIT
  a_no_ready_before_init :
  assert property (!init_done |-> !req_ready);

  a_init_done_stays :
  assert property (init_done |=> init_done);

  // REQUEST RATE
  a_one_request_in_two_cycles :
  assert property (req_accept |=> !req_ready);

  a_port_used_once :
  assert property (!(valid_s1 && valid_s2));

  // RESPONSE
  a_response_latency :
  assert property (req_accept |-> ##RSP_LATENCY rsp_valid);

  a_response_requested :
  assert property (rsp_valid |-> $past(req_accept, RSP_LATENCY));

  a_response_disjoint :
  assert property (rsp_valid |-> (rsp_fresh & rsp_held) == '0);

  a_response_covers_request :
  assert property (rsp_valid |-> (rsp_fresh | rsp_held) == $past(req_bitmap, RSP_LATENCY));

  a_known_control :
  assert property (!$isunknown({init_done, req_ready, rsp_valid}));

endmodule
