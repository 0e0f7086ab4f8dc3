Formal proofs
=============

We prove four properties of the design with SymbiYosys. Yosys reads the RTL
and the harnesses with its built-in SystemVerilog frontend (``read_slang``).
Every harness sits in ``formal/`` as a module ``sal_<name>_formal`` with one
``.sby`` file, and ``make formal`` runs every task, two at a time, in
``build/formal/<task>``. It prints one line per task and a
``N passed, N failed`` summary, and it exits non-zero when a task fails, ends
undecided or runs out of time (540 s per task).

The RTL is proved as written. The harnesses drive the unit's ports, watch a
few internal signals by hierarchical name, and state their properties as
immediate assertions, which is the form the frontend takes.

Results
-------

Times are wall-clock seconds of one ``make formal`` run on two cores, with
two tasks running at once. The whole run took 6 min 14 s.

.. list-table::
   :header-rows: 1
   :widths: 16 30 16 14 14 10

   * - Task
     - Property
     - Harness
     - Engine
     - Depth
     - Time, result
   * - ``window-prove``
     - PSN window arithmetic
     - ``sal_window_formal``
     - smtbmc bitwuzla
     - full proof (combinational)
     - 2 s, pass
   * - ``cancel-bmc``
     - a canceled range never produces a NACK
     - ``sal_cancel_formal``
     - smtbmc yices
     - bounded, 20 cycles
     - 281 s, pass
   * - ``cancel-cover``
     - reach of the above
     - ``sal_cancel_formal``
     - smtbmc yices
     - 16 cycles
     - 54 s, pass
   * - ``aggr-minimum``
     - ACK upstream never beyond an alive, known child nor the own value
     - ``sal_aggr_formal``
     - smtbmc yices
     - bounded, 20 cycles
     - 8 s, **fails at cycle 5**
   * - ``aggr-union``
     - a forwarded NACK asks only for PSNs some input NACK asked for
     - ``sal_aggr_formal``
     - smtbmc yices
     - bounded, 18 cycles
     - 146 s, pass
   * - ``aggr-cover``
     - reach of the above
     - ``sal_aggr_formal``
     - smtbmc yices
     - 10 cycles
     - 9 s, pass
   * - ``release-cumack``
     - released PSN never beyond the cumulative ACK
     - ``sal_release_formal``
     - smtbmc yices
     - full proof (3-induction)
     - 48 s, pass
   * - ``release-holds``
     - released PSN never beyond a REPAIR answered, offered or fetched
     - ``sal_release_formal``
     - smtbmc yices
     - bounded, 16 cycles
     - 107 s, pass
   * - ``release-cover``
     - reach of the above
     - ``sal_release_formal``
     - smtbmc yices
     - 14 cycles
     - 31 s, pass

A cover task fails when any of its cover statements is not reached, so a
bounded proof whose interesting events lie beyond its depth does not pass
quietly.

Start state
-----------

The tracker, the wheel, the aggregator and the repair engine clear their
RAMs after reset, which takes 128 to 256 cycles. A bounded proof that had to
run through that sweep would spend its whole depth there, so we start from
the state the sweep leaves. Each sequential harness has an ``idle`` input
that forces every stimulus to zero. ``formal/sal_post_init.tcl`` holds
``idle`` high, simulates reset and the sweep in Yosys (``sim -w``), and keeps
the state reached, RAM contents included, as the initial state. From there
``idle`` is assumed low and every stimulus is free. Bounded depths in this
note count cycles from that state.

Stimulus names groups 0 and 1 only. The state of the other fourteen groups
then folds to constants, which keeps the models small. Every property is
checked for both groups, and the units treat all groups alike. Settings are
constant during a run, except GROUP_ENABLE in the aggregator and repair
harnesses, which changes through register writes at most every other cycle,
with the open and close pulses that the register file makes.

PSN window arithmetic
---------------------

``sal_window_formal`` has no state. It takes a base, a cumulative ACK and two
PSNs as free 24-bit inputs and checks the package functions against
reference arithmetic written out in 25 bits. A one-step proof therefore covers
the whole PSN space, wrap included.

- ``block_base`` is floor64, and ``block_idx`` is (p / 64) mod 8.
- ``in_window(b, p)`` holds exactly when (p - floor64(b)) mod 2^24 < 512.
- ``psn_before(a, b)`` holds exactly when (b - a) mod 2^24 lies in
  [1, 2^23 - 1]. It is irreflexive and never holds both ways.
- Two PSNs in one window that share a block index share the block base. The
  same holds for two PSNs the source may send at once.
