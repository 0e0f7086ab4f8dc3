// Header checks of one received frame, two cycles after its fourth beat.
module sal_frame_rx_check
  import sal_pkg::*;
#(
    parameter  int unsigned BUILD   = BUILD_RECEIVER,
    localparam int unsigned REASONS = 12
) (
    input logic clk,
    input logic rst_n,
    input gcfg_t regs_check_gcfg,
    input grp_cfg_t [GROUPS-1:0] regs_check_grp_cfg,
    input grp_ctl_t [GROUPS-1:0] regs_check_grp_ctl,
    input epoch_t [GROUPS-1:0] rx_check_epoch,
    input logic rx_check_go,
    input logic [HDR_BEATS-1:0][DATA_W-1:0] rx_check_hdr,  // bus order, byte 0 in bits 7:0
    output logic [REASONS-1:0] check_rx_drop,  // ETHERTYPE to BAD_LEN, in counter order
    output logic [16:0] check_rx_frame_bytes,
    output ctl_evt_t check_rx_evt,
    output len_t check_rx_len,
    output epoch_t check_rx_epoch,
    output logic check_rx_stale,  // the group's epoch has moved since the check
    output logic check_rx_segment,
    output logic check_rx_up,
    output logic check_rx_down
);

  localparam int unsigned SUM_W = 20;
  localparam int unsigned EVT_W = $bits(ctl_evt_t);
  localparam int unsigned IP_WORDS = 10;
  localparam int unsigned IP_FIRST_BYTE = 14;
  localparam logic [15:0] ETH_HDR_BYTES = 16'd14;
  localparam logic [15:0] CHECKSUM_GOOD = 16'hffff;

  typedef enum int unsigned {
    CHECK_ETHERTYPE,
    CHECK_IP_VERSION,
    CHECK_FRAGMENT,
    CHECK_IP_CHECKSUM,
    CHECK_PROTOCOL,
    CHECK_LENGTH,
    CHECK_UDP_PORT,
    CHECK_DST_MAC,
    CHECK_DST_IP,
    CHECK_GROUP,
    CHECK_OPCODE,
    CHECK_BAD_LEN
  } check_e;

  logic     [  HDR_W-1:0] hdr_bus;
  hdr_t                   hdr;
  grp_cfg_t               grp_cfg;
  logic                   grp_known;
  logic                   grp_enabled;
  logic                   op_segment;
  logic                   op_up;
  logic                   op_down;
  logic                   op_accepted;
  logic     [REASONS-1:0] drop_s1_d;
  logic     [REASONS-1:0] drop_s1_q;
  logic     [  SUM_W-1:0] checksum_sum_d;
  logic     [  SUM_W-1:0] checksum_sum_q;
  logic     [       16:0] checksum_partial;
  logic     [       15:0] checksum_fold;
  logic                   checksum_bad_q;
  logic                   go_s2_q;
  ctl_evt_t               evt_d;
  logic                   unused_hdr;

  assign hdr_bus = HDR_W'(rx_check_hdr);
  assign hdr = hdr_t'(hdr_swap(hdr_bus));
  assign grp_known = hdr.thdr.group_pad == '0;
  assign grp_cfg = regs_check_grp_cfg[hdr.thdr.group];
  assign grp_enabled = regs_check_grp_ctl[hdr.thdr.group].enable;

  // OPCODES
  assign op_segment = (hdr.thdr.opcode == OP_DATA) || (hdr.thdr.opcode == OP_REPAIR);
  assign op_up = (hdr.thdr.opcode == OP_NACK) || (hdr.thdr.opcode == OP_ACK);
  assign op_down = (hdr.thdr.opcode == OP_CONFIRM) || (hdr.thdr.opcode == OP_SYNC);
  assign op_accepted = (BUILD == BUILD_SOURCE) ? op_up : (op_segment || op_up || op_down);

  // IPV4 CHECKSUM SUM
  always_comb begin
    checksum_sum_d = '0;
    for (int unsigned word = 0; word < IP_WORDS; word++) begin
      checksum_sum_d = checksum_sum_d + SUM_W'({
        hdr_bus[8*(IP_FIRST_BYTE+2*word)+:8], hdr_bus[8*(IP_FIRST_BYTE+2*word+1)+:8]
      });
    end
  end

  // FIRST STAGE
  always_comb begin
    drop_s1_d = '0;
    drop_s1_d[CHECK_ETHERTYPE] = hdr.eth_type != ETHERTYPE_IPV4;
    drop_s1_d[CHECK_IP_VERSION] = (hdr.ip_version != 4'd4) || (hdr.ip_ihl != 4'd5);
    drop_s1_d[CHECK_FRAGMENT] = hdr.ip_flags[0] || (hdr.ip_frag_off != '0);
    drop_s1_d[CHECK_PROTOCOL] = hdr.ip_proto != IP_PROTO_UDP;
    drop_s1_d[CHECK_LENGTH] = (hdr.udp_len != hdr.ip_total_len - IP_HDR_BYTES)
        || (hdr.thdr.length != hdr.udp_len - UDP_HDR_BYTES - THDR_BYTES);
    drop_s1_d[CHECK_UDP_PORT] = hdr.udp_dst_port != regs_check_gcfg.udp_port;
    drop_s1_d[CHECK_DST_MAC] = (hdr.eth_dst != regs_check_gcfg.node_mac)
        && !(grp_known && (hdr.eth_dst == mcast_mac(grp_cfg.group_ip)));
    drop_s1_d[CHECK_DST_IP] = (hdr.ip_dst != regs_check_gcfg.node_ip)
        && !(grp_known && (hdr.ip_dst == grp_cfg.group_ip));
    drop_s1_d[CHECK_GROUP] = !grp_known || !grp_enabled;
    drop_s1_d[CHECK_OPCODE] = !op_accepted;
    drop_s1_d[CHECK_BAD_LEN] = op_segment ? (hdr.thdr.length > 16'(SEG_BYTES_MAX))
                                          : (hdr.thdr.length != '0);
  end

  always_comb begin
    evt_d = '0;
    evt_d.opcode = hdr.thdr.opcode;
    evt_d.flags = hdr.thdr.flags;
    evt_d.group = hdr.thdr.group;
    evt_d.child = hdr.thdr.child;
    evt_d.level = hdr.thdr.level;
    evt_d.psn = hdr.thdr.psn;
    evt_d.bitmap = hdr.thdr.bitmap;
    evt_d.src_ip = hdr.ip_src;
  end

  sal_reg_nr #(
      .WIDTH(REASONS + 17 + EVT_W + LEN_W + EPOCH_W + 3)
  ) u_first (
      .clk(clk),
      .en(rx_check_go),
      .d({
        drop_s1_d,
        17'(hdr.ip_total_len) + 17'(ETH_HDR_BYTES),
        evt_d,
        hdr.thdr.length[LEN_W-1:0],
        rx_check_epoch[hdr.thdr.group],
        op_segment,
        op_up,
        op_down
      }),
      .q({
        drop_s1_q,
        check_rx_frame_bytes,
        check_rx_evt,
        check_rx_len,
        check_rx_epoch,
        check_rx_segment,
        check_rx_up,
        check_rx_down
      })
  );

  // The frame's end can come a whole segment after the check. The epoch only
  // steps by one, so a flip of its low bit in any cycle meanwhile shows that
  // the group was closed or stopped.
  sal_reg u_stale (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rx_check_go || (!check_rx_stale
          && (check_rx_epoch[0] != rx_check_epoch[check_rx_evt.group][0]))),
      .d    (!rx_check_go),
      .q    (check_rx_stale)
  );

  sal_reg_nr #(
      .WIDTH(SUM_W)
  ) u_checksum_sum (
      .clk(clk),
      .en (rx_check_go),
      .d  (checksum_sum_d),
      .q  (checksum_sum_q)
  );

  // SECOND STAGE
  sal_reg u_go_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rx_check_go || go_s2_q),
      .d    (rx_check_go),
      .q    (go_s2_q)
  );

  assign checksum_partial = 17'(checksum_sum_q[15:0]) + 17'(checksum_sum_q[SUM_W-1:16]);
  assign checksum_fold = checksum_partial[15:0] + 16'(checksum_partial[16]);

  sal_reg_nr u_checksum_bad (
      .clk(clk),
      .en (go_s2_q),
      .d  (checksum_fold != CHECKSUM_GOOD),
      .q  (checksum_bad_q)
  );

  always_comb begin
    check_rx_drop = drop_s1_q;
    check_rx_drop[CHECK_IP_CHECKSUM] = checksum_bad_q;
  end

  // Fields that no check reads
  assign unused_hdr = ^{
    hdr.eth_src,
    hdr.ip_tos,
    hdr.ip_id,
    hdr.ip_flags[2:1],
    hdr.ip_ttl,
    hdr.ip_checksum,
    hdr.udp_src_port,
    hdr.udp_checksum,
    hdr.thdr.child_pad,
    hdr.thdr.level_pad,
    hdr.thdr.reserved0,
    hdr.thdr.reserved1,
    hdr.thdr.reserved2,
    grp_cfg,
    regs_check_gcfg,
    regs_check_grp_ctl,
    drop_s1_q[CHECK_IP_CHECKSUM]
  };

endmodule
