// Cover points of the source repair engine.
module sal_repair_cover
  import sal_pkg::*;
#(
    parameter int unsigned OFFSET_W = 11  // release offsets, as in the release block
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  push_valid,
    input logic                                  push_released,
    input logic                                  merge,
    input logic                                  nack_live,
    input bitmap_t                               released_bits,
    input bitmap_t                               live_bits,
    input logic                                  repair_held,
    input logic                                  tail_probe,
    input logic                                  release_eval,
    input logic    [ TX_SLOTS+2:0][OFFSET_W-1:0] release_terms,
    input logic    [ OFFSET_W-1:0]               release_min,
    input logic                                  release_record_valid,
    input logic                                  release_record_ready,
    input logic    [    STATS-1:0]               stat
);

  localparam int unsigned CUMACK_TERM = 0;
  localparam int unsigned SCHED_TERM = TX_SLOTS + 1;
  localparam int unsigned POP_TERM = TX_SLOTS + 2;

  logic [GROUPS-1:0] tail_expire_at_max;
  logic              release_held;
  logic              release_held_by_fetch;

  // The tail timers sit in a generate loop of the tail block, so they are
  // reached by name from the repair engine's scope.
  for (genvar g = 0; g < GROUPS; g++) begin : g_tail
    assign tail_expire_at_max[g] = u_tail.tick_us && u_tail.g_group[g].expire
        && (u_tail.g_group[g].scale_q == u_tail.g_group[g].scale_max);
  end

  assign release_held = release_eval && (release_min < release_terms[CUMACK_TERM]);
  assign release_held_by_fetch = release_held && (release_min != release_terms[SCHED_TERM])
      && (release_min != release_terms[POP_TERM]);

  // CONFIRM QUEUE
  c_confirm_merge :
  cover property (@(posedge clk) disable iff (!rst_n) push_valid && merge);

  c_released_confirm :
  cover property (@(posedge clk) disable iff (!rst_n) push_valid && push_released);

  c_nack_released_and_live :
  cover property (@(posedge clk) disable iff (!rst_n)
    nack_live && (released_bits != '0) && (live_bits != '0));

  c_repair_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n) repair_held);

  // RELEASE
  c_release_held_by_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) release_held_by_fetch);

  c_release_held_by_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_held && (release_min == release_terms[POP_TERM]));

  c_release_record_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) release_record_valid && !release_record_ready);

  // TAIL PROBE
  c_tail_probe :
  cover property (@(posedge clk) disable iff (!rst_n) tail_probe);

  c_tail_backoff_max :
  cover property (@(posedge clk) disable iff (!rst_n) tail_expire_at_max != '0);

  // ERRORS
  c_ack_beyond_next :
  cover property (@(posedge clk) disable iff (!rst_n) stat[ST_ACK_ERROR]);

  c_unaligned_nack :
  cover property (@(posedge clk) disable iff (!rst_n) stat[ST_UNALIGNED]);

endmodule
