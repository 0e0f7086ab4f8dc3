// Cover points of the host DMA read side.
module sal_dma_cover
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic issue_stale,
    input logic issue_cancel,
    input logic issue_started,
    input logic tag_free,
    input logic beat_take,
    input logic beat_error,
    input logic retire,
    input logic retire_current,
    input logic error_valid,
    input logic head_drop,
    input logic job_valid,
    input logic job_ready,
    input logic job_accept,
    input logic [TX_SIZE_W-1:0] job_size,
    input tx_slot_t alloc_slot,
    input logic [TX_SLOTS-1:0] slot_used,
    input logic [TX_SLOTS-1:0] slot_busy
);

  // CANCELED JOBS
  c_stale_job_cut :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cancel && issue_stale && issue_started);

  c_stale_job_retired :
  cover property (@(posedge clk) disable iff (!rst_n) retire && !retire_current);

  c_stale_segment_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) head_drop);

  // AXI ERRORS
  c_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n) beat_take && beat_error);

  c_error_job_cut :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cancel && !issue_stale);

  c_error_reported :
  cover property (@(posedge clk) disable iff (!rst_n) error_valid);

  // BACK-PRESSURE
  c_tags_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue_cancel && !tag_free);

  c_job_held :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready);

  // TRANSMIT BUFFER BLOCKS
  c_block_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && job_size != '0 && slot_used != '1);

  c_pair_in_broken_quad :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_accept && job_size == TX_SIZE_W'(1) && slot_used[{alloc_slot[TX_SLOT_W-1:2], 2'b00}+:4] != '0);

  c_sixteen_segments :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy == '1);

endmodule
