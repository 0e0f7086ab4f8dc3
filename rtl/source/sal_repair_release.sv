// Released PSN per group and the coalesced release record requests.
module sal_repair_release
  import sal_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  grp_ctl_t   [   GROUPS-1:0] regs_release_grp_ctl,
    input  logic       [   GROUPS-1:0] regs_release_grp_open,
    input  logic       [   GROUPS-1:0] regs_release_grp_close,
    input  psn_t       [   GROUPS-1:0] ack_release_cumack,
    input  psn_hold_t  [ TX_SLOTS-1:0] dma_release_busy,
    input  psn_hold_t                  sched_release_hold,
    input  psn_hold_t                  pop_release_hold,
    output psn_t       [   GROUPS-1:0] release_regs_released,
    output logic                       release_dma_valid,
    output group_psn_t                 release_dma_record,
    input  logic                       dma_release_ready,
    output logic                       release_regs_completion
);

  localparam int unsigned HOLDS = TX_SLOTS + 2;
  localparam int unsigned TERMS = HOLDS + 1;
  localparam int unsigned OFFSET_W = 11;
  localparam int unsigned RECORD_W = $bits(group_psn_t);
  localparam logic [OFFSET_W-1:0] OFFSET_MAX = '1;

  localparam int unsigned HIGH_W = PSN_W - OFFSET_W;

  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef psn_hold_t [HOLDS-1:0] hold_array_t;
  typedef offset_t [TERMS-1:0] offset_array_t;
  typedef logic [TERMS*OFFSET_W-1:0] offset_bits_t;

  psn_t         [GROUPS-1:0] released_q;
  logic         [GROUPS-1:0] lagging;
  logic         [GROUPS-1:0] in_pipe;
  logic         [GROUPS-1:0] candidate;
  logic         [GROUPS-1:0] group_reset;
  psn_hold_t    [ HOLDS-1:0] holds;

  // EVALUATION PIPELINE
  group_t                    rr_next_q;
  group_t                    select_group;
  logic                      select_valid;
  logic                      select_live;
  logic                      eval_valid_s1_q;
  group_t                    eval_group_s1_q;
  psn_t                      base_s1_q;  // released PSN of the group
  psn_t                      cumack_s1_q;
  logic                      eval_live_s1;
  offset_t      [ TERMS-1:0] offset_s1;
  logic                      eval_valid_s2_q;
  group_t                    eval_group_s2_q;
  logic                      eval_live_s2;
  offset_t      [ TERMS-1:0] offset_s2_q;
  offset_bits_t              offset_s1_bits;
  offset_bits_t              offset_s2_bits;
  offset_t                   min_s2;
  logic                      eval_valid_s3_q;
  group_t                    eval_group_s3_q;
  logic                      eval_live_s3;
  offset_t                   min_s3_q;
  logic                      advance_s3;
  psn_t                      base_s2_q;
  psn_t                      base_s3_q;
  high_t                     base_high_next_s3_q;
  logic         [OFFSET_W:0] advance_low;
  psn_t                      released_s3;

  // RECORD REQUESTS
  logic         [GROUPS-1:0] record_pending_q;
  logic                      record_valid_q;
  logic                      record_load;
  logic                      record_live;
  logic                      record_withdraw;
  group_t                    record_group;
  group_t                    record_rr_q;
  group_psn_t                record_q;

  // Round-robin choice: the first requester at or after the pointer.
  // Requesters below the pointer are masked off and the lowest one left wins,
  // or the lowest of all when none is left. A rotate and an add of the pointer
  // put the group select too late for the release choice.
  function automatic logic [GROUP_W:0] rr_pick(input logic [GROUPS-1:0] request,
                                               input group_t start);
    logic   [GROUPS-1:0] upper;
    logic   [GROUPS-1:0] choice;
    group_t              index;
    upper  = request & ({GROUPS{1'b1}} << start);
    choice = (upper != '0) ? upper : request;
    index  = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (choice[group]) begin
        index = group_t'(group);
      end
    end
    return {request != '0, index};
  endfunction

  // A term before the released PSN holds it where it is. Terms are capped so
  // that the minimum stays narrow. Far terms cannot occur inside the window.
  // The distance is split at the offset width. The high part is classed from
  // a short subtract of the high bits and the borrow of the low bits, which
  // gives the same result as the full subtract with half its carry.
  function automatic offset_t term_offset(input psn_t psn, input psn_t base);
    logic  [OFFSET_W:0] low;
    high_t              high;
    logic               negative;
    logic               near;
    low  = {1'b0, psn[OFFSET_W-1:0]} - {1'b0, base[OFFSET_W-1:0]};
    high = psn[PSN_W-1:OFFSET_W] - base[PSN_W-1:OFFSET_W];
    if (low[OFFSET_W]) begin
      negative = high[HIGH_W-1] ? (high[HIGH_W-2:0] != '0) : (high == '0);
      near = high == high_t'(1);
    end else begin
      negative = high[HIGH_W-1];
      near = high == '0;
    end
    if (negative) begin
      return '0;
    end
    if (!near) begin
      return OFFSET_MAX;
    end
    return low[OFFSET_W-1:0];
  endfunction

  // Lowest of the terms. Every pair is compared at once and the lowest term
  // with the lowest index is selected, because a tree of compares and
  // selects is three compares deep.
  function automatic offset_t offset_min(input offset_array_t terms);
    logic [TERMS-1:0] wins;
    offset_t lowest;
    wins = '1;
    for (int unsigned first = 0; first < TERMS; first++) begin
      for (int unsigned second = first + 1; second < TERMS; second++) begin
        if (terms[second] < terms[first]) begin
          wins[first] = 1'b0;
        end else begin
          wins[second] = 1'b0;
        end
      end
    end
    lowest = '0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      lowest = lowest | (terms[term] & {OFFSET_W{wins[term]}});
    end
    return lowest;
  endfunction

  assign group_reset = regs_release_grp_open | regs_release_grp_close;
  assign holds = hold_array_t'({pop_release_hold, sched_release_hold, dma_release_busy});

  // GROUP SELECTION
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      lagging[g] = released_q[g] != ack_release_cumack[g];
      in_pipe[g] = (eval_valid_s1_q && (eval_group_s1_q == group_t'(g)))
          || (eval_valid_s2_q && (eval_group_s2_q == group_t'(g)))
          || (eval_valid_s3_q && (eval_group_s3_q == group_t'(g)));
    end
  end

  // An open or close arrives late from APB, so it does not steer the choice.
  // A group chosen in its reset cycle is dropped before stage 1.
  assign candidate = lagging & ~in_pipe;
  assign {select_valid, select_group} = rr_pick(candidate, rr_next_q);
  assign select_live = select_valid && !group_reset[select_group];

  sal_reg #(
      .WIDTH(GROUP_W)
  ) u_rr_next (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (select_valid),
      .d    (select_group + 1'b1),
      .q    (rr_next_q)
  );

  // STAGE 1: OFFSETS FROM THE RELEASED PSN
  sal_reg u_eval_valid_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (select_live || eval_valid_s1_q),
      .d    (select_live),
      .q    (eval_valid_s1_q)
  );

  // The group's released PSN and cumulative ACK are taken at the choice, so
  // stage 1 subtracts from flops. The released PSN cannot move while the
  // group is chosen or in the pipe. The cumulative ACK only moves forward,
  // and the holds are sampled a cycle after it, so the older value is safe.
  sal_reg_nr #(
      .WIDTH(GROUP_W + 2 * PSN_W)
  ) u_eval_group_s1 (
      .clk(clk),
      .en (select_valid),
      .d  ({select_group, released_q[select_group], ack_release_cumack[select_group]}),
      .q  ({eval_group_s1_q, base_s1_q, cumack_s1_q})
  );

  assign eval_live_s1 = eval_valid_s1_q && !group_reset[eval_group_s1_q];

  always_comb begin
    offset_s1[0] = term_offset(cumack_s1_q, base_s1_q);
    for (int unsigned hold = 0; hold < HOLDS; hold++) begin
      offset_s1[hold+1] = OFFSET_MAX;
      if (holds[hold].valid && (holds[hold].group == eval_group_s1_q)) begin
        offset_s1[hold+1] = term_offset(holds[hold].psn, base_s1_q);
      end
    end
  end

  sal_reg u_eval_valid_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eval_live_s1 || eval_valid_s2_q),
      .d    (eval_live_s1),
      .q    (eval_valid_s2_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W + PSN_W)
  ) u_eval_group_s2 (
      .clk(clk),
      .en (eval_live_s1),
      .d  ({eval_group_s1_q, base_s1_q}),
      .q  ({eval_group_s2_q, base_s2_q})
  );

  sal_reg_nr #(
      .WIDTH(TERMS * OFFSET_W)
  ) u_offset_s2 (
      .clk(clk),
      .en (eval_live_s1),
      .d  (offset_s1_bits),
      .q  (offset_s2_bits)
  );

  assign offset_s1_bits = offset_bits_t'(offset_s1);
  assign offset_s2_q = offset_array_t'(offset_s2_bits);

  // STAGE 2: MINIMUM
  assign eval_live_s2 = eval_valid_s2_q && !group_reset[eval_group_s2_q];

  assign min_s2 = offset_min(offset_s2_q);

  sal_reg u_eval_valid_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (eval_live_s2 || eval_valid_s3_q),
      .d    (eval_live_s2),
      .q    (eval_valid_s3_q)
  );

  sal_reg_nr #(
      .WIDTH(GROUP_W + PSN_W + HIGH_W)
  ) u_eval_group_s3 (
      .clk(clk),
      .en (eval_live_s2),
      .d  ({eval_group_s2_q, base_s2_q, base_s2_q[PSN_W-1:OFFSET_W] + 1'b1}),
      .q  ({eval_group_s3_q, base_s3_q, base_high_next_s3_q})
  );

  sal_reg_nr #(
      .WIDTH(OFFSET_W)
  ) u_min_s3 (
      .clk(clk),
      .en (eval_live_s2),
      .d  (min_s2),
      .q  (min_s3_q)
  );

  // STAGE 3: ADVANCE
  // The released PSN travels with the evaluation, and its upper part is
  // incremented in stage 2, so the advance is a short add and a select.
  // No other evaluation of the group is in flight, so the released PSN that
  // the offsets were taken from is still current here.
  assign eval_live_s3 = eval_valid_s3_q && !group_reset[eval_group_s3_q];
  assign advance_s3 = eval_live_s3 && (min_s3_q != '0);
  assign advance_low = {1'b0, base_s3_q[OFFSET_W-1:0]} + {1'b0, min_s3_q};
  assign released_s3 = {
    advance_low[OFFSET_W] ? base_high_next_s3_q : base_s3_q[PSN_W-1:OFFSET_W],
    advance_low[OFFSET_W-1:0]
  };

  for (genvar g = 0; g < GROUPS; g++) begin : g_released
    logic advance_group;

    assign advance_group = advance_s3 && (eval_group_s3_q == group_t'(g));

    sal_reg #(
        .WIDTH(PSN_W)
    ) u_released (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (regs_release_grp_open[g] || advance_group),
        .d    (regs_release_grp_open[g] ? regs_release_grp_ctl[g].start_psn : released_s3),
        .q    (released_q[g])
    );

    // A disabled group writes no record, because its released PSN can still
    // advance as the fetches of its old run drain.
    sal_reg u_record_pending (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (group_reset[g] || advance_group || (record_load && (record_group == group_t'(g)))),
        .d    (!group_reset[g] && advance_group && regs_release_grp_ctl[g].enable),
        .q    (record_pending_q[g])
    );
  end

  assign release_regs_released = released_q;
  assign release_regs_completion = advance_s3;

  // RECORD OUTPUT
  // The record takes the newest released PSN when it is loaded, so several
  // advances of one group coalesce into one write. A record that the DMA has
  // not taken is withdrawn when its group is opened or closed, and one chosen
  // in that cycle is not loaded.
  assign {record_load, record_group} = rr_pick(
      record_pending_q, record_rr_q
  ) & {(GROUP_W + 1) {!record_valid_q || dma_release_ready}};

  assign record_live = record_load && !group_reset[record_group];
  assign record_withdraw = record_valid_q && !dma_release_ready && group_reset[record_q.group];

  sal_reg u_record_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (record_load || (record_valid_q && dma_release_ready) || record_withdraw),
      .d    (record_live),
      .q    (record_valid_q)
  );

  sal_reg #(
      .WIDTH(GROUP_W)
  ) u_record_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (record_load),
      .d    (record_group + 1'b1),
      .q    (record_rr_q)
  );

  sal_reg_nr #(
      .WIDTH(RECORD_W)
  ) u_record (
      .clk(clk),
      .en (record_load),
      .d  ({record_group, released_q[record_group]}),
      .q  (record_q)
  );

  assign release_dma_valid  = record_valid_q;
  assign release_dma_record = record_q;

endmodule
