// Frame transmitter: builds the headers and streams frames to the MAC.
module sal_frame_tx
  import sal_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SOURCE
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  gcfg_t                     regs_tx_gcfg,
    input  grp_cfg_t [    GROUPS-1:0] regs_tx_grp_cfg,
    input  logic                      unit_tx_ctl_valid,
    input  tx_ctl_t                   unit_tx_ctl,
    output logic                      tx_unit_ctl_ready,
    input  logic     [    GROUPS-1:0] unit_tx_last_ok,
    input  logic     [    GROUPS-1:0] unit_tx_grp_stop,
    input  logic                      dma_tx_seg_valid,
    input  tx_seg_t                   dma_tx_seg,
    output logic                      tx_dma_seg_ready,
    output logic                      tx_buf_rd_en,
    output block_addr_t               tx_buf_rd_addr,
    input  logic     [    DATA_W-1:0] buf_tx_rd_data,
    output logic                      tx_dma_free_valid,
    output tx_slot_t                  tx_dma_free_slot,
    output logic     [    DATA_W-1:0] tx_mac_tdata,
    output logic     [    KEEP_W-1:0] tx_mac_tkeep,
    output logic                      tx_mac_tvalid,
    output logic                      tx_mac_tlast,
    input  logic                      mac_tx_tready,
    output logic     [     STATS-1:0] tx_regs_stat
);

  localparam bit SEGMENTS = BUILD == BUILD_SOURCE;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned SUM_W = 19;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PAYLOAD_BEAT_W = $clog2(SEG_BEATS_MAX);
  localparam logic [BEAT_W-1:0] LAST_HDR_BEAT = BEAT_W'(HDR_BEATS - 1);
  localparam logic [BEAT_W-1:0] PICK_LEAD_BEATS = 4;
  localparam int unsigned DATA_SHIFT = $clog2(DATA_W);
  localparam int unsigned STAT_TX_FIRST = 32'(ST_TX_DATA);
  localparam logic [15:0] IP_CHECKSUM_FIXED = 16'h4500 + 16'h4000 + 16'(IP_PROTO_UDP)
      + IP_HDR_BYTES + UDP_HDR_BYTES + THDR_BYTES;

  // Everything one frame needs, latched when the frame is picked.
  typedef struct packed {
    opcode_e     opcode;
    flags_t      flags;
    group_t      group;
    child_t      child;
    level_t      level;
    psn_t        psn;
    bitmap_t     bitmap;
    len_t        len;
    tx_slot_t    slot;
    logic        segment;
    mac_t        dst_mac;
    mac_t        src_mac;
    ip_t         src_ip;
    ip_t         dst_ip;
    logic [15:0] udp_port;
    logic [7:0]  ttl;
  } frame_desc_t;

  typedef enum logic [2:0] {
    PREP_EMPTY,
    PREP_SUM,
    PREP_FOLD,
    PREP_READY,
    PREP_SENDING
  } prep_state_e;

  // One beat on its way to the MAC.
  typedef struct packed {
    logic [2:0]        stat_code;  // opcode of the frame
    logic              frame_seq;  // alternates from frame to frame
    logic              last;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
  } out_beat_t;

  function automatic logic [KEEP_W-1:0] keep_for_bytes(input logic [3:0] bytes);
    logic [KEEP_W-1:0] keep;
    for (int unsigned i = 0; i < KEEP_W; i++) begin
      keep[i] = (bytes == 4'd0) || (4'(i) < bytes);
    end
    return keep;
  endfunction

  logic                          alive_q;

  logic                          pick_window;
  logic                          pick_ctl;
  logic                          pick_seg;
  logic                          pick;
  group_t                        pick_group;
  grp_cfg_t                      pick_grp_cfg;
  opcode_e                       pick_opcode;
  logic                          pick_unicast;
  frame_desc_t                   pick_desc;

  logic        [            2:0] prep_state_raw_q;
  prep_state_e                   prep_state_q;
  prep_state_e                   prep_state_d;
  logic                          prep_state_en;
  frame_desc_t                   prep_desc_q;
  logic        [      SUM_W-1:0] prep_sum_d;
  logic        [      SUM_W-1:0] prep_sum_q;
  logic        [           16:0] prep_fold_partial;
  logic        [           15:0] prep_fold;
  logic        [           15:0] prep_checksum_q;
  logic                          prep_release;
  logic                          prep_waiting;
  logic                          prep_cancel_q;
  logic                          prep_cancel;
  logic                          prep_drop;

  logic                          pace_ok;
  logic                          gen_start;
  logic                          gen_issue;
  logic                          gen_final;
  logic                          gen_near_end;
  logic                          gen_active_q;
  logic        [     BEAT_W-1:0] gen_beat_q;
  logic        [     BEAT_W-1:0] gen_last_q;
  logic        [     BEAT_W-1:0] gen_last_d;
  logic        [     BEAT_W-1:0] gen_beats_left;
  logic        [     BEAT_W-1:0] gen_payload_beat;
  logic        [            3:0] gen_tail_bytes_q;
  tx_slot_t                      gen_slot_q;
  logic                          gen_segment_q;
  logic        [            2:0] gen_stat_code_q;
  group_t                        gen_group_q;
  logic                          gen_seq_q;
  logic                          gen_header_beat;
  logic                          gen_shown_q;
  logic                          gen_shown_now;
  logic                          gen_stop;
  logic                          gen_withdraw_q;
  logic                          gen_withdraw_free;
  logic                          gen_withdraw_end;

  hdr_t                          hdr;
  logic        [      HDR_W-1:0] hdr_bus;
  logic        [     DATA_W-1:0] hdr_beat;

  logic                          ret_valid_q;
  logic                          ret_header_q;
  logic        [     DATA_W-1:0] ret_hdr_data_q;
  logic        [     KEEP_W-1:0] ret_keep_q;
  logic        [     KEEP_W-1:0] ret_keep_d;
  logic                          ret_last_q;
  logic                          ret_free_q;
  tx_slot_t                      ret_slot_q;
  logic        [            2:0] ret_stat_code_q;
  logic                          ret_seq_q;

  out_beat_t                     out_push_beat;
  out_beat_t                     out_beat;
  logic                          out_valid;
  logic                          out_ready;
  logic                          out_discard;
  logic                          out_push_ready;
  logic        [OUT_COUNT_W-1:0] out_count;
  logic                          credit_ok;
  logic                          tlast_handshake;
  logic                          unused_inputs;

  // OUT OF RESET
  // Inputs are refused until the first cycle after reset, so nothing is
  // taken while the flops behind the ports are still held.
  sal_reg u_alive (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (!alive_q),
      .d    (1'b1),
      .q    (alive_q)
  );

  // PICK
  // A frame is picked near the end of the one being sent, so a control
  // request that arrives during a long segment still takes the next frame
  // boundary, and the configuration is latched close to the frame's start.
  assign gen_beats_left = gen_last_q - gen_beat_q;
  assign gen_near_end = !gen_active_q || (gen_beats_left < PICK_LEAD_BEATS);
  assign prep_release = gen_issue && (gen_beat_q == LAST_HDR_BEAT);
  assign pick_window = alive_q && gen_near_end && ((prep_state_q == PREP_EMPTY) || prep_release);

  assign pick_ctl = pick_window && unit_tx_ctl_valid;
  assign pick_seg = SEGMENTS && pick_window && !unit_tx_ctl_valid && dma_tx_seg_valid;
  assign pick = pick_ctl || pick_seg;
  assign tx_unit_ctl_ready = pick_window;
  assign tx_dma_seg_ready = SEGMENTS && pick_window && !unit_tx_ctl_valid;

  assign pick_group = pick_ctl ? unit_tx_ctl.group : dma_tx_seg.group;
  assign pick_grp_cfg = regs_tx_grp_cfg[pick_group];

  always_comb begin
    if (pick_ctl) begin
      pick_opcode = unit_tx_ctl.opcode;
    end else if (dma_tx_seg.repair) begin
      pick_opcode = OP_REPAIR;
    end else begin
      pick_opcode = OP_DATA;
    end
  end

  assign pick_unicast = (pick_opcode == OP_ACK) || (pick_opcode == OP_NACK);

  always_comb begin
    pick_desc = '0;
    pick_desc.opcode = pick_opcode;
    pick_desc.group = pick_group;
    pick_desc.child = pick_grp_cfg.child_index;
    pick_desc.level = pick_grp_cfg.level;
    pick_desc.src_mac = regs_tx_gcfg.node_mac;
    pick_desc.src_ip = regs_tx_gcfg.node_ip;
    pick_desc.udp_port = regs_tx_gcfg.udp_port;
    pick_desc.ttl = regs_tx_gcfg.ip_ttl;
    pick_desc.dst_mac = pick_unicast ? pick_grp_cfg.parent_mac : mcast_mac(pick_grp_cfg.group_ip);
    pick_desc.dst_ip = pick_unicast ? pick_grp_cfg.parent_ip : pick_grp_cfg.group_ip;

    if (pick_ctl) begin
      pick_desc.psn = unit_tx_ctl.psn;
      pick_desc.flags.released = (pick_opcode == OP_CONFIRM) && unit_tx_ctl.flags.released;
      pick_desc.flags.partial = (pick_opcode == OP_ACK) && unit_tx_ctl.flags.partial;
      if ((pick_opcode == OP_NACK) || (pick_opcode == OP_CONFIRM)) begin
        pick_desc.bitmap = unit_tx_ctl.bitmap;
      end
    end else begin
      pick_desc.psn = dma_tx_seg.psn;
      pick_desc.flags.last = !dma_tx_seg.repair && dma_tx_seg.last
          && unit_tx_last_ok[dma_tx_seg.group];
      pick_desc.len = dma_tx_seg.len;
      pick_desc.slot = dma_tx_seg.slot;
      pick_desc.segment = 1'b1;
    end
  end

  // HEADER PREPARATION
  always_comb begin
    prep_state_d = prep_state_q;
    case (prep_state_q)
      PREP_EMPTY: prep_state_d = pick ? PREP_SUM : PREP_EMPTY;
      PREP_SUM: prep_state_d = PREP_FOLD;
      PREP_FOLD: prep_state_d = PREP_READY;
      PREP_READY: begin
        if (gen_start) begin
          prep_state_d = PREP_SENDING;
        end else if (prep_drop) begin
          prep_state_d = PREP_EMPTY;
        end
      end
      PREP_SENDING: begin
        if (pick) begin
          prep_state_d = PREP_SUM;
        end else if (prep_release || gen_withdraw_free) begin
          prep_state_d = PREP_EMPTY;
        end
      end
      default: prep_state_d = PREP_EMPTY;
    endcase
  end

  assign prep_state_en = (prep_state_q != prep_state_d);

  // WITHDRAWAL
  // A frame whose group is closed or stopped between its pick and its first
  // beat is dropped, and a segment's slot goes back to the host DMA. The drop
  // waits for a cycle in which the generator returns no slot.
  assign prep_waiting = (prep_state_q == PREP_SUM) || (prep_state_q == PREP_FOLD)
      || (prep_state_q == PREP_READY);
  assign prep_cancel = prep_waiting && (prep_cancel_q || unit_tx_grp_stop[prep_desc_q.group]);
  assign prep_drop = (prep_state_q == PREP_READY) && prep_cancel && !gen_active_q
      && !(ret_valid_q && ret_free_q);

  sal_reg u_prep_cancel (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pick || prep_cancel),
      .d    (pick ? unit_tx_grp_stop[pick_group] : !prep_drop),
      .q    (prep_cancel_q)
  );

  sal_reg #(
      .WIDTH      ($bits(prep_state_e)),
      .RESET_VALUE(PREP_EMPTY)
  ) u_prep_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (prep_state_en),
      .d    (prep_state_d),
      .q    (prep_state_raw_q)
  );

  assign prep_state_q = prep_state_e'(prep_state_raw_q);

  sal_reg_nr #(
      .WIDTH($bits(frame_desc_t))
  ) u_prep_desc (
      .clk(clk),
      .en (pick),
      .d  (pick_desc),
      .q  (prep_desc_q)
  );

  // The total length word is folded in as the payload length plus a constant.
  assign prep_sum_d = SUM_W'(IP_CHECKSUM_FIXED) + SUM_W'(prep_desc_q.len)
      + SUM_W'({prep_desc_q.ttl, 8'h00})
      + SUM_W'(prep_desc_q.src_ip[31:16]) + SUM_W'(prep_desc_q.src_ip[15:0])
      + SUM_W'(prep_desc_q.dst_ip[31:16]) + SUM_W'(prep_desc_q.dst_ip[15:0]);

  sal_reg_nr #(
      .WIDTH(SUM_W)
  ) u_prep_sum (
      .clk(clk),
      .en (prep_state_q == PREP_SUM),
      .d  (prep_sum_d),
      .q  (prep_sum_q)
  );

  assign prep_fold_partial = 17'(prep_sum_q[15:0]) + 17'(prep_sum_q[SUM_W-1:16]);
  assign prep_fold = prep_fold_partial[15:0] + 16'(prep_fold_partial[16]);

  sal_reg_nr #(
      .WIDTH(16)
  ) u_prep_checksum (
      .clk(clk),
      .en (prep_state_q == PREP_FOLD),
      .d  (~prep_fold),
      .q  (prep_checksum_q)
  );

  // HEADER
  always_comb begin
    hdr = '0;
    hdr.eth_dst = prep_desc_q.dst_mac;
    hdr.eth_src = prep_desc_q.src_mac;
    hdr.eth_type = ETHERTYPE_IPV4;
    hdr.ip_version = 4'd4;
    hdr.ip_ihl = 4'd5;
    hdr.ip_total_len = 16'(prep_desc_q.len) + IP_HDR_BYTES + UDP_HDR_BYTES + THDR_BYTES;
    hdr.ip_flags = 3'b010;
    hdr.ip_ttl = prep_desc_q.ttl;
    hdr.ip_proto = IP_PROTO_UDP;
    hdr.ip_checksum = prep_checksum_q;
    hdr.ip_src = prep_desc_q.src_ip;
    hdr.ip_dst = prep_desc_q.dst_ip;
    hdr.udp_src_port = prep_desc_q.udp_port;
    hdr.udp_dst_port = prep_desc_q.udp_port;
    hdr.udp_len = 16'(prep_desc_q.len) + UDP_HDR_BYTES + THDR_BYTES;
    hdr.thdr.opcode = prep_desc_q.opcode;
    hdr.thdr.flags = prep_desc_q.flags;
    hdr.thdr.group = prep_desc_q.group;
    hdr.thdr.child = prep_desc_q.child;
    hdr.thdr.level = prep_desc_q.level;
    hdr.thdr.psn = prep_desc_q.psn;
    hdr.thdr.length = 16'(prep_desc_q.len);
    hdr.thdr.bitmap = prep_desc_q.bitmap;
  end

  assign hdr_bus  = hdr_swap(hdr);
  assign hdr_beat = hdr_bus[{gen_beat_q[1:0], {DATA_SHIFT{1'b0}}}+:DATA_W];

  // PACER
  if (BUILD == BUILD_SOURCE) begin : g_pacer
    sal_pacer u_pacer (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_pace_rate(regs_tx_gcfg.pace_rate),
        .frame_start  (gen_start),
        .frame_len    (prep_desc_q.len),
        .pace_ok      (pace_ok)
    );
  end else begin : g_unpaced
    assign pace_ok = 1'b1;
  end

  // BEAT GENERATOR
  // Beats are issued only while the output FIFO has room for them and for
  // the beat still in the RAM read, so the MAC never sees a gap once a frame
  // has begun.
  assign credit_ok = (OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(ret_valid_q)
      < (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign gen_issue = gen_active_q && !gen_withdraw_q && credit_ok;
  assign gen_final = gen_issue && (gen_beat_q == gen_last_q);
  assign gen_start = (prep_state_q == PREP_READY) && !prep_cancel && (!gen_active_q || gen_final)
      && !gen_withdraw_q && pace_ok;
  assign gen_last_d = LAST_HDR_BEAT + BEAT_W'((prep_desc_q.len + len_t'(KEEP_W - 1)) >> 4);
  assign gen_header_beat = gen_beat_q <= LAST_HDR_BEAT;
  assign gen_payload_beat = gen_beat_q - BEAT_W'(HDR_BEATS);

  sal_reg u_gen_active (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (gen_start || gen_final || gen_withdraw_free),
      .d    (gen_start),
      .q    (gen_active_q)
  );

  sal_reg u_gen_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (gen_start),
      .d    (!gen_seq_q),
      .q    (gen_seq_q)
  );

  sal_reg #(
      .WIDTH(BEAT_W)
  ) u_gen_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (gen_start || gen_issue),
      .d    (gen_start ? '0 : gen_beat_q + 1'b1),
      .q    (gen_beat_q)
  );

  sal_reg_nr #(
      .WIDTH(BEAT_W + 4 + TX_SLOT_W + 1 + 3 + GROUP_W)
  ) u_gen_frame (
      .clk(clk),
      .en(gen_start),
      .d({
        gen_last_d,
        prep_desc_q.len[3:0],
        prep_desc_q.slot,
        prep_desc_q.segment,
        prep_desc_q.opcode[2:0],
        prep_desc_q.group
      }),
      .q({gen_last_q, gen_tail_bytes_q, gen_slot_q, gen_segment_q, gen_stat_code_q, gen_group_q})
  );

  // LATE WITHDRAWAL
  // A frame started behind another one that still waits on the MAC has not
  // started on the MAC until its first beat is offered. If its group stops
  // before that, the generator gives up its slot and the beats it has already
  // queued are popped without tvalid. Such a frame has at most three header
  // beats out, because the output holds four beats and every frame has at
  // least four, so it never reads the buffer and never frees its own slot.
  assign gen_shown_now = tx_mac_tvalid && (out_beat.frame_seq == gen_seq_q);
  assign gen_stop = gen_active_q && !gen_withdraw_q && !gen_shown_q && !gen_shown_now
      && unit_tx_grp_stop[gen_group_q];

  sal_reg u_gen_shown (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (gen_start || (gen_shown_now && !gen_shown_q)),
      .d    (!gen_start),
      .q    (gen_shown_q)
  );

  // The slot goes back in a cycle in which the read return frees none.
  assign gen_withdraw_free = gen_withdraw_q && gen_active_q && !(ret_valid_q && ret_free_q);
  assign gen_withdraw_end  = gen_withdraw_q && !gen_active_q && !ret_valid_q && (out_count == '0);

  sal_reg u_gen_withdraw (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (gen_stop || gen_withdraw_end),
      .d    (gen_stop),
      .q    (gen_withdraw_q)
  );

  assign tx_buf_rd_en = gen_issue && !gen_header_beat;
  assign tx_buf_rd_addr = {gen_slot_q, gen_payload_beat[PAYLOAD_BEAT_W-1:0]};
  assign ret_keep_d = (gen_final && !gen_header_beat) ? keep_for_bytes(gen_tail_bytes_q) : '1;

  // READ RETURN
  sal_reg u_ret_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (gen_issue || ret_valid_q),
      .d    (gen_issue),
      .q    (ret_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(1 + KEEP_W + 1 + 1 + TX_SLOT_W + 3 + 1)
  ) u_ret_beat (
      .clk(clk),
      .en(gen_issue),
      .d({
        gen_header_beat,
        ret_keep_d,
        gen_final,
        gen_final && gen_segment_q,
        gen_slot_q,
        gen_stat_code_q,
        gen_seq_q
      }),
      .q({ret_header_q, ret_keep_q, ret_last_q, ret_free_q, ret_slot_q, ret_stat_code_q, ret_seq_q})
  );

  sal_reg_nr #(
      .WIDTH(DATA_W)
  ) u_ret_hdr_data (
      .clk(clk),
      .en (gen_issue && gen_header_beat),
      .d  (hdr_beat),
      .q  (ret_hdr_data_q)
  );

  // The slot is free once its last word has left the RAM.
  assign tx_dma_free_valid = (ret_valid_q && ret_free_q) || (prep_drop && prep_desc_q.segment)
      || (gen_withdraw_free && gen_segment_q);

  always_comb begin
    tx_dma_free_slot = ret_slot_q;
    if (prep_drop) begin
      tx_dma_free_slot = prep_desc_q.slot;
    end else if (gen_withdraw_free) begin
      tx_dma_free_slot = gen_slot_q;
    end
  end

  // OUTPUT FIFO
  assign out_push_beat.stat_code = ret_stat_code_q;
  assign out_push_beat.frame_seq = ret_seq_q;
  assign out_push_beat.last = ret_last_q;
  assign out_push_beat.keep = ret_keep_q;
  assign out_push_beat.data = ret_header_q ? ret_hdr_data_q : buf_tx_rd_data;

  sal_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ret_valid_q),
      .in_ready (out_push_ready),
      .in_data  (out_push_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_beat),
      .count    (out_count)
  );

  // Beats of a withdrawn frame leave the FIFO one a cycle without tvalid.
  assign out_discard = gen_withdraw_q && out_valid && (out_beat.frame_seq == gen_seq_q);
  assign out_ready = mac_tx_tready || out_discard;
  assign tx_mac_tvalid = out_valid && !out_discard;

  assign tx_mac_tdata = out_beat.data;
  assign tx_mac_tkeep = out_beat.keep;

  // The FIFO's data slots are not reset, so LAST is gated to stay known
  // while no beat is offered.
  assign tx_mac_tlast = tx_mac_tvalid && out_beat.last;

  // Configuration fields other units use. The FIFO push needs no ready,
  // because beats are issued against its count.
  assign unused_inputs = ^{regs_tx_gcfg, pick_grp_cfg, gen_payload_beat, out_push_ready};

  // STATISTICS
  assign tlast_handshake = tx_mac_tvalid && mac_tx_tready && tx_mac_tlast;

  always_comb begin
    tx_regs_stat = '0;
    for (int unsigned code = 1; code <= 32'(OP_SYNC); code++) begin
      tx_regs_stat[STAT_TX_FIRST+code-1] = tlast_handshake && (out_beat.stat_code == 3'(code));
    end
  end

endmodule
