// AXI4 host-memory model with random latency, backpressure and error injection.
module tb_dma_axi_mem
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ AXI_ID_W-1:0] awid,
    input  logic [   ADDR_W-1:0] awaddr,
    input  logic [AXI_LEN_W-1:0] awlen,
    input  logic [          2:0] awsize,
    input  logic [          1:0] awburst,
    input  logic                 awvalid,
    output logic                 awready,
    input  logic [   DATA_W-1:0] wdata,
    input  logic [   KEEP_W-1:0] wstrb,
    input  logic                 wlast,
    input  logic                 wvalid,
    output logic                 wready,
    output logic [ AXI_ID_W-1:0] bid,
    output logic [          1:0] bresp,
    output logic                 bvalid,
    input  logic                 bready,

    input  logic [ AXI_ID_W-1:0] arid,
    input  logic [   ADDR_W-1:0] araddr,
    input  logic [AXI_LEN_W-1:0] arlen,
    input  logic [          2:0] arsize,
    input  logic [          1:0] arburst,
    input  logic                 arvalid,
    output logic                 arready,
    output logic [ AXI_ID_W-1:0] rid,
    output logic [   DATA_W-1:0] rdata,
    output logic [          1:0] rresp,
    output logic                 rlast,
    output logic                 rvalid,
    input  logic                 rready
);

  localparam int unsigned WORD_W = ADDR_W - 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned ERRORS_SHOWN = 50;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    word_t               word;
    logic [8:0]          beats;
    logic [8:0]          beat;
    logic [63:0]         ready_cycle;
    logic                error;
  } burst_t;

  // KNOBS
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_gap_pct = 20;
  int unsigned b_gap_pct = 20;
  int unsigned latency_min = 2;
  int unsigned latency_max = 40;
  int unsigned r_error_pct = 0;
  logic [GROUPS-1:0] r_error_ids = '1;
  int unsigned b_error_pct = 0;
  // Every write burst that starts in [b_fail_low, b_fail_high) is answered SLVERR
  logic [ADDR_W-1:0] b_fail_low = '0;
  logic [ADDR_W-1:0] b_fail_high = '0;

  // One read burst at this address fails, and later bursts of its ID wait
  // r_fail_hold cycles behind it
  logic [ADDR_W-1:0] r_fail_addr = '0;
  bit r_fail_armed = 1'b0;
  int unsigned r_fail_hold = 0;

  // STATE
  logic [DATA_W-1:0] memory[word_t];
  burst_t read_queue[GROUPS][$];
  burst_t write_queue[$];
  burst_t response_queue[$];
  logic [63:0] r_hold_until[GROUPS] = '{default: '0};
  logic [63:0] cycle = 0;
  int unsigned protocol_errors = 0;
  int unsigned reads_open = 0;
  int unsigned writes_open = 0;

  // CONTENT
  function automatic logic [DATA_W-1:0] fill(word_t word);
    logic [DATA_W-1:0] data;
    for (int lane = 0; lane < 4; lane++) begin
      logic [31:0] mix;
      mix = word[31:0] * 32'h9E37_79B1 + word[WORD_W-1:32] * 32'h85EB_CA6B + lane * 32'hC2B2_AE35;
      mix = mix ^ (mix >> 15);
      mix = mix * 32'h27D4_EB2F;
      data[32*lane+:32] = mix ^ (mix >> 13);
    end
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] read_word(word_t word);
    if (memory.exists(word)) begin
      return memory[word];
    end
    return fill(word);
  endfunction

  function automatic void write_word(word_t word, logic [DATA_W-1:0] data, logic [KEEP_W-1:0] strb);
    logic [DATA_W-1:0] old;
    old = read_word(word);
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      if (strb[byte_index]) begin
        old[8*byte_index+:8] = data[8*byte_index+:8];
      end
    end
    memory[word] = old;
  endfunction

  function automatic logic [7:0] read_byte(logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    data = read_word(addr[ADDR_W-1:4]);
    return data[8*addr[3:0]+:8];
  endfunction

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [63:0] latency();
    return 64'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    if (protocol_errors <= ERRORS_SHOWN) begin
      $error("axi memory: %s", message);
    end else if (protocol_errors == ERRORS_SHOWN + 1) begin
      $display("axi memory: further protocol errors are counted but not shown");
    end
  endfunction

  function automatic void check_burst(string channel, logic [ADDR_W-1:0] addr,
                                      logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    if (size != 3'd4 || burst != 2'b01) begin
      protocol_error($sformatf("%s size %0d burst %0d", channel, size, burst));
    end
    if (addr[3:0] != 4'h0) begin
      protocol_error($sformatf("%s address %h not 16-byte aligned", channel, addr));
    end
    if ({1'b0, addr[11:0]} + 13'(16 * (int'(len) + 1)) > 13'h1000) begin
      protocol_error($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1
                     ));
    end
  endfunction

  function automatic void reset_model();
    for (int id = 0; id < GROUPS; id++) begin
      read_queue[id].delete();
      r_hold_until[id] = '0;
    end
    write_queue.delete();
    response_queue.delete();
    reads_open  = 0;
    writes_open = 0;
  endfunction

  // READ CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      burst_t burst;
      bit     send;
      int     choices[$];

      cycle <= cycle + 1;
      choices.delete();

      if (arvalid && arready) begin
        check_burst("AR", araddr, arlen, arsize, arburst);
        burst.id = arid;
        burst.word = araddr[ADDR_W-1:4];
        burst.beats = 9'(int'(arlen) + 1);
        burst.beat = '0;
        burst.ready_cycle = cycle + latency();
        burst.error = r_error_ids[arid] && draw(r_error_pct);
        if (burst.ready_cycle < r_hold_until[arid]) begin
          burst.ready_cycle = r_hold_until[arid];
        end
        if (r_fail_armed && araddr == r_fail_addr) begin
          burst.error = 1'b1;
          r_fail_armed = 1'b0;
          r_hold_until[arid] = burst.ready_cycle + 64'(r_fail_hold);
        end
        read_queue[arid].push_back(burst);
        reads_open++;
      end
      arready <= draw(ar_ready_pct);

      send = !rvalid;
      if (rvalid && rready) begin
        burst = read_queue[rid][0];
        burst.beat++;
        if (burst.beat == burst.beats) begin
          void'(read_queue[rid].pop_front());
          reads_open--;
        end else begin
          read_queue[rid][0] = burst;
        end
        send = 1'b1;
      end

      if (send) begin
        rvalid <= 1'b0;
        for (int id = 0; id < GROUPS; id++) begin
          if (read_queue[id].size() != 0 && read_queue[id][0].ready_cycle <= cycle) begin
            choices.push_back(id);
          end
        end
        if (choices.size() != 0 && !draw(r_gap_pct)) begin
          int id;
          id = choices[$urandom_range(choices.size()-1)];
          burst = read_queue[id][0];
          rvalid <= 1'b1;
          rid    <= AXI_ID_W'(id);
          rdata  <= read_word(burst.word + word_t'(burst.beat));
          rresp  <= burst.error ? RESP_SLVERR : RESP_OKAY;
          rlast  <= burst.beat + 1'b1 == burst.beats;
        end
      end
    end
  end

  // WRITE CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      burst_t burst;

      // The block promises never to present W data ahead of its address
      if (wvalid && write_queue.size() == 0 && !awvalid) begin
        protocol_error("WVALID without a write address issued or queued");
      end

      if (wvalid && wready) begin
        burst = write_queue[0];
        if (!burst.error) begin
          write_word(burst.word + word_t'(burst.beat), wdata, wstrb);
        end
        if (wlast != (burst.beat + 1'b1 == burst.beats)) begin
          protocol_error($sformatf("WLAST %0d on beat %0d of %0d", wlast, burst.beat, burst.beats));
        end
        burst.beat++;
        if (burst.beat == burst.beats) begin
          void'(write_queue.pop_front());
          burst.ready_cycle = cycle + latency();
          response_queue.push_back(burst);
        end else begin
          write_queue[0] = burst;
        end
      end

      if (awvalid && awready) begin
        check_burst("AW", awaddr, awlen, awsize, awburst);
        burst.id = awid;
        burst.word = awaddr[ADDR_W-1:4];
        burst.beats = 9'(int'(awlen) + 1);
        burst.beat = '0;
        burst.ready_cycle = '0;
        burst.error = draw(b_error_pct) || (awaddr >= b_fail_low && awaddr < b_fail_high);
        write_queue.push_back(burst);
        writes_open++;
      end
      awready <= draw(aw_ready_pct);
      wready  <= write_queue.size() != 0 && draw(w_ready_pct);

      if (bvalid && bready) begin
        void'(response_queue.pop_front());
        writes_open--;
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (response_queue.size() != 0 && response_queue[0].ready_cycle <= cycle && !draw(
                b_gap_pct
            )) begin
          bvalid <= 1'b1;
          bid    <= response_queue[0].id;
          bresp  <= response_queue[0].error ? RESP_SLVERR : RESP_OKAY;
        end
      end
    end
  end

endmodule