- A PSN the source may send (p - floor64(c) < 512) lies in the window of any
  receiver whose base b is at or after the cumulative ACK c, within 512 of
  it, unless p is before b, which the receiver already holds.
- When p - floor64(c) < 512, floor64(p) - 448 is at or before c and less
  than 512 behind it. This is the released-PSN rule of a segment beyond the
  window.

The source-side rule is stated for a receiver base at or after the
cumulative ACK, which every live receiver satisfies because the cumulative
ACK is a minimum over them. A base before the cumulative ACK does not
guarantee acceptance. For example, with b = 0x7FFDE0, c = 0x7FFF9F and
p = 0x7FFFFF, p - floor64(b) = 575. Such a receiver takes p through the
out-of-window path instead.

Timer cancellation
------------------

``sal_cancel_formal`` runs the whole receive tracker (issue, pipeline, group
state, range table, placement queue, own ACK and its state RAM) and leaves
the timer wheel's side of the interface free. Commands may be refused and
expiries of any range and slot may come in any cycle, so the property holds
for every wheel, the real one included, and a cancel can meet an expiry of
the same range in the same cycle. The host DMA is a model that completes
placements in order. Groups 0 and 1 are opened during the start sequence
(START_PSN 0xFFFFC5 and 0x000005, group 1 in join mode) and may be opened,
closed or stopped again at any time.

A symbolic range (group and block, constant per run) is watched. Its timer
is live from the cycle the wheel takes an ARM until the wheel takes a CANCEL,
the tracker writes the range IDLE, or its expiry is taken. The assertion says
that every NACK the pipeline pushes for the range comes from an expiry taken
three cycles before while the timer was live with the same slot, and with no
cancel of the range since. A cancel in the cycle the expiry is taken wins.

The covers show the first NACK of the range at cycle 12, a CANCEL taken
while the wheel shows the range's expiry at cycle 14, and an expiry of a dead
timer taken at cycle 2. Bounded to 20 cycles, no counterexample exists.

Aggregator minimum and union
----------------------------

``sal_aggr_formal`` runs ``sal_aggr`` with its child table and NACK filter.
Child frames are ACKs and NACKs with any field, held until taken. Child
addresses stay at their reset value, so a frame passes the address check
when its source address is 0. The environment keeps the own tracker's ACK
moving forward by less than two windows at a time, and the first own value
after an open without join is START_PSN.

Minimum. An ACK is checked in the cycle the aggregator commits its value, the
cycle it enters the output register. The value must not be beyond the own
value, nor beyond the stored ACK of any child that is alive and known in that
cycle. The stored ACKs are copied from the child table's row writes.

Union. A symbolic group, block base and bit are watched. A NACK sent upstream
that carries the bit must follow a NACK taken from a child (after the address
check) or from the own tracker that carried it.

The covers reach a readmitted child at cycle 4, an ACK with live children at
cycle 5 and a forwarded NACK at cycle 6. The union holds to 18 cycles. The
minimum fails at cycle 5:

- Group 1 has START_PSN 0x7F00, child 7 in CHILD_MASK and no join. A
  GROUP_ENABLE write opens it in cycle 0, when child 7's ACK of 0x3000
  arrives.
- The own tracker reports 0x8000 in cycle 2.
- In cycle 3 the child's first report reaches the table. It is before the
  reported value, so it is stored as 0x7F00.
- In cycle 4 the gate is open, but the registered minimum of the send state
  still holds 0x8000, which was taken before the table changed. The ACK of
  0x8000 is committed although child 7 is at 0x7F00. One cycle later the
  minimum is 0x7F00, and the next ACK goes backwards.

The registered minimum lags the child table by one cycle, while the gate and
the child values take effect at once. The same lag applies when a dropped
child is admitted again. Once the reported value has passed a known child,
the child's offset from the reported value in the table is negative and wraps
in its 10 bits, so the child drops out of later minimums as well. Committing
an ACK only from a minimum computed from the current table, and clamping
negative offsets to zero, would remove both effects.

Released PSN
------------

``sal_release_formal`` runs ``sal_repair`` with its CONFIRM queue, tail timer
and release logic. A scheduler model supplies the next PSN, which starts at
START_PSN and steps by one while the window of the cumulative ACK allows.
It asks for one pop at a time, offers a found REPAIR to a model of the host
DMA until it is taken into one of four transmit-buffer slots, and stops
showing the offer once its group is opened or closed. A slot taken from such
an offer, or whose group is opened while it is busy, belongs to the old epoch
and is left out of the check. ACKs and NACKs from the root have any value.

The first task proves ``!psn_before(cumack, released)`` for both groups by
induction over three cycles, helped by these facts, which are proved with
it:

- the next PSN is at most 512 past the cumulative ACK and past its block
  base,
