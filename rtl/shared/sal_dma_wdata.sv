// Write-data engine of the receiver DMA: payload beats from the buffer and completion records.
module sal_dma_wdata
  import sal_pkg::*;
#(
    parameter  int unsigned RECORD_W = 64,
    localparam int unsigned BURST_W  = $clog2(BURSTS_PER_SEG),
    localparam int unsigned BEAT_W   = $clog2(BURST_BEATS),
    localparam int unsigned TAIL_W   = $clog2(KEEP_W)
) (
    input logic clk,
    input logic rst_n,

    // BURST DESCRIPTORS IN AW ORDER
    input  logic                     desc_valid,
    output logic                     desc_ready,
    input  logic                     desc_record,
    input  logic                     desc_free,
    input  logic      [RECORD_W-1:0] desc_record_data,
    input  buf_slot_t                desc_slot,
    input  logic      [ BURST_W-1:0] desc_burst,
    input  logic      [  BEAT_W-1:0] desc_arlen,
    input  logic                     desc_seg_last,
    input  logic      [  TAIL_W-1:0] desc_tail,

    // RECEIVE BUFFER
    output logic                       dma_buf_rd_en,
    output block_addr_t                dma_buf_rd_addr,
    input  logic      [    DATA_W-1:0] buf_dma_rd_data,
    output logic                       wdata_free_valid,
    output buf_slot_t                  wdata_free_slot,

    // AXI WRITE DATA
    output logic [DATA_W-1:0] dma_mem_wdata,
    output logic [KEEP_W-1:0] dma_mem_wstrb,
    output logic              dma_mem_wlast,
    output logic              dma_mem_wvalid,
    input  logic              mem_dma_wready
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned PAYLOAD_INFO_W = BUF_SLOT_W + BURST_W + BEAT_W + 1 + TAIL_W;
  localparam int unsigned DESC_W = 2 + RECORD_W;
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned W_ENTRY_W = DATA_W + KEEP_W + 1;

  // DESCRIPTORS
  // A payload descriptor packs its fields into the low bits of the record field.
  // A free descriptor only returns the slot of a segment cut short, once the
  // bursts ahead of it have been read.
  logic                         head_valid;
  logic      [      DESC_W-1:0] head_desc;
  logic                         head_pop;
  logic      [DESC_COUNT_W-1:0] desc_count;
  logic                         head_record;
  logic                         head_free;
  logic      [    RECORD_W-1:0] head_record_data;
  buf_slot_t                    head_slot;
  logic      [     BURST_W-1:0] head_burst;
  logic      [      BEAT_W-1:0] head_arlen;
  logic                         head_seg_last;
  logic      [      TAIL_W-1:0] head_tail;
  logic      [    RECORD_W-1:0] desc_info;

  assign desc_info = desc_record ? desc_record_data :
      RECORD_W'({desc_slot, desc_burst, desc_arlen, desc_seg_last, desc_tail});

  sal_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_ready (desc_ready),
      .in_data  ({desc_record, desc_free, desc_info}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_desc),
      .count    (desc_count)
  );

  assign {head_record, head_free, head_record_data} = head_desc;
  assign {head_slot, head_burst, head_arlen, head_seg_last, head_tail} =
      head_record_data[PAYLOAD_INFO_W-1:0];

  // BEAT ISSUE
  // A beat is started only when the output queue has room for it and for the
  // beat still in the read stage, so buffer data is never lost to backpressure.
  logic                 w1_valid_q;
  logic                 w1_record_q;
  logic [ RECORD_W-1:0] w1_record_data_q;
  logic [   KEEP_W-1:0] w1_strb_q;
  logic                 w1_last_q;
  logic [   BEAT_W-1:0] beat_q;
  logic [W_COUNT_W-1:0] w_count;
  logic                 w_in_ready;
  logic                 beat_step;
  logic                 beat_final;
  logic [   KEEP_W-1:0] beat_strb;

  assign beat_step = head_valid && !head_free
      && ((W_COUNT_W + 1)'(w_count) + (W_COUNT_W + 1)'(w1_valid_q) < (W_COUNT_W + 1)'(W_DEPTH));
  assign beat_final = head_record || (beat_q == head_arlen);
  assign head_pop = (beat_step && beat_final) || (head_valid && head_free);

  always_comb begin
    beat_strb = '1;
    if (!head_record && head_seg_last && (beat_q == head_arlen) && (head_tail != '0)) begin
      beat_strb = ~({KEEP_W{1'b1}} << head_tail);
    end
  end

  sal_reg #(
      .WIDTH(BEAT_W)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (beat_step && !head_record),
      .d    (beat_final ? '0 : beat_q + 1'b1),
      .q    (beat_q)
  );

  assign dma_buf_rd_en = beat_step && !head_record;
  assign dma_buf_rd_addr = {head_slot, head_burst, beat_q};
  assign wdata_free_valid = (dma_buf_rd_en && beat_final && head_seg_last) || (head_valid && head_free);
  assign wdata_free_slot = head_slot;

  // READ STAGE
  sal_reg u_w1_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (beat_step || w1_valid_q),
      .d    (beat_step),
      .q    (w1_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(1 + KEEP_W + 1)
  ) u_w1_beat (
      .clk(clk),
      .en (beat_step),
      .d  ({head_record, beat_strb, beat_final}),
      .q  ({w1_record_q, w1_strb_q, w1_last_q})
  );

  sal_reg_nr #(
      .WIDTH(RECORD_W)
  ) u_w1_record (
      .clk(clk),
      .en (beat_step && head_record),
      .d  (head_record_data),
      .q  (w1_record_data_q)
  );

  // OUTPUT QUEUE
  logic [DATA_W-1:0]    w1_data;
  logic [W_ENTRY_W-1:0] w_out;
  logic                 w_out_last;

  assign w1_data = w1_record_q ? DATA_W'(w1_record_data_q) : buf_dma_rd_data;

  sal_fifo #(
      .WIDTH(W_ENTRY_W),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w1_valid_q),
      .in_ready (w_in_ready),
      .in_data  ({w1_data, w1_strb_q, w1_last_q}),
      .out_valid(dma_mem_wvalid),
      .out_ready(mem_dma_wready),
      .out_data (w_out),
      .count    (w_count)
  );

  // The queue's data slots are not reset, so WLAST is gated to stay known
  // while no beat is offered.
  assign {dma_mem_wdata, dma_mem_wstrb, w_out_last} = w_out;
  assign dma_mem_wlast = dma_mem_wvalid && w_out_last;

  logic unused_queue_state;
  assign unused_queue_state = ^{desc_count, w_in_ready};

endmodule
