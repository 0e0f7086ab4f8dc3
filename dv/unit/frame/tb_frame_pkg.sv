// Wire-format model of the frame header for the frame engine testbenches.
package tb_frame_pkg;

  import sal_pkg::*;

  typedef byte unsigned bytes_t[$];

  // A segment takes one slot of 1 KiB for each started KiB of its payload,
  // and an empty one takes one slot.
  function automatic int block_slots(input int len);
    return (len > TX_SLOT_BYTES) ? (len + TX_SLOT_BYTES - 1) / TX_SLOT_BYTES : 1;
  endfunction

  typedef int slots_t[$];

  function automatic int free_slots(input bit busy[TX_SLOTS]);
    int count;
    count = 0;
    foreach (busy[slot]) count += int'(!busy[slot]);
    return count;
  endfunction

  // Free slots of the transmit buffer in random order, as many as asked
  function automatic slots_t random_free_slots(input bit busy[TX_SLOTS], input int count);
    slots_t free;
    free = {};
    foreach (busy[slot]) begin
      if (!busy[slot]) free.push_back(slot);
    end
    free.shuffle();
    while (free.size() > count) void'(free.pop_back());
    return free;
  endfunction

  // Header fields as they appear on the wire, one variable per field.
  typedef struct {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [15:0] ethertype;
    logic [7:0]  version_ihl;
    logic [7:0]  tos;
    logic [15:0] total_len;
    logic [15:0] ident;
    logic [15:0] flags_frag;
    logic [7:0]  ttl;
    logic [7:0]  protocol;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [15:0] udp_len;
    logic [15:0] udp_checksum;
    logic [7:0]  opcode;
    logic [7:0]  flags;
    logic [7:0]  group;
    logic [7:0]  child;
    logic [7:0]  level;
    logic [7:0]  reserved0;
    logic [23:0] psn;
    logic [7:0]  reserved1;
    logic [15:0] length;
    logic [63:0] bitmap;
    logic [15:0] reserved2;
  } wire_hdr_t;

  // One beat on the MAC bus.
  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic         last;
    logic         user;
  } beat_t;

  typedef beat_t beats_t[$];

  function automatic void put_field(ref bytes_t frame, input int offset, input int size,
                                    input logic [63:0] value);
    for (int i = 0; i < size; i++) begin
      frame[offset+i] = value[8*(size-1-i)+:8];
    end
  endfunction

  function automatic logic [63:0] get_field(const ref bytes_t frame, input int offset,
                                            input int size);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < size; i++) begin
      value = (value << 8) | 64'(frame[offset+i]);
    end
    return value;
  endfunction

  // One's-complement sum of the 20 IPv4 header bytes, folded to 16 bits.
  function automatic logic [15:0] ip_sum(const ref bytes_t frame);
    int unsigned sum;
    sum = 0;
    for (int i = 14; i < 34; i += 2) begin
      sum += 32'({frame[i], frame[i+1]});
    end
    while (sum > 32'hffff) begin
      sum = (sum & 32'hffff) + (sum >> 16);
    end
    return 16'(sum);
  endfunction

  // Header bytes 0 to 63. With fix_checksum the IPv4 checksum is computed.
  function automatic bytes_t header_bytes(input wire_hdr_t h, input bit fix_checksum,
                                          input logic [15:0] checksum);
    bytes_t frame;
    frame = {};
    for (int i = 0; i < 64; i++) begin
      frame.push_back(8'h00);
    end
    put_field(frame, 0, 6, 64'(h.dst_mac));
    put_field(frame, 6, 6, 64'(h.src_mac));
    put_field(frame, 12, 2, 64'(h.ethertype));
    put_field(frame, 14, 1, 64'(h.version_ihl));
    put_field(frame, 15, 1, 64'(h.tos));
    put_field(frame, 16, 2, 64'(h.total_len));
    put_field(frame, 18, 2, 64'(h.ident));
    put_field(frame, 20, 2, 64'(h.flags_frag));
    put_field(frame, 22, 1, 64'(h.ttl));
    put_field(frame, 23, 1, 64'(h.protocol));
    put_field(frame, 26, 4, 64'(h.src_ip));
    put_field(frame, 30, 4, 64'(h.dst_ip));
    put_field(frame, 34, 2, 64'(h.src_port));
    put_field(frame, 36, 2, 64'(h.dst_port));
    put_field(frame, 38, 2, 64'(h.udp_len));
    put_field(frame, 40, 2, 64'(h.udp_checksum));
    put_field(frame, 42, 1, 64'(h.opcode));
    put_field(frame, 43, 1, 64'(h.flags));
    put_field(frame, 44, 1, 64'(h.group));
    put_field(frame, 45, 1, 64'(h.child));
    put_field(frame, 46, 1, 64'(h.level));
    put_field(frame, 47, 1, 64'(h.reserved0));
    put_field(frame, 48, 3, 64'(h.psn));
    put_field(frame, 51, 1, 64'(h.reserved1));
    put_field(frame, 52, 2, 64'(h.length));
    put_field(frame, 54, 8, h.bitmap);
    put_field(frame, 62, 2, 64'(h.reserved2));
    if (fix_checksum) begin
      put_field(frame, 24, 2, 64'(~ip_sum(frame)));
    end else begin
      put_field(frame, 24, 2, 64'(checksum));
    end
    return frame;
  endfunction

  function automatic logic [47:0] group_mac(input logic [31:0] group_ip);
    return {24'h01005e, 1'b0, group_ip[22:0]};
  endfunction

  // The header the transmitter must send for one request, from the spec's
  // header table and opcode table.
  function automatic wire_hdr_t expected_header(
      input gcfg_t gcfg, input grp_cfg_t grp_cfg, input int opcode, input int group,
      input logic [23:0] psn, input int len, input bit last, input bit released,
      input bit partial, input logic [63:0] bitmap);
    wire_hdr_t h;
    bit unicast;
    unicast = (opcode == 3) || (opcode == 4);
    h.dst_mac = unicast ? grp_cfg.parent_mac : group_mac(grp_cfg.group_ip);
    h.src_mac = gcfg.node_mac;
    h.ethertype = 16'h0800;
    h.version_ihl = 8'h45;
    h.tos = 8'h00;
    h.total_len = 16'(50 + len);
    h.ident = 16'h0000;
    h.flags_frag = 16'h4000;
    h.ttl = gcfg.ip_ttl;
    h.protocol = 8'd17;
    h.src_ip = gcfg.node_ip;
    h.dst_ip = unicast ? grp_cfg.parent_ip : grp_cfg.group_ip;
    h.src_port = gcfg.udp_port;
    h.dst_port = gcfg.udp_port;
    h.udp_len = 16'(30 + len);
    h.udp_checksum = 16'h0000;
    h.opcode = 8'(opcode);
    h.flags = 8'h00;
    if (opcode == 1 && last) h.flags[1] = 1'b1;
    if (opcode == 5 && released) h.flags[0] = 1'b1;
    if (opcode == 4 && partial) h.flags[2] = 1'b1;
    h.group = 8'(group);
    h.child = 8'(grp_cfg.child_index);
    h.level = 8'(grp_cfg.level);
    h.reserved0 = 8'h00;
    h.psn = psn;
    h.reserved1 = 8'h00;
    h.length = 16'(len);
    h.bitmap = (opcode == 3 || opcode == 5) ? bitmap : 64'h0;
    h.reserved2 = 16'h0000;
    return h;
  endfunction

  // Bytes into beats, byte 0 in data[7:0] of the first beat.
  function automatic beats_t to_beats(const ref bytes_t frame, input bit user);
    beats_t beats;
    beat_t beat;
    int count;
    count = (frame.size() + 15) / 16;
    beats = {};
    for (int b = 0; b < count; b++) begin
      beat.data = '0;
      beat.keep = '0;
      for (int i = 0; i < 16; i++) begin
        if (16 * b + i < frame.size()) begin
          beat.data[8*i+:8] = frame[16*b+i];
          beat.keep[i] = 1'b1;
        end else begin
          beat.data[8*i+:8] = 8'($urandom);
        end
      end
      beat.last = (b == count - 1);
      beat.user = user && beat.last;
      beats.push_back(beat);
    end
    return beats;
  endfunction

  function automatic bytes_t random_bytes(input int count);
    bytes_t data;
    data = {};
    for (int i = 0; i < count; i++) begin
      data.push_back(8'($urandom));
    end
    return data;
  endfunction

endpackage
