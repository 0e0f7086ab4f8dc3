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
    output logic       [TX_SLOTS-1:0]                slot_used,

    // ROOM FOR THE SCHEDULER
    input  logic [TX_SLOTS-1:0]                entry_settled,  // job's reads all returned
    input  logic [  GROUPS-1:0]                group_active,   // scheduler's active groups
    input  logic [  GROUPS-1:0]                group_fetching, // a job still waiting on host data
    input  logic                               reads_slow,     // a read has waited past the memory budget
    input  logic [  GROUPS-1:0]                group_block,    // may take the last block
    input  logic [  GROUPS-1:0]                group_owed,     // credit at its cap, active, not parked
    output logic [  GROUPS-1:0]                group_room,
    output logic [  GROUPS-1:0][TX_SIZE_W-1:0] group_size
);

  localparam int unsigned ROOM_W = $clog2(TX_SLOTS + 1);
  localparam int unsigned OPEN_LEVEL_OFFSET = (GROUPS + 1) * BLOCK_SLOTS;
  localparam int unsigned OPEN_LEVEL_W = $clog2(TX_SLOTS + GROUPS * BLOCK_SLOTS + 1);
  localparam int unsigned CLAIM_AGE_W = 11;  // a claim lapses after 2,047 cycles

  typedef logic [TX_SIZE_W-1:0] size_t;
  typedef logic [ROOM_W-1:0] room_count_t;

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

  // ROOM FOR EACH GROUP
  // A group's bit is set while its block fits in the open slots, those free
  // or held by jobs whose reads have all returned, which leave without
  // waiting on host memory. Every take leaves one full block open beyond it
  // for groups that turn active later, because any job may end up waiting on
  // slow host memory. A group with a job still waiting on host data also
  // leaves the block of every active group that has none. Once a read has
  // waited past the memory budget, some groups with no job waiting may take
  // the last block, as the read share tells. While a claim is held, every
  // other group also leaves the claimant's block and the reserve that the
  // claimant must leave.
  // The take of the cycle is subtracted, which never passes the open slots
  // because a take needs its slots free, and counts its group as waiting. A
  // job that completes in the cycle is counted one cycle late.
  // The offered job's group and size arrive late, and a take moves each
  // group's test only by a step of zero to four slots. Every group is
  // therefore tested against each step from registered state, and the job
  // only selects the step. A take by an active group with no job waiting
  // removes from the reserve what it takes from the open slots, so the
  // groups that wait keep their margin.
  typedef logic [OPEN_LEVEL_W-1:0] level_t;

  logic        [  TX_SLOTS-1:0]                  slot_open;
  room_count_t                                   open_count;
  logic        [    GROUPS-1:0]                  group_reserved;  // active with no job waiting
  level_t                                        open_level;
  size_t                                         size_left;  // slots of a block beyond the size
  level_t                                        wait_need;
  room_count_t                                   idle_need;
  logic        [BLOCK_SLOTS-1:0]                 open_short;  // fewer slots open than the take
  logic        [    GROUPS-1:0][BLOCK_SLOTS-1:0] wait_keep;  // waiting, reserve cut by the take
  logic        [    GROUPS-1:0][BLOCK_SLOTS-1:0] wait_take;  // waiting, reserve unchanged
  logic        [    GROUPS-1:0][BLOCK_SLOTS-1:0] idle_take;
  logic        [    GROUPS-1:0]                  room_idle;  // no take this cycle
  logic        [    GROUPS-1:0]                  room_take;
  logic                                          take_reserved;
  logic        [    GROUPS-1:0]                  group_room_d;
  logic        [    GROUPS-1:0]                  group_exempt;  // may take the last block
  logic                                          claim_valid_q;
  group_t                                        claim_group_q;
  room_count_t                                   claim_need;  // slots the claimant needs open
  room_count_t [    GROUPS-1:0]                  idle_extra_d;  // open slots left beyond the block
  room_count_t [    GROUPS-1:0]                  idle_extra_q;
  logic                                          claim_keep;
  logic        [    GROUPS-1:0]                  claim_candidate;
  logic                                          claim_valid_d;
  group_t                                        claim_group_d;
  logic        [ CLAIM_AGE_W-1:0]                claim_age_q;
  logic                                          claim_lapse;
  logic        [    GROUPS-1:0]                  claim_spent_d;  // lapsed, no claim until a take
  logic        [    GROUPS-1:0]                  claim_spent_q;

  always_comb begin
    slot_open = ~slot_used;
    for (int entry = 0; entry < TX_SLOTS; entry++) begin
      for (int place = 0; place < BLOCK_SLOTS; place++) begin
        if (entry_settled[entry] && (size_t'(place) <= entry_size[entry])) begin
          slot_open[entry_list[entry][place]] = 1'b1;
        end
      end
    end
    open_count = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      open_count += room_count_t'(slot_open[slot]);
    end
  end

  // TESTS FROM REGISTERED STATE
  // The open slots and the reserve are summed together from single bits,
  // separately from the open count, because the settled slots reach both
  // late.
  // Each group adds the slots of a block less those it reserves, so the
  // level is the open slots less the reserve, offset by OPEN_LEVEL_OFFSET,
  // and never negative.
  // A take of more slots than are open sets the bit, as the count left after
  // the take would wrap to a large value. No take does so, and the flag only
  // keeps the bits a plain function of their inputs.
  assign group_exempt = group_block;
  assign claim_need = room_count_t'(group_size_q[claim_group_q]) + 1'b1
      + (group_exempt[claim_group_q] ? '0 : room_count_t'(BLOCK_SLOTS));

  // The reserve and the claim reach a group's test a cycle late, which only
  // delays a claim or the use of the last block by a cycle. Selecting the
  // claimant's size in the test itself missed 96 MHz in the netlist as
  // written.
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      idle_extra_d[group] = group_exempt[group] ? '0 : room_count_t'(BLOCK_SLOTS);
      if (claim_valid_q && (claim_group_q != group_t'(group)) && (claim_need > idle_extra_d[group])) begin
        idle_extra_d[group] = claim_need;
      end
    end
  end

  sal_reg #(
      .WIDTH      (GROUPS * ROOM_W),
      .RESET_VALUE({GROUPS{ROOM_W'(BLOCK_SLOTS)}})
  ) u_idle_extra (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idle_extra_d != idle_extra_q),
      .d    (idle_extra_d),
      .q    (idle_extra_q)
  );

  always_comb begin
    group_reserved = group_active & ~group_fetching;
    open_level = '0;
    for (int slot = 0; slot < TX_SLOTS; slot++) begin
      open_level += level_t'(slot_open[slot]);
    end
    for (int group = 0; group < GROUPS; group++) begin
      size_left = size_t'(BLOCK_SLOTS - 1) - group_size_q[group];
      open_level += group_reserved[group] ? level_t'(size_left) : level_t'(BLOCK_SLOTS);
    end
    for (int size = 0; size < BLOCK_SLOTS; size++) begin
      open_short[size] = open_count <= room_count_t'(size);
    end
    for (int group = 0; group < GROUPS; group++) begin
      wait_need = level_t'(OPEN_LEVEL_OFFSET) + level_t'(group_size_q[group]);
      idle_need = idle_extra_q[group] + room_count_t'(group_size_q[group]);
      room_idle[group] = group_fetching[group] ? (open_level > wait_need)
                                               : (open_count > idle_need);
      for (int size = 0; size < BLOCK_SLOTS; size++) begin
        wait_keep[group][size] = open_short[size] || (open_level > wait_need);
        wait_take[group][size] = open_short[size]
            || (open_level > wait_need + level_t'(size + 1));
        idle_take[group][size] = open_short[size]
            || (open_count > idle_need + room_count_t'(size + 1));
      end
    end
  end

  // SELECT BY THE OFFERED JOB
  assign take_reserved = group_reserved[job_group];

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      if (group_fetching[group] || (job_group == group_t'(group))) begin
        room_take[group] = take_reserved ? wait_keep[group][alloc_size]
                                         : wait_take[group][alloc_size];
      end else begin
        room_take[group] = idle_take[group][alloc_size];
      end
    end
    group_room_d = alloc_take ? room_take : room_idle;
  end

  // CLAIM
  // A group whose credit has reached its cap while it had no room claims the
  // slots that frames free as they leave, so groups of smaller blocks cannot
  // keep it out by taking them one at a time. The claim holds until the
  // claimant takes a job, starts to wait on host data or is owed no more.
  // Jobs waiting on slow host memory can hold the slots a claimant needs
  // for a long time. While a read is slow only a group that may take the
  // last block claims, and any claim lapses after 2,047 cycles, after which
  // its group claims again only once it has taken a job or been owed no
  // more.
  assign claim_lapse = claim_valid_q && (&claim_age_q);
  assign claim_keep = claim_valid_q && group_owed[claim_group_q] && !group_fetching[claim_group_q]
      && !(alloc_take && (job_group == claim_group_q)) && !claim_lapse;

  always_comb begin
    claim_spent_d = claim_spent_q & group_owed;
    if (alloc_take) begin
      claim_spent_d[job_group] = 1'b0;
    end
    if (claim_lapse) begin
      claim_spent_d[claim_group_q] = 1'b1;
    end
    claim_candidate = group_owed & ~group_fetching & ~group_room & ~claim_spent_d
        & (group_block | {GROUPS{!reads_slow}});
    if (alloc_take) begin
      claim_candidate[job_group] = 1'b0;
    end
    claim_group_d = claim_group_q;
    if (!claim_keep) begin
      for (int group = GROUPS - 1; group >= 0; group--) begin
        if (claim_candidate[group]) begin
          claim_group_d = group_t'(group);
        end
      end
    end
    claim_valid_d = claim_keep || (claim_candidate != '0);
  end

  sal_reg u_claim_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (claim_valid_d != claim_valid_q),
      .d    (claim_valid_d),
      .q    (claim_valid_q)
  );

  sal_reg #(
      .WIDTH(CLAIM_AGE_W)
  ) u_claim_age (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (claim_valid_q || claim_valid_d),
      .d    (claim_keep ? claim_age_q + 1'b1 : '0),
      .q    (claim_age_q)
  );

  sal_reg #(
      .WIDTH(GROUPS)
  ) u_claim_spent (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (claim_spent_d != claim_spent_q),
      .d    (claim_spent_d),
      .q    (claim_spent_q)
  );

  sal_reg #(
      .WIDTH(GROUP_W)
  ) u_claim_group (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (claim_group_d != claim_group_q),
      .d    (claim_group_d),
      .q    (claim_group_q)
  );

  sal_reg #(
      .WIDTH      (GROUPS),
      .RESET_VALUE('1)
  ) u_room (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (group_room_d != group_room),
      .d    (group_room_d),
      .q    (group_room)
  );

  assign group_size = group_size_q;

endmodule
