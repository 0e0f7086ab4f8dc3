// Block allocation in the transmit buffer for the source read path.
module sal_dma_read_alloc
  import sal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input grp_cfg_t [GROUPS-1:0] regs_dma_grp_cfg,

    // JOB AT THE HEAD
    input  logic                     job_valid,
    input  group_t                   job_group,
    output logic                     alloc_fits,
    input  logic                     alloc_take,
    output tx_slot_t                 alloc_slot,
    output logic     [TX_SIZE_W-1:0] alloc_size,

    // FREES
    input  logic       [TX_SLOTS-1:0]                entry_free,
    output slot_list_t [TX_SLOTS-1:0]                entry_list,
    output logic       [TX_SLOTS-1:0][TX_SIZE_W-1:0] entry_size,
    output logic       [TX_SLOTS-1:0]                slot_used
);

  typedef logic [TX_SIZE_W-1:0] size_t;

  // SIZE OF EACH GROUP
  // Every group's slot count is registered from its SEG_LEN, so the head's
  // ready is a select of two bits and a flag. A SEG_LEN write reaches the size
  // a cycle after the length, and the setup cuts such a job to its block.
  size_t [GROUPS-1:0] group_size_q;

  function automatic size_t size_of(input len_t len);
    size_t size;
    size = '0;
    for (int count = 1; count < BLOCK_SLOTS; count++) begin
      if (len > len_t'(count * TX_SLOT_BYTES)) begin
        size = size_t'(count);
      end
    end
    return size;
  endfunction

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    size_t size_d;

    assign size_d = size_of(regs_dma_grp_cfg[group].seg_len);

    sal_reg #(
        .WIDTH(TX_SIZE_W)
    ) u_size (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (size_d != group_size_q[group]),
        .d    (size_d),
        .q    (group_size_q[group])
    );
  end

  // SLOT MAP
  logic [BLOCK_SLOTS-1:0] room;

  sal_slot_alloc #(
      .SLOTS  (TX_SLOTS),
      .COUNT_W(TX_SIZE_W)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .take       (alloc_take),
      .take_count (alloc_size),
      .take_entry (alloc_slot),
      .room       (room),
      .entry_free (entry_free),
      .entry_list (entry_list),
      .entry_count(entry_size),
      .slot_used  (slot_used)
  );

  // HEAD OF THE SCHEDULER
  // With no job offered the scheduler may start a pick once any slot is free.
  assign alloc_size = group_size_q[job_group];
  assign alloc_fits = room[job_valid ? alloc_size : '0];

endmodule
