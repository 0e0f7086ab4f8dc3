// Cover points of the frame receiver.
module sal_frame_rx_cover
  import sal_pkg::*;
#(
    parameter int unsigned REASONS = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      counted,
    input logic      [  REASONS-1:0] reasons,
    input logic                      up_full,
    input logic                      down_full,
    input logic                      alloc_try,
    input logic                      alloc,
    input buf_size_t                 alloc_size,
    input logic      [BUF_SLOTS-1:0] slot_used
);

  logic [STATS-1:0] drop;

  // Reasons come in counter order from DROP_MAC_STATUS, so they are placed at their counters
  always_comb begin
    drop = '0;
    drop[ST_DROP_MAC_STATUS+:REASONS] = counted ? reasons : '0;
  end

  // DROP REASONS
  c_drop_mac_status :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_MAC_STATUS]);

  c_drop_runt :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_RUNT]);

  c_drop_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_OVERSIZE]);

  c_drop_ethertype :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_ETHERTYPE]);

  c_drop_ip_version :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_IP_VERSION]);

  c_drop_fragment :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_FRAGMENT]);

  c_drop_ip_checksum :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_IP_CHECKSUM]);

  c_drop_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_PROTOCOL]);

  c_drop_length :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_LENGTH]);

  c_drop_udp_port :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_UDP_PORT]);

  c_drop_dst_mac :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_DST_MAC]);

  c_drop_dst_ip :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_DST_IP]);

  c_drop_group :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_GROUP]);

  c_drop_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_OPCODE]);

  c_drop_bad_len :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_BAD_LEN]);

  c_drop_no_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) drop[ST_DROP_NO_BUFFER]);

  // SEVERAL REASONS
  c_drop_two_reasons :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(drop) > 1);

  // QUEUES FULL
  c_up_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) up_full);

  c_down_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) down_full);

  // RECEIVE BUFFER
  c_refused_with_slots_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_try && !alloc && (slot_used != '1));

  c_take_fills_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && ($countones(
      ~slot_used
  ) == int'(alloc_size) + 1));

endmodule
