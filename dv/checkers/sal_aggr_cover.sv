// Cover points of the ACK and NACK aggregator.
module sal_aggr_cover
  import sal_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [GROUPS-1:0] gate_pending,
    input logic [GROUPS-1:0] gate_expire,
    input logic              child_valid,
    input logic              own_ack_valid,
    input logic              ack_sent,
    input logic              ack_partial,
    input logic              readmit,
    input logic              readmit_partial,
    input logic              readmit_behind,
    input logic              child_drop,
    input logic [ STATS-1:0] stat,
    input logic              nack_out_valid,
    input logic              nack_out_ready,
    input logic              child_ack_waits,
    input logic              child_ack_waits_base,
    input logic              frame_withdrawn,
    input logic              queued_nack_dropped,
    input logic              old_report_dropped
);

  // RESTART GATE
  c_gate_held_child_ack :
  cover property (@(posedge clk) disable iff (!rst_n) (gate_pending != '0) && child_valid);

  c_gate_held_own_ack :
  cover property (@(posedge clk) disable iff (!rst_n) (gate_pending != '0) && own_ack_valid);

  c_gate_expired :
  cover property (@(posedge clk) disable iff (!rst_n) gate_expire != '0);

  // CHILD DROP AND READMISSION
  c_child_drop :
  cover property (@(posedge clk) disable iff (!rst_n) child_drop);

  c_readmit_partial :
  cover property (@(posedge clk) disable iff (!rst_n) readmit && readmit_partial);

  c_readmit_behind_reported :
  cover property (@(posedge clk) disable iff (!rst_n) readmit && readmit_behind);

  c_ack_up_partial :
  cover property (@(posedge clk) disable iff (!rst_n) ack_sent && ack_partial);

  // NACK FILTER
  c_nack_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) stat[ST_NACK_ABSORBED]);

  c_nack_forward_held :
  cover property (@(posedge clk) disable iff (!rst_n) nack_out_valid && !nack_out_ready);

  // CHILD ACK AFTER DATA OR SYNC
  c_child_ack_waits :
  cover property (@(posedge clk) disable iff (!rst_n) child_ack_waits);

  c_child_ack_waits_for_base :
  cover property (@(posedge clk) disable iff (!rst_n) child_ack_waits_base);

  // GROUP CLOSE
  c_close_withdraws_frame :
  cover property (@(posedge clk) disable iff (!rst_n) frame_withdrawn);

  c_close_drops_queued_nack :
  cover property (@(posedge clk) disable iff (!rst_n) queued_nack_dropped);

  // OLD RUN
  c_old_child_report_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) old_report_dropped);

endmodule
