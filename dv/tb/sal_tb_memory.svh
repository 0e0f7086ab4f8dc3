typedef class sal_tb_model;

// One AXI burst seen by the host memory model
class sal_tb_burst;
  addr_t           addr;
  int unsigned     beats;
  int unsigned     done;
  int unsigned     id;
  logic [1:0]      resp;
  longint unsigned ready_cycle;
  bit              is_write;
  bit              data_done;
endclass

// Sparse host memory of one node, with the settings of its AXI slave
class sal_tb_memory;
  int unsigned node;
  logic [127:0] beats[longint unsigned];  // key is the address over 16
  sal_tb_model view;

  // SLAVE SETTINGS
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned ar_ready_percent;
  int unsigned r_valid_percent;
  int unsigned b_valid_percent;
  int unsigned interleave_percent;

  // ERROR INJECTION
  addr_t       error_low[$];
  addr_t       error_high[$];
  bit          error_on_write[$];
  int unsigned error_remaining[$];
  int unsigned reads_failed;
  int unsigned writes_failed;

  // RESPONSE HOLDS
  bit          write_response_hold;  // no B response while set
  logic [15:0] read_hold_ids;        // no R beat for these ARIDs while set

  // OPEN BURSTS
  sal_tb_burst writes[$];  // AW accepted, B not yet taken
  sal_tb_burst reads[$];   // AR accepted, last R not yet taken
  int unsigned peak_reads;
  int unsigned peak_writes;

  function new(input int unsigned node_index);
    node = node_index;
    latency_min = 4;
    latency_max = 40;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    ar_ready_percent = 100;
    r_valid_percent = 100;
    b_valid_percent = 100;
    interleave_percent = 30;
    write_response_hold = 1'b0;
    read_hold_ids = '0;
  endfunction

  function void set_backpressure(input int unsigned ready_percent, input int unsigned latency_low,
                                 input int unsigned latency_high);
    aw_ready_percent = ready_percent;
    w_ready_percent = ready_percent;
    ar_ready_percent = ready_percent;
    r_valid_percent = ready_percent;
    b_valid_percent = ready_percent;
    latency_min = latency_low;
    latency_max = latency_high;
  endfunction

  function void add_error(input addr_t low, input addr_t high, input bit on_write,
                          input int unsigned count);
    error_low.push_back(low);
    error_high.push_back(high);
    error_on_write.push_back(on_write);
    error_remaining.push_back(count);
  endfunction

  // SLVERR when the burst touches an armed range
  function logic [1:0] response_for(input addr_t addr, input int unsigned bytes, input bit is_write);
    foreach (error_low[i]) begin
      if (error_on_write[i] == is_write && error_remaining[i] != 0 &&
          addr < error_high[i] && addr + addr_t'(bytes) > error_low[i]) begin
        error_remaining[i]--;
        if (is_write) writes_failed++;
        else reads_failed++;
        return 2'b10;
      end
    end
    return 2'b00;
  endfunction

  function logic [127:0] read_beat(input addr_t addr);
    logic [127:0] value;
    longint unsigned key;
    key = 64'(addr) >> 4;
    if (beats.exists(key)) return beats[key];
    if (view != null && view.ring_beat(node, addr, value)) return value;
    return unwritten_beat(addr);
  endfunction

  function void write_beat(input addr_t addr, input logic [127:0] data, input logic [15:0] strobe);
    logic [127:0] value;
    longint unsigned key;
    key = 64'(addr) >> 4;
    value = beats.exists(key) ? beats[key] : unwritten_beat(addr);
    for (int i = 0; i < 16; i++) if (strobe[i]) value[8*i+:8] = data[8*i+:8];
    beats[key] = value;
  endfunction

  function byte unsigned read_byte(input addr_t addr);
    logic [127:0] value;
    value = read_beat(addr);
    return value[8*addr[3:0]+:8];
  endfunction

  function void forget(input addr_t addr, input int unsigned bytes);
    for (addr_t beat = addr; beat < addr + addr_t'(bytes); beat += 16) beats.delete(64'(beat) >> 4);
  endfunction

  // True while a write burst that B has not closed overlaps [addr, addr + bytes)
  function bit write_open(input addr_t addr, input int unsigned bytes);
    foreach (writes[i]) begin
      if (writes[i].addr < addr + addr_t'(bytes) &&
          writes[i].addr + addr_t'(writes[i].beats * 16) > addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void reset();
    writes.delete();
    reads.delete();
  endfunction

  // READ LATENCY OF ONE ARID
  // Bursts of an ARID set here take their latency from its own range, and the
  // other ARIDs keep the common one.
  int unsigned id_latency_low[int unsigned];
  int unsigned id_latency_high[int unsigned];

  function void set_id_latency(input int unsigned id, input int unsigned latency_low,
                               input int unsigned latency_high);
    id_latency_low[id] = latency_low;
    id_latency_high[id] = latency_high;
  endfunction

  // Open bursts of an ARID fall due now, still in their order
  function void answer_now(input int unsigned id);
    foreach (reads[i]) if (reads[i].id == id && reads[i].ready_cycle > cycle) reads[i].ready_cycle = cycle;
  endfunction

  // READS IN FLIGHT OF ONE ARID
  // Peaks by ARID, taken as each read address is accepted. A test clears them
  // to measure a stretch of its own.
  int unsigned peak_reads_of[int unsigned];

  function int unsigned reads_of(input int unsigned id);
    int unsigned open;
    open = 0;
    foreach (reads[i]) if (reads[i].id == id) open++;
    return open;
  endfunction

  function void note_read_id(input int unsigned id);
    int unsigned open;
    open = reads_of(id);
    if (!peak_reads_of.exists(id) || open > peak_reads_of[id]) peak_reads_of[id] = open;
  endfunction

  // Open reads by ARID, for a test's log
  function string reads_text();
    string text;
    text = "";
    for (int unsigned id = 0; id < (1 << AXI_ID_W); id++) begin
      if (reads_of(id) != 0) text = {text, $sformatf(" ARID %0d %0d", id, reads_of(id))};
    end
    return text;
  endfunction

  function int unsigned peak_of(input int unsigned id);
    return peak_reads_of.exists(id) ? peak_reads_of[id] : 0;
  endfunction

  function void clear_read_peaks();
    peak_reads_of.delete();
  endfunction
endclass
