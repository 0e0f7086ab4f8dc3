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
    input  logic [TX_SLOTS-1:0]                entry_free,
    output logic [TX_SLOTS-1:0][TX_SIZE_W-1:0] entry_size,
    output logic [TX_SLOTS-1:0]                slot_used
);

  localparam int unsigned SIZES = 3;
  localparam logic [TX_SIZE_W-1:0] SIZE_ONE = TX_SIZE_W'(0);
  localparam logic [TX_SIZE_W-1:0] SIZE_PAIR = TX_SIZE_W'(1);
  localparam logic [TX_SIZE_W-1:0] SIZE_QUAD = TX_SIZE_W'(2);
  localparam int unsigned FIT_ONE = 0;
  localparam int unsigned FIT_PAIR = 1;
  localparam int unsigned FIT_QUAD = 2;
  localparam int unsigned PAIR_SLOTS = 2;

  typedef logic [TX_SIZE_W-1:0] size_t;

  // SIZE OF EACH GROUP
  // Every group's block size is registered from its SEG_LEN, so the head's
  // ready is a select of two bits and a flag. A SEG_LEN write reaches the size
  // a cycle after the length, and the setup cuts such a job to its block.
  size_t [GROUPS-1:0] group_size_q;

  function automatic size_t size_of(input len_t len);
    if (len > len_t'(PAIR_SLOTS * TX_SLOT_BYTES)) begin
      return SIZE_QUAD;
    end else if (len > len_t'(TX_SLOT_BYTES)) begin
      return SIZE_PAIR;
    end
    return SIZE_ONE;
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
  logic [SIZES-1:0] fits;

  sal_slot_alloc #(
      .SLOTS (TX_SLOTS),
      .SIZE_W(TX_SIZE_W)
  ) u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (alloc_take),
      .take_size (alloc_size),
      .take_slot (alloc_slot),
      .fits      (fits),
      .entry_free(entry_free),
      .entry_size(entry_size),
      .slot_used (slot_used)
  );

  // HEAD OF THE SCHEDULER
  // With no job offered the scheduler may start a pick once any slot is free.
  assign alloc_size = group_size_q[job_group];
  always_comb begin
    case (job_valid ? alloc_size : SIZE_ONE)
      SIZE_PAIR: alloc_fits = fits[FIT_PAIR];
      SIZE_QUAD: alloc_fits = fits[FIT_QUAD];
      default:   alloc_fits = fits[FIT_ONE];
    endcase
  end

endmodule
