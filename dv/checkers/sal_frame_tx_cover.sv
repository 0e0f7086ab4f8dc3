// Cover points of the frame transmitter.
module sal_frame_tx_cover
  import sal_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              alive,
    input logic              seg_valid,
    input logic              ctl_valid,
    input logic              pace_ok,
    input logic              gen_active,
    input logic              prep_drop,
    input logic [GROUPS-1:0] last_ok,
    input logic [GROUPS-1:0] group_stop,
    input logic              mac_valid,
    input logic              mac_ready
);

  // PACER
  c_pacer_holds_data :
  cover property (@(posedge clk) disable iff (!rst_n) alive && seg_valid && !pace_ok && !gen_active);

  // CONTROL AND DATA
  c_control_beside_data :
  cover property (@(posedge clk) disable iff (!rst_n) alive && seg_valid && ctl_valid);

  c_last_spacing_held :
  cover property (@(posedge clk) disable iff (!rst_n) seg_valid && (last_ok != '1));

  c_stopped_segment_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) prep_drop);

  c_group_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) group_stop != '0);

  // MAC
  c_mac_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) mac_valid && !mac_ready);

endmodule
