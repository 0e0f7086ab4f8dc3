// Tag table and beat stage of the host DMA source read path.
module sal_dma_read_tags
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // TAG ALLOCATION
    input  logic                                   issue_tags_valid,
    input  group_t                                 issue_tags_group,
    input  tx_slot_t                               issue_tags_slot,
    input  logic      [$clog2(BURSTS_PER_SEG)-1:0] issue_tags_burst,
    output logic                                   tags_issue_free,
    output logic                                   tags_issue_spare,
    output logic      [             READS_MAX-1:0] tags_valid,
    output inflight_t [                GROUPS-1:0] tags_sched_inflight,

    // AXI READ DATA
    input  logic [AXI_ID_W-1:0] mem_dma_rid,
    input  logic [  DATA_W-1:0] mem_dma_rdata,
    input  logic [         1:0] mem_dma_rresp,
    input  logic                mem_dma_rlast,
    input  logic                mem_dma_rvalid,
    output logic                dma_mem_rready,

    // BEAT STAGE
    output logic     beat_valid,
    output logic     beat_hit,
    output logic     beat_take,
    output logic     beat_error,
    output logic     beat_error_first,  // first failed beat of its burst
    output logic     beat_burst_done,
    output group_t   beat_group,
    output tx_slot_t beat_slot,

    // TRANSMIT BUFFER
    output logic                  dma_buf_wr_en,
    output block_addr_t           dma_buf_wr_addr,
    output logic [    DATA_W-1:0] dma_buf_wr_data
);

  localparam int unsigned BURST_W = $clog2(BURSTS_PER_SEG);
  localparam int unsigned TAGS = READS_MAX;
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned SEQ_W = $clog2(READS_MAX);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned USED_W = $clog2(TAGS + 1);
  localparam int unsigned TAGS_RESERVED = 4;  // kept for groups that hold no tag

  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // TAG TABLE
  logic      [    TAGS-1:0] tag_valid_q;
  logic      [    TAGS-1:0] tag_error_q;  // burst already counted in error
  group_t    [    TAGS-1:0] tag_group_q;
  seq_t      [    TAGS-1:0] tag_seq_q;
  tx_slot_t  [    TAGS-1:0] tag_slot_q;
  burst_t    [    TAGS-1:0] tag_burst_q;
  beat_t     [    TAGS-1:0] tag_beat_q;
  logic      [    TAGS-1:0] tag_next_q;
  logic                     alloc_next;
  logic      [    TAGS-1:0] tag_hit;
  logic                     tag_free_any;
  logic      [   TAG_W-1:0] tag_free;
  logic      [  USED_W-1:0] tags_used_q;

  // GROUP COUNTERS
  seq_t      [  GROUPS-1:0] group_issue_seq_q;
  seq_t      [  GROUPS-1:0] group_return_seq_q;
  inflight_t [  GROUPS-1:0] group_inflight_q;

  // BEAT STAGE
  logic                     read_take;
  logic                     beat_valid_q;
  logic      [AXI_ID_W-1:0] beat_id_q;
  logic      [  DATA_W-1:0] beat_data_q;
  logic                     beat_error_q;
  logic                     beat_last_q;
  logic                     burst_done;
  tx_slot_t                 hit_slot;
  burst_t                   hit_burst;
  beat_t                    hit_beat;
  logic                     buf_wr_en_q;

  // FREE TAG
  always_comb begin
    tag_free_any = 1'b0;
    tag_free     = '0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      if (!tag_valid_q[tag]) begin
        tag_free_any = 1'b1;
        tag_free     = TAG_W'(tag);
      end
    end
  end

  assign tags_issue_free = tag_free_any;
  assign tags_valid = tag_valid_q;

  // TAGS IN USE
  // A group that already holds a tag takes another only while more than
  // TAGS_RESERVED are free. One group with slow reads then cannot hold every
  // tag, and each group that holds none can still start a read.
  sal_reg #(
      .WIDTH(USED_W)
  ) u_tags_used (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue_tags_valid ^ burst_done),
      .d    (issue_tags_valid ? tags_used_q + 1'b1 : tags_used_q - 1'b1),
      .q    (tags_used_q)
  );

  assign tags_issue_spare = tags_used_q < USED_W'(TAGS - TAGS_RESERVED);

  // READ DATA CAPTURE
  assign dma_mem_rready = running && (|tag_valid_q);
  assign read_take = mem_dma_rvalid && dma_mem_rready;

  sal_reg u_beat_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (read_take || beat_valid_q),
      .d    (read_take),
      .q    (beat_valid_q)
  );

  sal_reg_nr #(
      .WIDTH(AXI_ID_W + DATA_W + 2)
  ) u_beat (
      .clk(clk),
      .en (read_take),
      .d  ({mem_dma_rid, mem_dma_rdata, mem_dma_rresp[1], mem_dma_rlast}),
      .q  ({beat_id_q, beat_data_q, beat_error_q, beat_last_q})
  );

  // TAG LOOKUP
  // Bursts of one ID return in order, so the beat belongs to the tag whose
  // sequence number is the group's next to return. Every tag keeps that
  // compare in a flop, which leaves only the group compare on the path from
  // the beat register to the error report.
  assign beat_group = group_t'(beat_id_q);

  always_comb begin
    hit_slot  = '0;
    hit_burst = '0;
    hit_beat  = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      tag_hit[tag] = tag_valid_q[tag] && tag_next_q[tag] && (tag_group_q[tag] == beat_group);
      hit_slot |= tag_hit[tag] ? tag_slot_q[tag] : '0;
      hit_burst |= tag_hit[tag] ? tag_burst_q[tag] : '0;
      hit_beat |= tag_hit[tag] ? tag_beat_q[tag] : '0;
    end
  end

  assign beat_hit = |tag_hit;
  assign beat_take = beat_valid_q && beat_hit;
  assign burst_done = beat_take && beat_last_q;

  assign beat_valid = beat_valid_q;
  assign beat_error = beat_error_q;
  assign beat_error_first = beat_take && beat_error_q && !(|(tag_hit & tag_error_q));
  assign beat_burst_done = burst_done;
  assign beat_slot = hit_slot;

  // BUFFER WRITE
  block_addr_t buf_beat_addr;

  assign buf_beat_addr = {hit_slot, hit_burst, hit_beat};

  sal_reg u_buf_wr_en (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (beat_take || buf_wr_en_q),
      .d    (beat_take),
      .q    (buf_wr_en_q)
  );

  sal_reg_nr #(
      .WIDTH(BLOCK_ADDR_W + DATA_W)
  ) u_buf_wr (
      .clk(clk),
      .en (beat_take),
      .d  ({buf_beat_addr, beat_data_q}),
      .q  ({dma_buf_wr_addr, dma_buf_wr_data})
  );

  assign dma_buf_wr_en = buf_wr_en_q;

  // TAGS
  // A new tag is next when its group has returned every earlier burst,
  // counting a burst that ends in the allocation cycle.
  assign alloc_next = group_issue_seq_q[issue_tags_group]
      == group_return_seq_q[issue_tags_group]
      + seq_t'(burst_done && (beat_group == issue_tags_group));

  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    logic tag_alloc;
    logic tag_beat_step;
    logic tag_group_step;
    logic tag_step_next;

    assign tag_alloc = issue_tags_valid && (tag_free == TAG_W'(tag));
    assign tag_beat_step = beat_take && tag_hit[tag];
    assign tag_group_step = burst_done && (beat_group == tag_group_q[tag]);

    assign tag_step_next = tag_seq_q[tag] == group_return_seq_q[tag_group_q[tag]] + 1'b1;

    sal_reg u_next (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || tag_group_step),
        .d    (tag_alloc ? alloc_next : tag_step_next),
        .q    (tag_next_q[tag])
    );

    sal_reg u_valid (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || (burst_done && tag_hit[tag])),
        .d    (tag_alloc),
        .q    (tag_valid_q[tag])
    );

    sal_reg_nr #(
        .WIDTH(GROUP_W + SEQ_W + TX_SLOT_W + BURST_W)
    ) u_fields (
        .clk(clk),
        .en(tag_alloc),
        .d({
          issue_tags_group, group_issue_seq_q[issue_tags_group], issue_tags_slot, issue_tags_burst
        }),
        .q({tag_group_q[tag], tag_seq_q[tag], tag_slot_q[tag], tag_burst_q[tag]})
    );

    sal_reg #(
        .WIDTH(BEAT_W)
    ) u_beat_count (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || tag_beat_step),
        .d    (tag_alloc ? '0 : tag_beat_q[tag] + 1'b1),
        .q    (tag_beat_q[tag])
    );

    sal_reg u_error (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_alloc || (tag_beat_step && beat_error_q)),
        .d    (!tag_alloc),
        .q    (tag_error_q[tag])
    );
  end

  // GROUPS
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic group_issue;
    logic group_return;

    assign group_issue  = issue_tags_valid && (issue_tags_group == group_t'(group));
    assign group_return = burst_done && (beat_group == group_t'(group));

    sal_reg #(
        .WIDTH(SEQ_W)
    ) u_issue_seq (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_issue),
        .d    (group_issue_seq_q[group] + 1'b1),
        .q    (group_issue_seq_q[group])
    );

    sal_reg #(
        .WIDTH(SEQ_W)
    ) u_return_seq (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_return),
        .d    (group_return_seq_q[group] + 1'b1),
        .q    (group_return_seq_q[group])
    );

    sal_reg #(
        .WIDTH(INFLIGHT_W)
    ) u_inflight (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_issue ^ group_return),
        .d    (group_issue ? group_inflight_q[group] + 1'b1 : group_inflight_q[group] - 1'b1),
        .q    (group_inflight_q[group])
    );
  end

  assign tags_sched_inflight = group_inflight_q;

  // OKAY and EXOKAY differ only in bit 0
  logic unused_rresp;
  assign unused_rresp = mem_dma_rresp[0];

endmodule
