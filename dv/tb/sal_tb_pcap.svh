// Capture file in pcap format with nanosecond time stamps
class sal_tb_pcap;
  int    file;
  int unsigned frames;
  string path;

  function new(input string file_path);
    path = file_path;
    file = $fopen(file_path, "wb");
    if (file == 0) begin
      fail($sformatf("cannot open capture file %s", file_path));
      return;
    end
    word32(32'hA1B2_3C4D);
    word16(16'd2);
    word16(16'd4);
    word32(32'd0);
    word32(32'd0);
    word32(32'd65535);
    word32(32'd1);
  endfunction

  // Little-endian fields, as the magic number announces
  function void word32(input logic [31:0] value);
    for (int i = 0; i < 4; i++) $fwrite(file, "%c", value[8*i+:8]);
  endfunction

  function void word16(input logic [15:0] value);
    for (int i = 0; i < 2; i++) $fwrite(file, "%c", value[8*i+:8]);
  endfunction

  function void write(input sal_tb_frame frame, input longint unsigned at_cycle);
    longint unsigned ns;
    if (file == 0 || frame.corrupt) return;
    ns = at_cycle * CYCLE_PS / 1000;
    word32(32'(ns / 64'd1_000_000_000));
    word32(32'(ns % 64'd1_000_000_000));
    word32(32'(frame.size()));
    word32(32'(frame.size()));
    foreach (frame.bytes[i]) $fwrite(file, "%c", frame.bytes[i]);
    frames++;
  endfunction

  function void close();
    if (file != 0) $fclose(file);
    file = 0;
  endfunction
endclass
