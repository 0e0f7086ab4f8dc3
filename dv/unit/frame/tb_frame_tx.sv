// Unit test of the frame transmitter against the wire-format model.
module tb_frame_tx #(
    parameter int unsigned BUILD = sal_pkg::BUILD_SOURCE
) (
    input bit run  // chosen by the test top
);

  import sal_pkg::*;
  import tb_frame_pkg::*;

  localparam bit SOURCE = BUILD == BUILD_SOURCE;
  localparam int unsigned CLOCK_NS = 10;
  localparam int unsigned DRAIN_LIMIT = 200000;

  class tx_frame;
    bytes_t bytes;
    int     opcode;
  endclass

  typedef struct {
    int          len;
    bit          repair;
    bit          last;
    int          group;
    logic [23:0] psn;
  } seg_request_t;

  // DUT PORTS
  logic                          clk = 1'b0;
  // The testbench samples the reset in its own clocked models.
  /* verilator lint_off SYNCASYNCNET */
  logic                          rst_n;
  /* verilator lint_on SYNCASYNCNET */
  gcfg_t                         gcfg;
  grp_cfg_t     [    GROUPS-1:0] grp_cfg;
  logic                          ctl_valid;
  tx_ctl_t                       ctl;
  logic                          ctl_ready;
  logic         [    GROUPS-1:0] last_ok;
  logic         [    GROUPS-1:0] grp_stop;
  logic                          seg_valid;
  tx_seg_t                       seg;
  logic                          seg_ready;
  logic                          buf_rd_en;
  block_addr_t                   buf_rd_addr;
  logic         [    DATA_W-1:0] buf_rd_data;
  logic                          free_valid;
  tx_slot_t                      free_slot;
  logic         [    DATA_W-1:0] tdata;
  logic         [    KEEP_W-1:0] tkeep;
  logic                          tvalid;
  logic                          tlast;
  logic                          tready;
  logic         [     STATS-1:0] stat;

  // TESTBENCH STATE
  int unsigned                   passed;
  int unsigned                   failed;
  int unsigned                   cycle;
  tx_frame                       expected         [        $];
  int                            sent_opcodes     [        $];
  int                            frame_starts     [        $];
  bytes_t                        current;
  tx_ctl_t                       ctl_requests     [        $];
  seg_request_t                  seg_requests     [        $];
  int                            ctl_gap_max;
  int                            seg_gap_max;
  int                            ctl_wait;
  int                            seg_wait;
  int                            ready_mode;
  int                            ready_budget;
  bit                            slot_busy        [ TX_SLOTS];
  int                            slot_reads       [ TX_SLOTS];
  int                            slot_len         [ TX_SLOTS];
  slots_t                        slot_list        [ TX_SLOTS];  // slots of the block from its entry
  bit                            slot_withdrawn   [ TX_SLOTS];
  bit                            last_ok_random;
  int                            slots_in_order   [        $];
  logic         [    DATA_W-1:0] buffer           [BUF_WORDS];
  bit                            in_frame;
  int unsigned                   frames_checked;
  int unsigned                   frames_with_last;

  always #(CLOCK_NS / 2) if (run) clk = ~clk;

  sal_frame_tx #(
      .BUILD(BUILD)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_tx_gcfg     (gcfg),
      .regs_tx_grp_cfg  (grp_cfg),
      .unit_tx_ctl_valid(ctl_valid),
      .unit_tx_ctl      (ctl),
      .tx_unit_ctl_ready(ctl_ready),
      .unit_tx_last_ok  (last_ok),
      .unit_tx_grp_stop (grp_stop),
      .dma_tx_seg_valid (seg_valid),
      .dma_tx_seg       (seg),
      .tx_dma_seg_ready (seg_ready),
      .tx_buf_rd_en     (buf_rd_en),
      .tx_buf_rd_addr   (buf_rd_addr),
      .buf_tx_rd_data   (buf_rd_data),
      .tx_dma_free_valid(free_valid),
      .tx_dma_free_slot (free_slot),
      .tx_mac_tdata     (tdata),
      .tx_mac_tkeep     (tkeep),
      .tx_mac_tvalid    (tvalid),
      .tx_mac_tlast     (tlast),
      .mac_tx_tready    (tready),
      .tx_regs_stat     (stat)
  );

  // CHECK HELPERS
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void randomize_config();
    gcfg = '0;
    gcfg.node_mac = 48'({$urandom, $urandom});
    gcfg.node_mac[40] = 1'b0;
    gcfg.node_ip = $urandom;
    gcfg.udp_port = 16'($urandom);
    gcfg.ip_ttl = 8'($urandom);
    gcfg.pace_rate = 16'hffff;
    for (int g = 0; g < GROUPS; g++) begin
      grp_cfg[g] = '0;
      grp_cfg[g].group_ip = {8'd239, 24'($urandom)};
      grp_cfg[g].parent_ip = $urandom;
      grp_cfg[g].parent_mac = 48'({$urandom, $urandom});
      grp_cfg[g].child_index = 3'($urandom);
      grp_cfg[g].level = 4'($urandom);
      grp_cfg[g].seg_len = 13'($urandom);
      grp_cfg[g].ring_base = 36'({$urandom, $urandom});
    end
  endfunction

  // A configuration write lands at a random cycle, frames in flight or not.
  function automatic void change_some_config();
    int g;
    g = $urandom_range(GROUPS - 1);
    case ($urandom_range(
        5
    ))
      0: gcfg.node_mac = 48'({$urandom, $urandom});
      1: gcfg.node_ip = $urandom;
      2: gcfg.udp_port = 16'($urandom);
      3: gcfg.ip_ttl = 8'($urandom);
      4: grp_cfg[g].group_ip = $urandom;
      default: begin
        grp_cfg[g].parent_ip = $urandom;
        grp_cfg[g].parent_mac = 48'({$urandom, $urandom});
        grp_cfg[g].child_index = 3'($urandom);
        grp_cfg[g].level = 4'($urandom);
      end
    endcase
  endfunction

  function automatic tx_ctl_t random_ctl(input int opcode);
    tx_ctl_t request;
    request = '0;
    request.opcode = opcode_e'(8'(opcode));
    request.flags = flags_t'(8'($urandom));
    request.group = group_t'($urandom);
    request.psn = psn_t'($urandom);
    request.bitmap = {$urandom, $urandom};
    return request;
  endfunction

  function automatic int random_ctl_opcode();
    return $urandom_range(3, 6);
  endfunction

  function automatic int random_len();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return SEG_BYTES_MAX;
      2: return $urandom_range(SEG_BYTES_MAX);
      3: return 16 * $urandom_range(8);
      default: return $urandom_range(100);
    endcase
  endfunction

  function automatic seg_request_t random_seg(input int len);
    seg_request_t request;
    request.len = len;
    request.repair = $urandom_range(3) == 0;
    request.last = 1'($urandom_range(1));
    request.group = $urandom_range(GROUPS - 1);
    request.psn = psn_t'($urandom);
    return request;
  endfunction

  // CONTROL REQUESTS
  task automatic control_model();
    tx_frame frame;
    if (!rst_n) begin
      ctl_valid <= 1'b0;
      ctl_wait = 0;
    end else begin
      if (ctl_valid && ctl_ready) begin
        frame = new();
        frame.opcode = int'(ctl.opcode);
        frame.bytes = header_bytes(
            expected_header(
                gcfg,
                grp_cfg[ctl.group],
                int'(ctl.opcode),
                int'(ctl.group),
                ctl.psn,
                0,
                ctl.flags.last,
                ctl.flags.released,
                ctl.flags.partial,
                ctl.bitmap
            ),
            1'b1,
            '0
        );
        expected.push_back(frame);
        ctl_valid <= 1'b0;
        ctl_wait = $urandom_range(ctl_gap_max);
      end
      if ((!ctl_valid || ctl_ready) && (ctl_requests.size() > 0)) begin
        if (ctl_wait > 0) begin
          ctl_wait--;
        end else begin
          ctl <= ctl_requests.pop_front();
          ctl_valid <= 1'b1;
        end
      end
    end
  endtask

  // SEGMENTS AND TRANSMIT BUFFER
  function automatic int buffer_word(input int entry, input int beat);
    return slot_list[entry][beat/TX_SLOT_BEATS] * TX_SLOT_BEATS + beat % TX_SLOT_BEATS;
  endfunction

  // A read past the block's list returns unknown data.
  function automatic logic [DATA_W-1:0] read_word(input block_addr_t addr);
    int entry;
    int beat;
    entry = int'(addr[BLOCK_BEAT_W+:TX_SLOT_W]);
    beat  = int'(addr[BLOCK_BEAT_W-1:0]);
    if (beat / TX_SLOT_BEATS >= slot_list[entry].size()) return 'x;
    return buffer[buffer_word(entry, beat)];
  endfunction

  always_ff @(posedge clk) begin
    if (buf_rd_en) begin
      buf_rd_data <= read_word(buf_rd_addr);
    end
  end

  function automatic bit no_slot_busy();
    foreach (slot_busy[s]) begin
      if (slot_busy[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic segment_model();
    tx_frame frame;
    bytes_t payload;
    int slot;
    if (!rst_n) begin
      seg_valid <= 1'b0;
      seg_wait = 0;
      slots_in_order = {};
      for (int s = 0; s < TX_SLOTS; s++) begin
        slot_busy[s]      = 1'b0;
        slot_reads[s]     = 0;
        slot_withdrawn[s] = 1'b0;
        slot_list[s]      = {};
      end
    end else begin
      // Buffer reads stay inside the block of the oldest segment handed
      // over, in order.
      if (buf_rd_en) begin
        slot = (slots_in_order.size() > 0) ? slots_in_order[0] : -1;
        check(slot >= 0 && slot_busy[slot], $sformatf(
              "read at %0d with no segment handed over", buf_rd_addr));
        if (slot >= 0) begin
          check(
              int'(buf_rd_addr) == (slot << BLOCK_BEAT_W) + slot_reads[slot]
                && slot_reads[slot] < block_slots(
              slot_len[slot]) * TX_SLOT_BEATS, $sformatf(
              "read at %0d, expected beat %0d of the block at slot %0d",
              buf_rd_addr,
              slot_reads[slot],
              slot
              ));
          slot_reads[slot]++;
        end
      end

      if (free_valid) begin
        check((slots_in_order.size() > 0) && (slots_in_order[0] == int'(free_slot)), $sformatf(
              "slot %0d freed out of order", free_slot));
        check(
            slot_reads[free_slot] == (slot_withdrawn[free_slot] ? 0 : (slot_len[free_slot] + 15) / 16),
            $sformatf(
            "slot %0d freed after %0d of %0d reads",
            free_slot,
            slot_reads[free_slot],
            slot_withdrawn[free_slot] ? 0 : (slot_len[free_slot] + 15) / 16
            ));
        if (slots_in_order.size() > 0) begin
          void'(slots_in_order.pop_front());
        end
        foreach (slot_list[free_slot][place]) slot_busy[slot_list[free_slot][place]] = 1'b0;
        slot_withdrawn[free_slot] = 1'b0;
      end

      if (seg_valid && seg_ready) begin
        frame = new();
        frame.opcode = seg.repair ? 2 : 1;
        frame.bytes = header_bytes(
            expected_header(
                gcfg,
                grp_cfg[seg.group],
                frame.opcode,
                int'(seg.group),
                seg.psn,
                int'(seg.len),
                seg.last && last_ok[seg.group],
                1'b0,
                1'b0,
                '0
            ),
            1'b1,
            '0
        );
        for (int i = 0; i < int'(seg.len); i++) begin
          frame.bytes.push_back(buffer[buffer_word(int'(seg.slot), i / 16)][8*(i%16)+:8]);
        end
        expected.push_back(frame);
        slots_in_order.push_back(int'(seg.slot));
        seg_valid <= 1'b0;
        seg_wait = $urandom_range(seg_gap_max);
      end

      if ((!seg_valid || seg_ready) && (seg_requests.size() > 0)) begin
        if (seg_wait > 0) begin
          seg_wait--;
        end else if (free_slots(slot_busy) >= block_slots(seg_requests[0].len)) begin
          seg_request_t request;
          slots_t list;
          request = seg_requests.pop_front();
          list = random_free_slots(slot_busy, block_slots(request.len));
          slot = list[0];
          slot_list[slot] = list;
          foreach (list[place]) slot_busy[list[place]] = 1'b1;
          payload = random_bytes(SEG_BYTES_MAX);
          for (int w = 0; w < block_slots(request.len) * TX_SLOT_BEATS; w++) begin
            for (int i = 0; i < 16; i++) begin
              buffer[buffer_word(slot, w)][8*i+:8] = payload[16*w+i];
            end
          end
          slot_reads[slot] = 0;
          slot_len[slot]   = request.len;
          seg <= '{
              group: group_t'(request.group),
              psn: request.psn,
              repair: request.repair,
              last: request.last,
              len: len_t'(request.len),
              slot: tx_slot_t'(slot)
          };
          seg_valid <= 1'b1;
        end
      end
    end
  endtask

  // MAC
  always @(posedge clk) begin
    cycle++;
    case (ready_mode)
      0: tready <= 1'b1;
      1: tready <= 1'($urandom_range(1));
      2: tready <= $urandom_range(9) != 0;
      3: tready <= ($urandom_range(30) == 0) ? ~tready : tready;
      5: begin
        if (tvalid && tready) ready_budget--;
        tready <= ready_budget > 0;
      end
      default: tready <= 1'b0;
    endcase
    // The tail unit's LAST permission changes now and then, frames in flight or not
    if (last_ok_random && ($urandom_range(15) == 0)) begin
      last_ok[$urandom_range(GROUPS-1)] <= 1'($urandom_range(1));
    end
  end

  task automatic mac_model();
    tx_frame frame;
    int keep_bytes;
    if (!rst_n) begin
      current  = {};
      expected = {};
      in_frame = 1'b0;
      check(!tvalid, "tvalid during reset");
    end else begin
      if (tvalid && tready) begin
        if (!in_frame) begin
          frame_starts.push_back(int'(cycle));
          in_frame = 1'b1;
        end
        keep_bytes = 0;
        while ((keep_bytes < KEEP_W) && tkeep[keep_bytes]) keep_bytes++;
        check(tkeep == KEEP_W'((32'h1 << keep_bytes) - 1), "tkeep is not contiguous");
        check(tlast || (keep_bytes == KEEP_W), "partial tkeep before tlast");
        for (int i = 0; i < keep_bytes; i++) begin
          current.push_back(tdata[8*i+:8]);
        end
        if (tlast) begin
          in_frame = 1'b0;
          if (expected.size() == 0) begin
            check(1'b0, "frame sent with none expected");
          end else begin
            frame = expected.pop_front();
            frames_checked++;
            if ((frame.opcode == 1) && (current.size() > 43) && current[43][1]) frames_with_last++;
            sent_opcodes.push_back(frame.opcode);
            check(current.size() == frame.bytes.size(), $sformatf(
                  "frame of %0d bytes, expected %0d", current.size(), frame.bytes.size()));
            for (int i = 0; i < current.size() && i < frame.bytes.size(); i++) begin
              if (current[i] != frame.bytes[i]) begin
                check(1'b0, $sformatf(
                      "opcode %0d byte %0d is %02x, expected %02x",
                      frame.opcode,
                      i,
                      current[i],
                      frame.bytes[i]
                      ));
                break;
              end
            end
            check(stat == (STATS'(1) << (int'(ST_TX_DATA) + frame.opcode - 1)), $sformatf(
                  "statistics pulse %h at tlast of opcode %0d", stat, frame.opcode));
          end
          current = {};
        end else begin
          check(stat == '0, "statistics pulse before tlast");
        end
      end else begin
        check(stat == '0, "statistics pulse without a tlast handshake");
      end
    end
  endtask

  // The models share the expected queue, so they run in one process in a
  // fixed order.
  always @(posedge clk) begin
    mac_model();
    control_model();
    segment_model();
  end

  // SEQUENCE HELPERS
  task automatic wait_idle();
    int limit;
    limit = 0;
    while ((ctl_requests.size() > 0) || (seg_requests.size() > 0) || ctl_valid || seg_valid
           || (expected.size() > 0) || tvalid) begin
      @(posedge clk);
      limit++;
      if (limit > DRAIN_LIMIT) begin
        check(1'b0, "traffic did not drain");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Average spacing of frame starts from the second frame on, in cycles.
  function automatic real start_period(input int first);
    if (frame_starts.size() < first + 2) return 0.0;
    return real'(frame_starts[frame_starts.size()-1] - frame_starts[first])
        / real'(frame_starts.size() - 1 - first);
  endfunction

  task automatic check_pacing(input logic [15:0] rate, input int len, input int frames);
    real bus_period;
    real expected_period;
    real period;
    gcfg.pace_rate = rate;
    ready_mode = 0;
    ctl_gap_max = 0;
    seg_gap_max = 0;
    repeat (5000) @(posedge clk);
    frame_starts = {};
    for (int i = 0; i < frames; i++) begin
      seg_requests.push_back(random_seg(len));
    end
    wait_idle();
    // Back-to-back frames need at least seven cycles, because the next header
    // is prepared only once the current one has been sent.
    expected_period = real'(len + 64 + 24) * 256.0 / real'(rate);
    bus_period = real'(4 + (len + 15) / 16);
    if (bus_period < 7.0) bus_period = 7.0;
    if (expected_period < bus_period) expected_period = bus_period;
    period = start_period(frames / 2);
    $display("pacer rate %h: %0d-byte frames every %0.2f cycles, expected %0.2f", rate, len,
             period, expected_period);
    check(
        (period > expected_period - 1.5) && (period < expected_period + 1.5), $sformatf(
        "rate %h, %0d-byte frames every %f cycles, expected %f", rate, len, period, expected_period
        ));
  endtask

  // TEST SEQUENCE
  initial begin
    int passed_before;
    wait (run);
    passed = 0;
    failed = 0;
    frames_checked = 0;
    frames_with_last = 0;
    cycle = 0;
    ready_mode = 0;
    ready_budget = 0;
    ctl_gap_max = 0;
    seg_gap_max = 0;
    ctl_valid = 1'b0;
    seg_valid = 1'b0;
    tready = 1'b1;
    last_ok = '1;
    last_ok_random = 1'b0;
    grp_stop = '0;
    randomize_config();
    // A falling edge is made even when the random start value was already low
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every opcode once, with odd flags and bitmaps that must be cleaned
    for (int op = 3; op <= 6; op++) begin
      ctl_requests.push_back(random_ctl(op));
    end
    if (SOURCE) begin
      seg_requests.push_back(random_seg(0));
      seg_requests.push_back(random_seg(1));
      seg_requests.push_back(random_seg(15));
      seg_requests.push_back(random_seg(16));
      seg_requests.push_back(random_seg(17));
      seg_requests.push_back(random_seg(4095));
      seg_requests.push_back(random_seg(SEG_BYTES_MAX));
    end
    wait_idle();

    // A control request raised during a long segment goes before the next one
    if (SOURCE) begin
      sent_opcodes = {};
      for (int i = 0; i < 2; i++) begin
        seg_request_t request;
        request = random_seg(SEG_BYTES_MAX);
        request.repair = 1'b0;
        seg_requests.push_back(request);
      end
      while (!(tvalid)) @(posedge clk);
      repeat (60) @(posedge clk);
      ctl_requests.push_back(random_ctl(5));
      wait_idle();
      check(
          sent_opcodes.size() == 3 && sent_opcodes[0] == 1 && sent_opcodes[1] == 5
            && sent_opcodes[2] == 1,
          "control frame did not take the next frame boundary");
    end

    // Random traffic, backpressure and configuration writes
    last_ok_random = 1'b1;
    for (int round = 0; round < 8; round++) begin
      ready_mode  = round % 4;
      ctl_gap_max = (round < 4) ? 0 : 20;
      seg_gap_max = (round < 4) ? 0 : 30;
      for (int i = 0; i < 60; i++) begin
        ctl_requests.push_back(random_ctl(random_ctl_opcode()));
        if (SOURCE && (i % 2 == 0)) begin
          seg_requests.push_back(random_seg(random_len()));
        end
      end
      while ((ctl_requests.size() > 0) || (seg_requests.size() > 0)) begin
        @(negedge clk);
        if ($urandom_range(20) == 0) change_some_config();
      end
      wait_idle();
    end

    last_ok_random = 1'b0;
    last_ok = '1;

    // LAST only while the tail unit allows it, and never on a REPAIR
    if (SOURCE) begin
      frames_with_last = 0;
      for (int round = 0; round < 8; round++) begin
        seg_request_t request;
        request = random_seg(random_len());
        request.last = 1'b1;
        request.repair = round >= 6;
        @(negedge clk);
        last_ok[request.group] = 1'(round % 2);
        seg_requests.push_back(request);
        wait_idle();
      end
      check(frames_with_last == 3, $sformatf(
            "%0d of 3 DATA frames allowed LAST carried it", frames_with_last));
      last_ok = '1;

      // A stopped group's frames that have not started are withdrawn. The MAC
      // holds tready low, so the first frame's header waits on the bus and the
      // second, picked behind it, has no beat out. The first frame is short,
      // so that the second is picked while the first still has beats to issue.
      for (int round = 0; round < 6; round++) begin
        seg_request_t first;
        seg_request_t second;
        int stop_group;
        int sent_before;
        int limit;
        bit withdraw;
        ready_mode  = 4;
        seg_gap_max = 0;
        repeat (4) @(posedge clk);
        first = random_seg($urandom_range(48, 1));
        second = random_seg(random_len());
        stop_group = first.group;
        withdraw = (round % 2) == 0;
        second.group = withdraw ? stop_group : (stop_group + 1) % GROUPS;
        sent_before = frames_checked;
        seg_requests.push_back(first);
        seg_requests.push_back(second);
        limit = 0;
        while (((seg_requests.size() > 0) || seg_valid || !tvalid) && (limit < 1000)) begin
          @(posedge clk);
          limit++;
        end
        repeat ($urandom_range(20, 4)) @(posedge clk);
        check(expected.size() == 2, "both frames handed over before the stop");
        @(negedge clk);
        grp_stop[stop_group] = 1'b1;
        if (withdraw && (expected.size() == 2)) begin
          expected.delete(1);
          slot_withdrawn[slots_in_order[1]] = 1'b1;
        end
        @(negedge clk);
        grp_stop = '0;
        repeat ($urandom_range(6)) @(negedge clk);
        ready_mode = round % 4;
        wait_idle();
        check(frames_checked - sent_before == (withdraw ? 1 : 2), $sformatf(
              "%0d frames sent around a stop, expected %0d",
              frames_checked - sent_before,
              withdraw ? 1 : 2
              ));
        check(no_slot_busy(), "every slot returned after a stop");
      end
      ready_mode = 0;

      // A frame whose header beats already wait behind the tail of the frame
      // before it has not started on the MAC, so a stop withdraws it. Once
      // its first beat is offered it is sent whole. The MAC takes all but
      // the last one or two beats of the first frame, or all of them.
      for (int round = 0; round < 9; round++) begin
        seg_request_t first;
        seg_request_t second;
        logic [15:0] pace_rate;
        int first_beats;
        int beats_left;
        int stop_group;
        int sent_before;
        int limit;
        bit withdraw;
        pace_rate = gcfg.pace_rate;
        gcfg.pace_rate = 16'hffff;
        ready_budget = 0;
        ready_mode = 5;
        seg_gap_max = 0;
        repeat (4) @(posedge clk);
        first = random_seg($urandom_range(48, 1));
        second = random_seg(random_len());
        first_beats = 4 + (first.len + 15) / 16;
        beats_left = round % 3;
        stop_group = (first.group + 1 + (round / 3)) % GROUPS;
        second.group = stop_group;
        withdraw = beats_left != 0;
        sent_before = frames_checked;
        seg_requests.push_back(first);
        seg_requests.push_back(second);
        limit = 0;
        while (((seg_requests.size() > 0) || seg_valid || !tvalid) && (limit < 1000)) begin
          @(posedge clk);
          limit++;
        end
        check(expected.size() == 2, "both frames handed over before the MAC moves");
        ready_budget = first_beats - beats_left;
        limit = 0;
        while ((ready_budget > 0) && (limit < 1000)) begin
          @(posedge clk);
          limit++;
        end
        repeat ($urandom_range(12, 6)) @(posedge clk);
        check(!withdraw || u_dut.gen_active_q, "second frame not started behind the first");
        check(tvalid, "nothing offered to the MAC before the stop");
        @(negedge clk);
        grp_stop[stop_group] = 1'b1;
        // The first frame may have given its slot back already, so the
        // second's is the last one handed over
        if (withdraw && (expected.size() == 2)) begin
          expected.delete(1);
          slot_withdrawn[slots_in_order[$]] = 1'b1;
        end
        @(negedge clk);
        grp_stop = '0;
        repeat ($urandom_range(6)) @(negedge clk);
        ready_mode = round % 4;
        wait_idle();
        check(frames_checked - sent_before == (withdraw ? 1 : 2), $sformatf(
              "%0d frames sent around a late stop, expected %0d",
              frames_checked - sent_before,
              withdraw ? 1 : 2
              ));
        check(no_slot_busy(), "every slot returned after a late stop");
        gcfg.pace_rate = pace_rate;
      end
      ready_mode = 0;
    end

    // STOP AT THE FIRST BEAT
    // A lone control frame is stopped in the cycle before its first beat is
    // offered, which withdraws it, or in the cycle that beat is first
    // offered, which is too late because the frame has started.
    ready_mode = 0;
    ctl_gap_max = 0;
    gcfg.pace_rate = 16'hffff;
    for (int round = 0; round < 8; round++) begin
      tx_ctl_t request;
      int sent_before;
      int limit;
      bit withdraw;
      bit stopped;
      withdraw = (round % 2) == 0;
      request = random_ctl(random_ctl_opcode());
      sent_before = frames_checked;
      stopped = 1'b0;
      ctl_requests.push_back(request);
      limit = 0;
      while (!stopped && (limit < 100)) begin
        @(negedge clk);
        limit++;
        if (withdraw ? (!tvalid && u_dut.ret_valid_q) : (tvalid && !u_dut.gen_shown_q)) begin
          grp_stop[request.group] = 1'b1;
          stopped = 1'b1;
          if (withdraw && (expected.size() == 1)) expected.delete(0);
        end
      end
      check(stopped, "no cycle found to stop the frame in");
      @(negedge clk);
      check(withdraw ? !tvalid : tvalid,
            withdraw ? "first beat offered after the stop"
            : "tvalid dropped after the first beat was offered");
      grp_stop = '0;
      wait_idle();
      check(frames_checked - sent_before == (withdraw ? 0 : 1), $sformatf(
            "%0d frames sent after a stop %s the first beat, expected %0d",
            frames_checked - sent_before,
            withdraw ? "before" : "at",
            withdraw ? 0 : 1
            ));
    end

    // Minimum frames back to back
    ready_mode = 0;
    ctl_gap_max = 0;
    gcfg.pace_rate = 16'hffff;
    frame_starts = {};
    for (int i = 0; i < 64; i++) begin
      ctl_requests.push_back(random_ctl(random_ctl_opcode()));
    end
    wait_idle();
    check(start_period(0) <= 7.0, $sformatf(
          "minimum frames every %f cycles, expected at most 7", start_period(0)));

    // Pacer
    if (SOURCE) begin
      check_pacing(16'h0800, SEG_BYTES_MAX, 12);
      check_pacing(16'h0ce4, SEG_BYTES_MAX, 20);
      check_pacing(16'h0200, 0, 160);
      check_pacing(16'h0ce4, 0, 40);
      check_pacing(16'h4000, SEG_BYTES_MAX, 8);
      gcfg.pace_rate = 16'hffff;
    end

    // Reset in the middle of a frame, then a request in the first cycle after it
    ready_mode = 2;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 6; i++) begin
        ctl_requests.push_back(random_ctl(random_ctl_opcode()));
        if (SOURCE) seg_requests.push_back(random_seg(random_len()));
      end
      while (!(tvalid)) @(posedge clk);
      repeat ($urandom_range(40)) @(posedge clk);
      ctl_requests = {};
      seg_requests = {};
      apply_reset();
      passed_before = passed;
      ctl_requests.push_back(random_ctl(4));
      repeat (3) @(negedge clk);
      check(!ctl_valid && (expected.size() == 1),
            "request in the first cycle after reset was not taken");
      wait_idle();
      check(passed > passed_before, "no frame after reset");
    end

    $display("%0d frames checked", frames_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