- an event in stage 2 carries the current cumulative ACK,
- the offset and minimum that an evaluation carries never exceed the
  distance from the released PSN to the cumulative ACK,
- no two evaluation stages hold the same group.

The induction assumes that the cumulative ACK never runs 2^22 PSNs ahead of
the released PSN, that is, no REPAIR waits while 4 million PSNs are
acknowledged. Without that bound a REPAIR held long enough would put the
two values 2^23 apart, where their order is no longer defined.

The second task checks, to 16 cycles, that the released PSN of a group is
not beyond a pop answer of the group in the cycle it is given, the offered
REPAIR, or the REPAIR of any current-epoch slot. The covers reach an advance
of the released PSN with a slot busy at cycle 8, an offered REPAIR at cycle
10, and a slot whose PSN equals the released PSN at cycle 12.

Assertions for the bound checkers
---------------------------------

Every property also belongs in the bound checkers, run in simulation. The
window arithmetic needs nothing new, because its cases on live signals are
already there: ``a_data_in_window`` in ``sal_sched_checker`` and
``a_high_inside_window`` in ``sal_tracker_checker``. The released PSN against
the cumulative ACK, the offer and the slots is in ``sal_repair_checker``
(``a_released_behind_cumack``, ``a_released_behind_offer``,
``a_released_behind_fetch``). The lines below add the rest.

``sal_tracker_bind.sv`` gains four connections, and
``sal_tracker_checker.sv`` the matching ports and the cancellation check:

.. code-block:: systemverilog

    .pipe_nack_push   (pipe_nack_push),
    .pipe_nack        (pipe_nack),
    .pipe_range_update(pipe_range_update),
    .wheel_track_exp  (wheel_track_exp),

