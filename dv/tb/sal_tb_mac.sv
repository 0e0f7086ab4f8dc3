// MAC model of one node port at 10 Gb/s.
module sal_tb_mac
  import sal_pkg::*;
  import sal_tb_pkg::*;
#(
  parameter int unsigned NODE = 0
) (
  input  logic              clk,
  input  logic              rst_n,

  output logic [DATA_W-1:0] mac_sal_tdata,
  output logic [KEEP_W-1:0] mac_sal_tkeep,
  output logic              mac_sal_tvalid,
  output logic              mac_sal_tlast,
  output logic              mac_sal_tuser,

  input  logic [DATA_W-1:0] sal_mac_tdata,
  input  logic [KEEP_W-1:0] sal_mac_tkeep,
  input  logic              sal_mac_tvalid,
  input  logic              sal_mac_tlast,
  output logic              mac_sal_tready
);

  // INTO THE NODE
  sal_tb_frame     rx_frame;
  longint unsigned rx_start;
  int unsigned     rx_beat;
  int              rx_credit;

  initial begin
    mac_sal_tvalid = 1'b0;
    mac_sal_tlast = 1'b0;
    mac_sal_tuser = 1'b0;
    mac_sal_tkeep = '0;
    mac_sal_tdata = '0;
    rx_credit = 0;
  end

  always @(posedge clk) begin
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    int unsigned       first;
    bit                last;

    if (rx_credit < int'(LINE_CREDIT_PER_CYCLE)) rx_credit += int'(LINE_CREDIT_PER_CYCLE);
    if (rx_frame == null && rx_credit >= 0 && network != null) begin
      rx_frame = network.next_for(int'(NODE));
      if (rx_frame != null) begin
        rx_beat = 0;
        rx_start = cycle;
        rx_credit -= int'((rx_frame.size() + WIRE_OVERHEAD_BYTES) * LINE_COST_PER_BYTE);
      end
    end

    if (rx_frame == null) begin
      mac_sal_tvalid <= 1'b0;
      mac_sal_tlast <= 1'b0;
      mac_sal_tuser <= 1'b0;
    end else begin
      first = rx_beat * KEEP_W;
      data = '0;
      keep = '0;
      for (int unsigned i = 0; i < KEEP_W; i++) begin
        if (first + i < rx_frame.size()) begin
          data[8*i+:8] = rx_frame.bytes[first+i];
          keep[i] = 1'b1;
        end
      end
      last = first + KEEP_W >= rx_frame.size();
      if (int'(rx_beat) == rx_frame.short_keep_beat && !last) keep[KEEP_W-1] = 1'b0;
      mac_sal_tvalid <= 1'b1;
      mac_sal_tdata <= data;
      mac_sal_tkeep <= keep;
      mac_sal_tlast <= last;
      mac_sal_tuser <= last && rx_frame.bad_status;
      rx_beat++;
      if (last) begin
        model.on_deliver(NODE, rx_frame, rx_start);
        rx_frame = null;
      end
    end
  end

  // FROM THE NODE
  sal_tb_frame     tx_frame;
  sal_tb_random    tx_random;
  longint unsigned tx_start;
  longint unsigned tx_offer;
  bit              tx_offered;
  int unsigned     tx_beats;
  int              tx_credit;
  logic            tx_valid_q;
  logic            tx_ready_q;
  logic [DATA_W-1:0] tx_data_q;
  logic [KEEP_W-1:0] tx_keep_q;
  logic            tx_last_q;

  initial begin
    mac_sal_tready = 1'b0;
    tx_credit = 0;
    tx_valid_q = 1'b0;
    tx_ready_q = 1'b0;
    tx_offered = 1'b0;
    tx_random = new(64'(NODE) * 64'd7919 + 64'd17);
  end

  bit reset_edge_seen = 1'b0;

  always @(posedge clk) reset_edge_seen <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Checked from the second clock edge of the run, as in the memory model
      if (reset_edge_seen && sal_mac_tvalid) fail($sformatf("node %0d drives sal_mac_tvalid in reset", NODE));
      tx_frame = null;
      tx_offered = 1'b0;
    end else begin
      if (tx_frame != null && !sal_mac_tvalid) begin
        fail($sformatf("node %0d drops sal_mac_tvalid inside a frame", NODE));
      end
      if (tx_valid_q && !tx_ready_q && (!sal_mac_tvalid || sal_mac_tdata != tx_data_q ||
          sal_mac_tkeep != tx_keep_q || sal_mac_tlast != tx_last_q)) begin
        fail($sformatf("node %0d changes the MAC transmit beat while tready is low", NODE));
      end
      // A frame has started once its first beat is offered
      if (sal_mac_tvalid && tx_frame == null && !tx_offered) begin
        tx_offer = cycle;
        tx_offered = 1'b1;
      end
      if (sal_mac_tvalid && mac_sal_tready) begin
        if (tx_frame == null) begin
          tx_frame = new();
          tx_frame.src_node = int'(NODE);
          tx_frame.offer_cycle = tx_offer;
          tx_offered = 1'b0;
          tx_start = cycle;
          tx_beats = 0;
        end
        tx_beats++;
        tx_credit -= int'(KEEP_W * LINE_COST_PER_BYTE);
        if (!sal_mac_tlast && sal_mac_tkeep != '1) begin
          fail($sformatf("node %0d sends a partial tkeep before tlast", NODE));
        end
        if (sal_mac_tlast && (sal_mac_tkeep == '0 || ((sal_mac_tkeep + 1'b1) & sal_mac_tkeep) != '0)) begin
          fail($sformatf("node %0d ends a frame with tkeep 0x%04x", NODE, sal_mac_tkeep));
        end
        for (int i = 0; i < KEEP_W; i++) begin
          if (sal_mac_tkeep[i]) tx_frame.bytes.push_back(sal_mac_tdata[8*i+:8]);
        end
        if (sal_mac_tlast) begin
          tx_credit -= int'((tx_frame.size() + WIRE_OVERHEAD_BYTES) * LINE_COST_PER_BYTE) -
                       int'(tx_beats * KEEP_W * LINE_COST_PER_BYTE);
          model.on_send(NODE, tx_frame, tx_start);
          pcap.write(tx_frame, cycle);
          network.send(int'(NODE), tx_frame);
          tx_frame = null;
        end
      end
    end
    tx_valid_q <= sal_mac_tvalid;
    tx_ready_q <= mac_sal_tready;
    tx_data_q <= sal_mac_tdata;
    tx_keep_q <= sal_mac_tkeep;
    tx_last_q <= sal_mac_tlast;
    if (tx_credit < int'(LINE_CREDIT_PER_CYCLE)) tx_credit += int'(LINE_CREDIT_PER_CYCLE);
    mac_sal_tready <= tx_credit >= 0 && tx_random.percent(mac_ready_percent[NODE]);
  end

endmodule
