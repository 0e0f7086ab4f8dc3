// Placement queue of the receive tracker, LOST record generator and placement counts.
module sal_tracker_place
  import sal_pkg::*;
  import sal_tracker_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  epoch_t      [               GROUPS-1:0] groups_run,
    input  logic                                    pipe_place_push,
    input  place_job_t                              pipe_place_job,
    input  logic                                    pipe_place_lost_push,
    input  lost_req_t                               pipe_place_lost,
    input  logic                                    pipe_place_free_valid,
    input  buf_slot_t                               pipe_place_free_slot,
    output logic        [$clog2(PLACE_DEPTH+1)-1:0] place_pipe_count,
    output logic        [ $clog2(LOST_DEPTH+1)-1:0] place_pipe_lost_count,
    output logic        [               GROUPS-1:0] place_groups_idle,
    output logic                                    place_stat_lost,
    output logic                                    track_dma_place_valid,
    output place_job_t                              track_dma_place,
    input  logic                                    dma_track_place_ready,
    input  logic                                    dma_track_done_valid,
    input  place_done_t                             dma_track_done,
    input  logic                                    issue_done_pop,
    output logic                                    track_rx_free_valid,
    output buf_slot_t                               track_rx_free_slot
);

  // Both queues have their space reserved at issue, and only the group of a
  // placement done is counted here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            place_in_ready;
  logic                            lost_in_ready;
  place_done_t                     done_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [       GROUPS-1:0] epoch_low;
  logic                            head_valid;
  place_job_t                      head;
  logic                            head_marked;
  logic                            head_stale;
  logic                            head_pop;
  logic                            head_drop;

  logic                            lost_queue_valid;
  lost_req_t                       lost_queue_head;
  logic                            lost_queue_marked;
  logic                            lost_queue_moved;
  logic                            lost_queue_pop;
  logic                            lost_valid_q;
  lost_req_t                       lost_q;
  lost_req_t                       lost_d;
  logic                            lost_marked_q;
  logic                            lost_moved;
  logic                            lost_stale;
  logic                            lost_ready;
  logic                            lost_retire;
  logic                            lost_load;
  place_job_t                      lost_job;

  logic                            out_valid_q;
  place_job_t                      out_q;
  logic                            out_take;
  logic                            room;
  logic                            load_fifo;
  logic                            load_lost;
  logic                            prefer_lost_q;
  logic        [OUTSTANDING_W-1:0] outstanding_q;

  assign done_seen = dma_track_done;

  for (genvar g = 0; g < GROUPS; g++) begin : g_epoch_low
    assign epoch_low[g] = groups_run[g][0];
  end

  // ACCEPTED SEGMENTS
  // A job behind another group's job can wait while its own group is closed
  // and opened many times, so it keeps a mark of every epoch step.
  sal_fifo_stale #(
      .ENTRY_T(place_job_t),
      .DEPTH  (PLACE_DEPTH)
  ) u_place_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .epoch_low(epoch_low),
      .in_valid (pipe_place_push),
      .in_ready (place_in_ready),
      .in_data  (pipe_place_job),
      .in_stale (1'b0),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .out_stale(head_marked),
      .count    (place_pipe_count)
  );

  // A job of a closed or stopped group is dropped here and its buffer slot freed.
  assign head_stale = head_marked || (head.epoch != groups_run[head.group]);
  assign head_drop  = head_valid && head_stale && !pipe_place_free_valid;
  assign head_pop   = load_fifo || head_drop;

  // LOST RECORDS
  // LOST requests are not counted against the group's disable, so they too
  // keep a mark of every epoch step while they wait.
  sal_fifo_stale #(
      .ENTRY_T(lost_req_t),
      .DEPTH  (LOST_DEPTH)
  ) u_lost_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .epoch_low(epoch_low),
      .in_valid (pipe_place_lost_push),
      .in_ready (lost_in_ready),
      .in_data  (pipe_place_lost),
      .in_stale (1'b0),
      .out_valid(lost_queue_valid),
      .out_ready(lost_queue_pop),
      .out_data (lost_queue_head),
      .out_stale(lost_queue_marked),
      .count    (place_pipe_lost_count)
  );

  assign lost_queue_moved = lost_queue_head.epoch[0] != epoch_low[lost_queue_head.group];
  assign lost_moved       = lost_q.epoch[0] != epoch_low[lost_q.group];

  sal_reg u_lost_marked (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lost_queue_pop || (lost_moved && !lost_marked_q)),
      .d    (!lost_queue_pop || lost_queue_marked || lost_queue_moved),
      .q    (lost_marked_q)
  );

  assign lost_stale     = lost_marked_q || (lost_q.epoch != groups_run[lost_q.group]);
  assign lost_ready     = lost_valid_q && !lost_stale && (lost_q.mask != '0);
  assign lost_retire    = lost_valid_q && (lost_stale || (lost_q.mask == '0));
  assign lost_queue_pop = lost_queue_valid && (!lost_valid_q || lost_retire);

  always_comb begin
    lost_job.group  = lost_q.group;
    lost_job.psn    = {lost_q.block_base, lowest_set(lost_q.mask)};
    lost_job.len    = '0;
    lost_job.slot   = '0;
    lost_job.status = CPL_LOST;
    lost_job.opcode = OP_NONE;
    lost_job.epoch  = lost_q.epoch;
  end

  always_comb begin
    lost_d = lost_q;
    if (lost_queue_pop) begin
      lost_d = lost_queue_head;
    end else if (load_lost) begin
      lost_d.mask[lowest_set(lost_q.mask)] = 1'b0;
    end
  end

  assign lost_load = lost_queue_pop || load_lost;

  sal_reg u_lost_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lost_queue_pop || lost_retire),
      .d    (lost_queue_pop),
      .q    (lost_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(lost_req_t))
  ) u_lost (
      .clk(clk),
      .en (lost_load),
      .d  (lost_d),
      .q  (lost_q)
  );

  // OUTPUT REGISTER
  // A job is counted outstanding from the output register until its done
  // event leaves the done queue, so that queue can never overflow. The
  // queue drains only while its group is out of the pipeline, so during a
  // sweep the done events of LOST records arrive faster than they leave.
  // A job still offered here when its group is closed or opened again is
  // dropped by the host DMA, which watches the enable bit itself.
  assign out_take = !out_valid_q || dma_track_place_ready;
  assign room = outstanding_q < OUTSTANDING_W'(DONE_DEPTH);
  assign load_fifo = out_take && room && head_valid && !head_stale && (!lost_ready || !prefer_lost_q);
  assign load_lost = out_take && room && lost_ready && !load_fifo;

  sal_reg u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_fifo || load_lost || (out_valid_q && dma_track_place_ready)),
      .d    (load_fifo || load_lost),
      .q    (out_valid_q)
  );

  sal_reg_nr #(
      .WIDTH($bits(place_job_t))
  ) u_out (
      .clk(clk),
      .en (load_fifo || load_lost),
      .d  (load_fifo ? head : lost_job),
      .q  (out_q)
  );

  sal_reg u_prefer_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (load_fifo || load_lost),
      .d    (load_fifo),
      .q    (prefer_lost_q)
  );

  sal_reg #(
      .WIDTH(OUTSTANDING_W)
  ) u_outstanding (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((load_fifo || load_lost) != issue_done_pop),
      .d    (issue_done_pop ? outstanding_q - 1'b1 : outstanding_q + 1'b1),
      .q    (outstanding_q)
  );

  assign track_dma_place_valid = out_valid_q;
  assign track_dma_place       = out_q;
  assign place_stat_lost       = load_lost;

  // FREED BUFFER SLOTS
  assign track_rx_free_valid   = pipe_place_free_valid || head_drop;
  assign track_rx_free_slot    = pipe_place_free_valid ? pipe_place_free_slot : head.slot;

  // PLACEMENTS IN FLIGHT PER GROUP
  for (genvar g = 0; g < GROUPS; g++) begin : g_inflight
    logic                      count_up;
    logic                      count_up_lost;
    logic                      count_down_done;
    logic                      count_down_drop;
    logic [INFLIGHT_CNT_W-1:0] count_q;
    logic [INFLIGHT_CNT_W-1:0] count_d;

    assign count_up = pipe_place_push && (pipe_place_job.group == group_t'(g));
    assign count_up_lost = load_lost && (lost_q.group == group_t'(g));
    assign count_down_done = dma_track_done_valid && (done_seen.group == group_t'(g));
    assign count_down_drop = head_drop && (head.group == group_t'(g));
    assign count_d = count_q + INFLIGHT_CNT_W'(count_up) + INFLIGHT_CNT_W'(count_up_lost)
                     - INFLIGHT_CNT_W'(count_down_done) - INFLIGHT_CNT_W'(count_down_drop);

    sal_reg #(
        .WIDTH(INFLIGHT_CNT_W)
    ) u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (count_up || count_up_lost || count_down_done || count_down_drop),
        .d    (count_d),
        .q    (count_q)
    );

    assign place_groups_idle[g] = count_q == '0;
  end

endmodule