.. code-block:: systemverilog

    input logic          pipe_nack_push,
    input nack_t         pipe_nack,
    input range_update_t pipe_range_update,
    input expiry_t       wheel_track_exp,

    // TIMER LIVENESS
    // A range's timer lives from the arm the wheel takes until a cancel is
    // taken, the range is written IDLE, or its expiry is taken.
    logic         [RANGES-1:0]              timer_live_q;
    logic         [RANGES-1:0][WHEEL_W-1:0] timer_slot_q;
    logic         [RANGES-1:0]              range_killed;
    range_index_t                           cmd_index;
    range_index_t                           exp_index;
    logic                                   cmd_taken;
    logic                                   exp_live;
    logic         [2:0]                     exp_ok_q;
    range_index_t [2:0]                     exp_index_q;

    assign cmd_index = {track_wheel_cmd.group, track_wheel_cmd.block};
    assign exp_index = {wheel_track_exp.group, wheel_track_exp.block};
    assign cmd_taken = track_wheel_cmd_valid && wheel_track_cmd_ready;

    always_comb begin
      for (int r = 0; r < RANGES; r++) begin
        range_killed[r] = (cmd_taken && (track_wheel_cmd.op == WHEEL_CANCEL) && (cmd_index == range_index_t'(r)))
            || (pipe_range_update.valid && (pipe_range_update.group == group_t'(r / WINDOW_BLOCKS))
                && pipe_range_update.state_en[r%WINDOW_BLOCKS]
                && (pipe_range_update.state[r%WINDOW_BLOCKS] == RANGE_IDLE));
      end
    end

    assign exp_live = wheel_track_exp_valid && track_wheel_exp_ready && timer_live_q[exp_index]
        && !range_killed[exp_index] && (wheel_track_exp.slot == timer_slot_q[exp_index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_live_q <= '0;
        exp_ok_q     <= '0;
      end else begin
        for (int r = 0; r < RANGES; r++) begin
          if (cmd_taken && (track_wheel_cmd.op == WHEEL_ARM) && (cmd_index == range_index_t'(r))) begin
            timer_live_q[r] <= 1'b1;
          end else if (range_killed[r] || (exp_live && (exp_index == range_index_t'(r)))) begin
            timer_live_q[r] <= 1'b0;
          end
        end
        exp_ok_q <= {exp_ok_q[1] && !range_killed[exp_index_q[1]],
                     exp_ok_q[0] && !range_killed[exp_index_q[0]], exp_live};
      end
    end

    always_ff @(posedge clk) begin
      if (cmd_taken && (track_wheel_cmd.op == WHEEL_ARM)) begin
        timer_slot_q[cmd_index] <= track_wheel_cmd.slot;
      end
      exp_index_q <= {exp_index_q[1:0], exp_index};
    end

    // CANCELLATION
    a_nack_from_live_timer :
    assert property (@(posedge clk) disable iff (!checks_on)
        pipe_nack_push |-> exp_ok_q[2] && (exp_index_q[2] == {pipe_nack.group, block_idx(pipe_nack.base)}));

``sal_aggr_bind.sv`` gains these connections. The two state vectors are the
packed per-group records of the send state (95 bits, own ACK in bits 94 to
71) and of the child table (90 bits, alive in bits 89 to 82, known in bits
81 to 74):

.. code-block:: systemverilog

    .ack_commit      (ack_sent),
    .ack_out         (out_d),
    .send_state      (state_q),
    .table_state     (u_table.state_q),
    .row_write       (u_table.row_write),
    .row_group       (u_table.c_event_q.group),
    .row_acks        (u_table.row_wdata),
    .table_nack_valid(table_nack_valid),
    .table_nack_ready(table_nack_ready),
    .table_nack      (table_nack),

``sal_aggr_checker.sv`` gains the ports and checks:

.. code-block:: systemverilog

    input logic                           ack_commit,
    input tx_ctl_t                        ack_out,
    input logic    [GROUPS-1:0][94:0]     send_state,
    input logic    [GROUPS-1:0][89:0]     table_state,
    input logic                           row_write,
    input group_t                         row_group,
    input psn_t    [CHILDREN-1:0]         row_acks,
    input logic                           table_nack_valid,
    input logic                           table_nack_ready,
    input nack_t                          table_nack,

    // CHILD ACKS AS STORED
    psn_t [GROUPS-1:0][CHILDREN-1:0] child_ack_q;

    always_ff @(posedge clk) begin
      if (row_write) begin
        child_ack_q[row_group] <= row_acks;
      end
    end

    // MINIMUM
    for (genvar g = 0; g < GROUPS; g++) begin : g_minimum
      a_ack_within_own :
      assert property (@(posedge clk) disable iff (!checks_on)
          ack_commit && (ack_out.group == group_t'(g)) |-> !psn_before(send_state[g][94:71], ack_out.psn));

      for (genvar c = 0; c < CHILDREN; c++) begin : g_child
        a_ack_within_child :
        assert property (@(posedge clk) disable iff (!checks_on)
            ack_commit && (ack_out.group == group_t'(g)) && table_state[g][82+c] && table_state[g][74+c]
            |-> !psn_before(child_ack_q[g][c], ack_out.psn));
      end
    end

    // UNION
    bitmap_t asked_q[logic [GROUP_W+PSN_W-1:0]];

    function automatic bitmap_t asked_bits(input group_t group, input psn_t base);
      return asked_q.exists({group, base}) ? asked_q[{group, base}] : '0;
    endfunction

    always_ff @(posedge clk) begin
      if (table_nack_valid && table_nack_ready) begin
        asked_q[{table_nack.group, table_nack.base}] <= asked_bits(table_nack.group, table_nack.base)
            | table_nack.bitmap;
      end else if (track_aggr_nack_valid && aggr_track_nack_ready) begin
        asked_q[{track_aggr_nack.group, track_aggr_nack.base}] <= asked_bits(track_aggr_nack.group,
            track_aggr_nack.base) | track_aggr_nack.bitmap;
      end
    end

    a_nack_union :
    assert property (@(posedge clk) disable iff (!checks_on)
        aggr_tx_ctl_valid && tx_aggr_ctl_ready && (aggr_tx_ctl.opcode == OP_NACK)
        |-> (aggr_tx_ctl.bitmap & ~asked_bits(aggr_tx_ctl.group, aggr_tx_ctl.psn)) == '0);

The own tracker and the child table never hand over NACKs in the same cycle,
because the filter takes the table first, so one update per cycle is enough.
``a_ack_within_child`` fails in simulation whenever the case above occurs.

``sal_repair_bind.sv`` gains ``.pop_hold(pop_hold),``, and
``sal_repair_checker.sv`` gains the port ``input psn_hold_t pop_hold,`` and,
inside its ``g_group`` loop:

.. code-block:: systemverilog

    a_released_behind_pop :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_hold.valid && (pop_hold.group == g) |-> !psn_before(pop_hold.psn, released[g]));

Limits
------

- Depths count cycles after the init sweep. The cancellation and union
  proofs cover a few protocol round trips, not the long sequences the
  simulation runs.
- The harnesses keep settings constant and use groups 0 and 1. The proofs
  say nothing about settings changed while a group is enabled.
- The release proof leaves out REPAIRs of an old epoch, which the simulation
  checker handles with its stale flag.
- The wheel is not part of the cancellation proof. Its own checks (a cancel
  clears its bit, an expiry names the current slot) are the simulation
  assertions in ``sal_wheel_checker``.
