// AXI4 host memory slave of one node, with protocol checks.
module sal_tb_mem
  import sal_pkg::*;
  import sal_tb_pkg::*;
#(
  parameter int unsigned NODE = 0
) (
  input  logic                 clk,
  input  logic                 rst_n,

  input  logic [AXI_ID_W-1:0]  awid,
  input  logic [ADDR_W-1:0]    awaddr,
  input  logic [AXI_LEN_W-1:0] awlen,
  input  logic [2:0]           awsize,
  input  logic [1:0]           awburst,
  input  logic                 awvalid,
  output logic                 awready,
  input  logic [DATA_W-1:0]    wdata,
  input  logic [KEEP_W-1:0]    wstrb,
  input  logic                 wlast,
  input  logic                 wvalid,
  output logic                 wready,
  output logic [AXI_ID_W-1:0]  bid,
  output logic [1:0]           bresp,
  output logic                 bvalid,
  input  logic                 bready,

  input  logic [AXI_ID_W-1:0]  arid,
  input  logic [ADDR_W-1:0]    araddr,
  input  logic [AXI_LEN_W-1:0] arlen,
  input  logic [2:0]           arsize,
  input  logic [1:0]           arburst,
  input  logic                 arvalid,
  output logic                 arready,
  output logic [AXI_ID_W-1:0]  rid,
  output logic [DATA_W-1:0]    rdata,
  output logic [1:0]           rresp,
  output logic                 rlast,
  output logic                 rvalid,
  input  logic                 rready
);

  sal_tb_memory    mem;
  sal_tb_random    random;
  sal_tb_burst     w_pending[$];
  sal_tb_burst     r_current;

  // previous cycle, for the stability checks
  logic                 aw_hold;
  logic [AXI_ID_W+ADDR_W+AXI_LEN_W+4:0] aw_last;
  logic                 w_hold;
  logic [DATA_W+KEEP_W:0] w_last;
  logic                 ar_hold;
  logic [AXI_ID_W+ADDR_W+AXI_LEN_W+4:0] ar_last;

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    rvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    aw_hold = 1'b0;
    w_hold = 1'b0;
    ar_hold = 1'b0;
    random = new(64'(NODE) * 64'd104729 + 64'd5);
  end

  function automatic bit burst_ok(input string channel, input logic [ADDR_W-1:0] addr,
                                  input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                  input logic [1:0] burst);
    checks++;
    if (size != 3'd4 || burst != 2'b01 || addr[3:0] != 4'h0) begin
      fail($sformatf("node %0d %s burst at 0x%012x with size %0d, type %0d", NODE, channel, addr, size,
                     burst));
      return 1'b0;
    end
    if (int'(addr[11:0]) + (int'(len) + 1) * 16 > 4096) begin
      fail($sformatf("node %0d %s burst at 0x%012x of %0d beats crosses 4 KiB", NODE, channel, addr,
                     int'(len) + 1));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned latency();
    return cycle + longint'(random.range(mem.latency_min, mem.latency_max));
  endfunction

  function automatic longint unsigned read_latency(input int unsigned id);
    if (!mem.id_latency_low.exists(id)) return latency();
    return cycle + longint'(random.range(mem.id_latency_low[id], mem.id_latency_high[id]));
  endfunction

  bit reset_edge_seen = 1'b0;

  always @(posedge clk) reset_edge_seen <= 1'b1;

  always @(posedge clk) begin
    sal_tb_burst burst;
    if (mem == null) mem = memory[NODE];

    if (!rst_n) begin
      // From a random start a reset that is already low at time zero reaches
      // the flops at the first clock edge, so checking starts at the second.
      // Later resets fall with an edge and are checked from their first.
      if (reset_edge_seen && (awvalid || wvalid || arvalid || bready || rready)) begin
        fail($sformatf("node %0d drives an AXI valid or ready in reset (aw %b w %b ar %b b %b r %b)", NODE,
                       awvalid, wvalid, arvalid, bready, rready));
      end
      if (mem != null) mem.reset();
      w_pending.delete();
      r_current = null;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      aw_hold <= 1'b0;
      w_hold <= 1'b0;
      ar_hold <= 1'b0;
    end else if (mem != null) begin

      // STABILITY
      if (aw_hold && (!awvalid || {awid, awaddr, awlen, awsize, awburst} != aw_last)) begin
        fail($sformatf("node %0d changes AW before awready", NODE));
      end
      if (w_hold && (!wvalid || {wdata, wstrb, wlast} != w_last)) begin
        fail($sformatf("node %0d changes W before wready", NODE));
      end
      if (ar_hold && (!arvalid || {arid, araddr, arlen, arsize, arburst} != ar_last)) begin
        fail($sformatf("node %0d changes AR before arready", NODE));
      end
      aw_hold <= awvalid && !awready;
      aw_last <= {awid, awaddr, awlen, awsize, awburst};
      w_hold <= wvalid && !wready;
      w_last <= {wdata, wstrb, wlast};
      ar_hold <= arvalid && !arready;
      ar_last <= {arid, araddr, arlen, arsize, arburst};

      // WRITE ADDRESS
      if (awvalid && awready) begin
        void'(burst_ok("write", awaddr, awlen, awsize, awburst));
        if (awid != '0) fail($sformatf("node %0d writes with AWID %0d", NODE, awid));
        model.on_write_address(NODE, awaddr, int'(awlen) + 1);
        burst = new();
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.id = int'(awid);
        burst.is_write = 1'b1;
        burst.resp = mem.response_for(awaddr, burst.beats * 16, 1'b1);
        mem.writes.push_back(burst);
        w_pending.push_back(burst);
        if (mem.writes.size() > WRITES_MAX) fail($sformatf("node %0d has over 16 writes open", NODE));
        if (mem.writes.size() > mem.peak_writes) mem.peak_writes = mem.writes.size();
      end

      // WRITE DATA
      if (wvalid && w_pending.size() == 0 && !awvalid) begin
        fail($sformatf("node %0d drives wvalid with no burst open", NODE));
      end
      if (wvalid && wready) begin
        if (w_pending.size() == 0) begin
          fail($sformatf("node %0d sends W before its AW", NODE));
        end else begin
          burst = w_pending[0];
          if (burst.resp == 2'b00) begin
            model.on_write_data(NODE, burst.addr + addr_t'(burst.done * 16), wdata, wstrb);
            mem.write_beat(burst.addr + addr_t'(burst.done * 16), wdata, wstrb);
          end
          if (wlast != (burst.done + 1 == burst.beats)) begin
            fail($sformatf("node %0d wlast on beat %0d of %0d", NODE, burst.done + 1, burst.beats));
          end
          burst.done++;
          if (burst.done == burst.beats) begin
            void'(w_pending.pop_front());
            burst.ready_cycle = latency();
            burst.data_done = 1'b1;
          end
        end
      end

      // WRITE RESPONSE, in order
      if (bvalid && bready) void'(mem.writes.pop_front());
      if (!bvalid || bready) begin
        if (mem.writes.size() != 0 && mem.writes[0].data_done && mem.writes[0].ready_cycle <= cycle &&
            !mem.write_response_hold && random.percent(mem.b_valid_percent)) begin
          bvalid <= 1'b1;
          bid <= 4'(mem.writes[0].id);
          bresp <= mem.writes[0].resp;
          mem.writes[0].ready_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // READ ADDRESS
      if (arvalid && arready) begin
        void'(burst_ok("read", araddr, arlen, arsize, arburst));
        model.on_read_address(NODE, araddr, int'(arlen) + 1, int'(arid));
        burst = new();
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.id = int'(arid);
        burst.resp = mem.response_for(araddr, burst.beats * 16, 1'b0);
        // An ARID answers in order, so a burst is never due before an open one of its ARID
        burst.ready_cycle = read_latency(int'(arid));
        foreach (mem.reads[i]) begin
          if (mem.reads[i].id == burst.id && mem.reads[i].ready_cycle > burst.ready_cycle) begin
            burst.ready_cycle = mem.reads[i].ready_cycle;
          end
        end
        mem.reads.push_back(burst);
        if (mem.reads.size() > READS_MAX) fail($sformatf("node %0d has over 16 reads open", NODE));
        if (mem.reads.size() > mem.peak_reads) mem.peak_reads = mem.reads.size();
        mem.note_read_id(int'(arid));
      end

      // READ DATA, in order per ID and interleaved across IDs
      if (rvalid && rready) begin
        // the group stops from the first beat answered in error
        if (r_current.done == 0 && r_current.resp != 2'b00) model.on_read_error(NODE, r_current.addr);
        r_current.done++;
        if (r_current.done == r_current.beats) begin
          foreach (mem.reads[i]) begin
            if (mem.reads[i] == r_current) begin
              mem.reads.delete(i);
              break;
            end
          end
          r_current = null;
        end
      end
      if (!rvalid || rready) begin
        if (r_current == null || random.percent(mem.interleave_percent)) begin
          sal_tb_burst heads[$];
          bit seen_id[1<<AXI_ID_W];
          heads.delete();
          foreach (seen_id[i]) seen_id[i] = 1'b0;
          foreach (mem.reads[i]) begin
            if (!seen_id[mem.reads[i].id]) begin
              seen_id[mem.reads[i].id] = 1'b1;
              if (mem.reads[i].ready_cycle <= cycle && !mem.read_hold_ids[mem.reads[i].id]) begin
                heads.push_back(mem.reads[i]);
              end
            end
          end
          if (heads.size() != 0) r_current = heads[random.range(0, heads.size() - 1)];
        end
        if (r_current != null && !mem.read_hold_ids[r_current.id] && random.percent(mem.r_valid_percent)) begin
          rvalid <= 1'b1;
          rid <= 4'(r_current.id);
          rresp <= r_current.resp;
          rdata <= r_current.resp == 2'b00 ? mem.read_beat(r_current.addr + addr_t'(r_current.done * 16))
                                           : unwritten_beat(r_current.addr);
          rlast <= r_current.done + 1 == r_current.beats;
        end else begin
          rvalid <= 1'b0;
          rlast <= 1'b0;
        end
      end

      awready <= random.percent(mem.aw_ready_percent);
      // W is taken only for a burst whose AW was accepted
      wready <= w_pending.size() != 0 && random.percent(mem.w_ready_percent);
      arready <= random.percent(mem.ar_ready_percent);
    end
  end

endmodule
