// One Ethernet frame as bytes, with header accessors
class sal_tb_frame;
  byte unsigned bytes[$];
  bit           bad_status;   // tuser at tlast
  bit           corrupt;      // built to fail validation, kept out of the capture
  int           short_keep_beat;  // beat before tlast sent without full tkeep, -1 for none
  int           src_node;
  longint unsigned ready_cycle;
  longint unsigned offer_cycle;  // first beat offered with tvalid

  function new();
    short_keep_beat = -1;
    src_node = -1;
  endfunction

  function sal_tb_frame copy();
    sal_tb_frame other;
    other = new();
    other.bytes = bytes;
    other.bad_status = bad_status;
    other.corrupt = corrupt;
    other.short_keep_beat = short_keep_beat;
    other.src_node = src_node;
    other.offer_cycle = offer_cycle;
    return other;
  endfunction

  function int unsigned size();
    return bytes.size();
  endfunction

  function int unsigned get(input int unsigned offset, input int unsigned width);
    int unsigned value;
    value = 0;
    for (int unsigned i = 0; i < width; i++) begin
      value = value << 8;
      if (offset + i < bytes.size()) value = value | 32'(bytes[offset+i]);
    end
    return value;
  endfunction

  function void put(input int unsigned offset, input int unsigned width, input longint unsigned value);
    for (int unsigned i = 0; i < width; i++) begin
      bytes[offset+i] = 8'(value >> (8 * (width - 1 - i)));
    end
  endfunction

  function mac_t dst_mac();
    return {16'(get(0, 2)), get(2, 4)};
  endfunction

  function mac_t src_mac();
    return {16'(get(6, 2)), get(8, 4)};
  endfunction

  function ip_t src_ip();
    return get(26, 4);
  endfunction

  function ip_t dst_ip();
    return get(30, 4);
  endfunction

  function int unsigned opcode();
    return get(42, 1);
  endfunction

  function int unsigned flags();
    return get(43, 1);
  endfunction

  function int unsigned group();
    return get(44, 1);
  endfunction

  function int unsigned child();
    return get(45, 1);
  endfunction

  function int unsigned level();
    return get(46, 1);
  endfunction

  function psn_t psn();
    return psn_t'(get(48, 3));
  endfunction

  function int unsigned length();
    return get(52, 2);
  endfunction

  function bitmap_t bitmap();
    return {get(54, 4), get(58, 4)};
  endfunction

  function bit is_transport();
    return bytes.size() >= HDR_BYTES && get(12, 2) == 32'h0800;
  endfunction

  function logic [15:0] ip_checksum();
    int unsigned sum;
    sum = 0;
    for (int unsigned i = 14; i < 34; i += 2) begin
      if (i != 24) sum += get(i, 2);
    end
    while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
    return ~16'(sum);
  endfunction

  function void fix_checksum();
    put(24, 2, 64'(ip_checksum()));
  endfunction

  function string describe();
    if (bytes.size() < HDR_BYTES) return $sformatf("frame of %0d bytes", bytes.size());
    return $sformatf("op %0d group %0d psn 0x%06x len %0d flags 0x%02x bitmap 0x%016x from %08x to %08x",
                     opcode(), group(), psn(), length(), flags(), bitmap(), src_ip(), dst_ip());
  endfunction

  // Builds a well-formed frame; payload_length bytes of the payload queue follow the header.
  static function sal_tb_frame build(input mac_t src_mac_value, input mac_t dst_mac_value,
                                     input ip_t src_ip_value, input ip_t dst_ip_value,
                                     input logic [15:0] udp_port, input logic [7:0] ttl,
                                     input int unsigned opcode_value, input int unsigned flags_value,
                                     input int unsigned group_value, input int unsigned child_value,
                                     input int unsigned level_value, input psn_t psn_value,
                                     input bitmap_t bitmap_value, ref byte unsigned payload[$]);
    sal_tb_frame frame;
    int unsigned payload_length;
    frame = new();
    payload_length = payload.size();
    for (int unsigned i = 0; i < HDR_BYTES; i++) frame.bytes.push_back(8'h00);
    frame.put(0, 6, 64'(dst_mac_value));
    frame.put(6, 6, 64'(src_mac_value));
    frame.put(12, 2, 64'h0800);
    frame.put(14, 1, 64'h45);
    frame.put(16, 2, 64'(50 + payload_length));
    frame.put(20, 2, 64'h4000);
    frame.put(22, 1, 64'(ttl));
    frame.put(23, 1, 64'd17);
    frame.put(26, 4, 64'(src_ip_value));
    frame.put(30, 4, 64'(dst_ip_value));
    frame.put(34, 2, 64'(udp_port));
    frame.put(36, 2, 64'(udp_port));
    frame.put(38, 2, 64'(30 + payload_length));
    frame.put(42, 1, 64'(opcode_value));
    frame.put(43, 1, 64'(flags_value));
    frame.put(44, 1, 64'(group_value));
    frame.put(45, 1, 64'(child_value));
    frame.put(46, 1, 64'(level_value));
    frame.put(48, 3, 64'(psn_value));
    frame.put(52, 2, 64'(payload_length));
    frame.put(54, 8, 64'(bitmap_value));
    frame.fix_checksum();
    foreach (payload[i]) frame.bytes.push_back(payload[i]);
    return frame;
  endfunction
endclass
