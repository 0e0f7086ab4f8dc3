// Cover points of the host DMA read side.
module sal_dma_cover
  import sal_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   issue_valid,
    input logic                                   issue_stale,
    input logic                                   issue_cancel,
    input logic                                   issue_started,
    input group_t                                 issue_group,
    input logic                                   ar_push,
    input logic                                   tag_free,
    input inflight_t  [  GROUPS-1:0]              inflight,
    input logic                                   beat_take,
    input logic                                   beat_error,
    input logic                                   retire,
    input logic                                   retire_current,
    input logic                                   error_valid,
    input logic                                   head_drop,
    input logic                                   job_valid,
    input logic                                   job_ready,
    input logic                                   job_accept,
    input logic       [TX_SIZE_W-1:0]             job_size,
    input logic       [  GROUPS-1:0]              room,
    input logic       [TX_SLOTS-1:0]              slot_used,
    input logic       [TX_SLOTS-1:0]              slot_busy,
    input logic       [TX_SLOTS-1:0]              slot_fetch,
    input logic       [TX_SLOTS-1:0]              slot_complete,
    input logic       [TX_SLOTS-1:0]              slot_stale_held,
    input logic       [TX_SLOTS-1:0]              slot_epoch_moved,
    input logic       [TX_SLOTS-1:0][TX_SIZE_W-1:0] slot_size,
    input slot_list_t [TX_SLOTS-1:0]              slot_list,
    input tx_job_t    [TX_SLOTS-1:0]              slot_job,
    input logic       [  GROUPS-1:0][TX_SIZE_W-1:0] group_size,
    input logic       [  GROUPS-1:0]              group_wanted,
    input logic       [  GROUPS-1:0]              sched_active,
    input logic                                   reads_slow,
    input logic       [  GROUPS-1:0]              group_block,
    input logic                                   claim_valid,
    input group_t                                 claim_group,
    input group_t                                 job_group
);

  localparam int unsigned QUAD_SLOTS = 4;
  localparam int unsigned MANY_READS = 4;
  localparam int unsigned READS_RESERVE = 4;

  // Blocks whose slots do not follow one another, one-slot jobs still
  // waiting on host memory, and groups that hold many reads
  logic [TX_SLOTS-1:0] block_scattered;
  logic [TX_SLOTS-1:0] slow_single;
  logic                slow_singles_in_every_quad;
  logic                other_holds_many;
  int unsigned         waiting_slots;  // slots of blocks still waiting on host memory

  always_comb begin
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      block_scattered[entry] = 1'b0;
      for (int place = 1; place < BLOCK_SLOTS; place++) begin
        if (place <= int'(slot_size[entry])
            && slot_list[entry][place] != slot_list[entry][place-1] + 1'b1) begin
          block_scattered[entry] = slot_busy[entry];
        end
      end
      slow_single[entry] = slot_busy[entry] && slot_fetch[entry] && !slot_complete[entry]
          && slot_size[entry] == '0;
    end
    waiting_slots = 0;
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      if (slot_busy[entry] && slot_fetch[entry] && !slot_complete[entry]) begin
        waiting_slots += int'(slot_size[entry]) + 1;
      end
    end
    slow_singles_in_every_quad = 1'b1;
    for (int quad = 0; quad < TX_SLOTS / QUAD_SLOTS; quad++) begin
      slow_singles_in_every_quad &= slow_single[QUAD_SLOTS*quad+:QUAD_SLOTS] != '0;
    end
    other_holds_many = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      other_holds_many |= group_t'(group) != issue_group && int'(inflight[group]) >= MANY_READS;
    end
  end

  // Open slots, the last four of them, and the last four free reads
  logic [TX_SLOTS-1:0] slot_open;
  logic [  GROUPS-1:0] group_fetching;
  logic [  GROUPS-1:0] refused_for_claim;  // would fit but for the claim
  int unsigned         open_count;
  int unsigned         claim_need;
  int unsigned         reads_free;
  int unsigned         waiting_reads;  // groups with reads to issue that hold none
  logic                take_from_last_four;
  logic                holder_takes_last_four;

  always_comb begin
    slot_open = ~slot_used;
    group_fetching = '0;
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      if (slot_busy[entry] && (!slot_fetch[entry] || slot_complete[entry])) begin
        for (int place = 0; place < BLOCK_SLOTS; place++) begin
          if (place <= int'(slot_size[entry])) slot_open[slot_list[entry][place]] = 1'b1;
        end
      end else if (slot_busy[entry]) begin
        group_fetching[slot_job[entry].group] = 1'b1;
      end
    end
    open_count = 0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      open_count += int'(slot_open[slot]);
    end
    claim_need = int'(group_size[claim_group]) + 1
        + (group_block[claim_group] ? 0 : BLOCK_SLOTS);
    for (int group = 0; group < GROUPS; group++) begin
      int unsigned own;
      own = int'(group_size[group]) + 1 + (group_block[group] ? 0 : BLOCK_SLOTS);
      refused_for_claim[group] = claim_valid && claim_group != group_t'(group) && sched_active[group]
          && !group_fetching[group] && !room[group] && open_count >= own
          && open_count < int'(group_size[group]) + 1 + claim_need;
    end
    take_from_last_four = job_accept && group_block[job_group]
        && !group_fetching[job_group] && open_count < int'(job_size) + 1 + BLOCK_SLOTS;
    reads_free = READS_MAX;
    waiting_reads = 0;
    for (int group = 0; group < GROUPS; group++) begin
      reads_free -= int'(inflight[group]);
      waiting_reads += int'(group_wanted[group] && inflight[group] == '0);
    end
    holder_takes_last_four = ar_push && inflight[issue_group] != '0
        && reads_free <= waiting_reads + READS_RESERVE;
  end

  // CANCELED JOBS
  c_stale_job_cut :
  cover property (@(posedge clk) disable iff (!rst_n) issue_cancel && issue_stale && issue_started);

  c_stale_job_retired :
  cover property (@(posedge clk) disable iff (!rst_n) retire && !retire_current);

  c_stale_segment_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) head_drop);

  // The epoch has wrapped back to the job's, and the held flag keeps it stale
  c_stale_epoch_matches_again :
  cover property (@(posedge clk) disable iff (!rst_n)
      (slot_busy & slot_stale_held & ~slot_epoch_moved) != '0);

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

  // READ TAGS
  c_waiting_group_reads_beside_many :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_push && inflight[issue_group] == '0 && other_holds_many);

  // TRANSMIT BUFFER BLOCKS
  c_job_waits_for_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready && slot_used != '1);

  c_block_scattered :
  cover property (@(posedge clk) disable iff (!rst_n) block_scattered != '0);

  c_four_slots_among_slow_singles :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_accept && job_size == TX_SIZE_W'(BLOCK_SLOTS - 1) && slow_singles_in_every_quad);

  c_block_left_by_waiting_jobs :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_accept && job_size == TX_SIZE_W'(BLOCK_SLOTS - 1)
      && waiting_slots == TX_SLOTS - BLOCK_SLOTS);

  c_room_clear_with_slots_free :
  cover property (@(posedge clk) disable iff (!rst_n) room != '1 && slot_used != '1);

  c_sixteen_segments :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy == '1);

  // SLOW READS AND CLAIMS
  c_claim_refuses_room :
  cover property (@(posedge clk) disable iff (!rst_n) refused_for_claim != '0);

  c_last_four_slots_beside_slow :
  cover property (@(posedge clk) disable iff (!rst_n) take_from_last_four);

  c_holder_takes_last_four_reads :
  cover property (@(posedge clk) disable iff (!rst_n) holder_takes_last_four);

endmodule
