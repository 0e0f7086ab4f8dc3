Formal proofs
=============

We prove four properties of the design with SymbiYosys. Yosys reads the RTL
and the harnesses with its built-in SystemVerilog frontend (``read_slang``).
Every harness sits in ``formal/`` as a module ``sal_<name>_formal`` with one
``.sby`` file, and ``make formal`` runs every task in
``build/formal/<task>``, as many at a time as ``FORMAL_JOBS`` (the number of
cores unless set). It prints one line per task with its wall-clock and CPU
seconds and a ``N passed, N failed`` summary, and it exits non-zero when a
task fails, ends undecided or runs out of time (``FORMAL_TIMEOUT``, 900 s per
task). CI runs ``make formal``, and on two cores the nine tasks must finish
in about 10 minutes.

The units are proved as written. Only the behavioural model behind the RAM
wrapper is replaced (see RAM stand-in below). The harnesses drive the unit's
ports, watch a few internal signals by hierarchical name, and state their
properties as immediate assertions, which is the form the frontend takes.

Results
-------

Times are wall-clock seconds of one ``make formal`` run with two tasks at a
time (``FORMAL_JOBS=2``), on an eight-core machine that other jobs kept at a
load average of about 2 to 3. The run took 3.4 minutes and 7.0 CPU-minutes,
and every task passed. The last column names the concurrent
assertion that carries the same property in simulation (see Assertions for
the bound checkers).

.. list-table::
   :header-rows: 1
   :widths: 13 24 15 11 11 10 16

   * - Task
     - Property
     - Harness and size
     - Engine
     - Depth
     - Time, result
     - Twin in simulation
   * - ``window-prove``
     - PSN window and ring limit arithmetic
     - ``sal_window_formal``, whole PSN space
     - smtbmc bitwuzla
     - full proof (combinational)
     - 4 s, pass
     - ``a_data_in_window``, ``a_high_inside_window``,
       ``a_limit_follows_consumer``
   * - ``cancel-bmc``
     - a canceled range never produces a NACK
     - ``sal_cancel_formal``, groups 0 and 1, one watched range
     - ``abc dc2; bmc3``
     - bounded, 20 cycles
     - 52 s, pass
     - ``a_nack_from_live_timer``
   * - ``cancel-cover``
     - reach of the above
     - same
     - smtbmc yices
     - 20 cycles
     - 45 s, pass
     - none
   * - ``aggr-minimum``
     - ACK upstream never beyond a counted child nor the own value, and never
       behind the previous ACK
     - ``sal_aggr_formal``, groups 0 and 1, children 0 and 1, ACKs only
     - ``abc scorr; dc2; bmc3``
     - bounded, 12 cycles
     - 62 s, pass
     - ``a_ack_within_own``, ``a_ack_within_child``, ``a_ack_not_backwards``
   * - ``aggr-union``
     - a forwarded NACK asks only for PSNs some input NACK asked for
     - ``sal_aggr_formal``, groups 0 and 1, eight children
     - smtbmc yices ``--nopresat``
     - bounded, 18 cycles
     - 67 s, pass
     - ``a_nack_union``
   * - ``aggr-cover``
     - reach of the above
     - same
     - smtbmc yices
     - 10 cycles
     - 17 s, pass
     - none
   * - ``release-cumack``
     - released PSN never beyond the cumulative ACK
     - ``sal_release_formal``, groups 0 and 1, 16 fetch holds
     - smtbmc yices
     - full proof (3-induction)
     - 47 s, pass
     - ``a_released_behind_cumack``
   * - ``release-holds``
     - released PSN never beyond a REPAIR answered, offered or fetched
     - same
     - ``abc dc2; bmc3``
     - bounded, 16 cycles
     - 97 s, pass
     - ``a_released_behind_pop``, ``a_released_behind_offer``,
       ``a_released_behind_fetch``
   * - ``release-cover``
     - reach of the above
     - same
     - smtbmc yices
     - 14 cycles
     - 13 s, pass
     - none

A cover task fails when any of its cover statements is not reached, so a
bounded proof whose interesting events lie beyond its depth does not pass
quietly. Four tasks are still bounded (``cancel-bmc``, ``aggr-minimum``,
``aggr-union`` and ``release-holds``). Run as proofs with ``abc pdr`` and
the RAM stand-in, ``cancel-bmc`` and ``release-holds`` had proved none of
their assertions after 15 minutes each. With ``scorr`` ahead of it (see
Engines), ``pdr`` proved only two row checks of the RAM stand-in in eight
minutes of ``release-holds`` with 16 fetch holds. The aggregator section
below says what we tried for the minimum.

Engines
-------

Three of the four bounded tasks run ABC instead of an SMT solver. SymbiYosys
hands ABC the model as an and-inverter graph, and ABC rewrites it (``dc2``)
before it unrolls it with ``bmc3``. For ``aggr-minimum`` ABC first merges
every register that an induction from the start state shows to be constant
or equal to another (``scorr``). That cuts the registers from 9,775 to 2,755
and the gates by two thirds, and the last cycle then takes well under a
minute instead of almost 5 minutes with bitwuzla. ``cancel-bmc`` and
``release-holds`` gain less from ``scorr`` than it costs, so they use
``dc2`` alone. ``aggr-union`` stays with yices, which beat ABC there, and
the covers and the induction keep smtbmc.

The times below were taken with each task alone, at load averages of 3 to
30, so they compare engines only roughly.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Task
     - Before
     - Now
   * - ``aggr-minimum``
     - smtbmc bitwuzla, 473 s
     - ``abc scorr; dc2; bmc3``, 109 s
   * - ``cancel-bmc``
     - smtbmc yices, 185 s
     - ``abc dc2; bmc3``, 46 s
   * - ``aggr-union``
     - smtbmc yices, 137 s
     - smtbmc yices ``--nopresat``, 116 s
   * - ``release-holds``, 16 fetch holds
     - smtbmc yices, over 5 minutes on cycle 12 alone
     - ``abc dc2; bmc3``, 131 s

Neither ``--nomem`` (bitwuzla, 482 s) nor yices helped ``aggr-minimum``, and
bitwuzla was slower than yices on ``aggr-union``. With ``scorr``,
``aggr-union`` took 232 s and ``release-holds`` 218 s, and the sweep of
``cancel-bmc`` had not ended after 5 minutes. A failing ``bmc3`` task still
writes its counterexample as a VCD file, which we checked with a
deliberately wrong assertion.

By default smtbmc checks before each cycle that the assumptions can still be
met (``--presat``) and stops the task when they cannot. ``bmc3`` and
``--nopresat`` have no such check, so a contradiction among the assumptions
would let those tasks pass without checking anything. The cover tasks reach
their events under the same assumptions. The aggregator and cancellation
harnesses passed that check over their full depths in their last runs under
smtbmc, which came before their frame counts and stale marks were added, and
the release harness with 16 fetch holds passed it to 16 cycles with its
properties off.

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

RAM stand-in
------------

Every RAM of the proved units sits behind ``sal_ram_1p`` and is addressed
with the group in its upper bits. The harnesses give stimulus to groups 0
and 1 only, so after the init sweep only the lowest eighth of each RAM is
used. ``formal/sal_ram_1p_formal.sv`` is read instead of the wrapper in every
sequential task except ``release-cumack``. It holds only that eighth, which
is 2 of the 16 rows of the child table and 16 of the 128 words of every other
RAM (child addresses, NACK filter and holdoff entries, tracker range words,
pending words of the repair engine). It reads and writes those words exactly
as the wrapper's model does, and asserts that no other word is requested.
That assertion is checked with the task's own properties from the start
state on. The init sweep writes every word, so the simulation that builds
the start state reports it as failing, and those warnings are expected.

The row check is not inductive on its own, because an induction may start
with a group above 1 in a pipeline stage. The induction of
``release-cumack`` therefore keeps the wrapper's full model.

The stand-in removes the rows that no stimulus reaches but that the solver
had to carry as state, which is most of the RAM bits of every model. At the
same depths it brought ``aggr-minimum`` from 2,392 s to 947 s, ``aggr-union``
from 780 s to 296 s and ``release-holds`` from 280 s to 131 s. The earlier
figures come from a run at a load of 15 to 40, so part of the gain is the
quieter machine.

PSN window arithmetic
---------------------

``sal_window_formal`` has no state. It takes a base, a cumulative ACK, two
PSNs, a consumer PSN and a ring size as free inputs and checks the package
functions against reference arithmetic written out in 25 and 26 bits. A
one-step proof therefore covers the whole PSN space, wrap included.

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
- The tracker keeps the ring limit L = consumer + 2^RING_LOG2 in a register
  and compares PSNs with L rather than with the consumer PSN. For RING_LOG2
  from 9 to 24, ``at_limit(p, L)`` holds exactly when (p - consumer) mod
  2^24 lies in [2^RING_LOG2, 2^23), and ``ack_limited(b, L)`` holds exactly
  when (b - consumer) mod 2^24 is below 2^23 and b - consumer + 512 exceeds
  2^RING_LOG2. These are the specification's ring limit and own ACK rules.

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
closed or stopped again at any time. The settings of the other groups stay at
their reset values, so their registered ring limits stay constant.

Frames carry the stamps that the frame receiver gives them. In the cycle a
segment or control frame is first offered it takes its group's current
tracker epoch (``track_rx_epoch``), and a control frame also takes the count
of frames ahead of it. That count is the number of frames the tracker has
taken from either queue, plus one if a segment is already waiting. No run of
the harness is long enough for an epoch to come round, so no frame carries a
stale mark. When a segment and a control frame are first offered in the same
cycle, a free input decides which came first. A frame keeps its stamps while
it waits, so a group opened, closed or stopped meanwhile leaves it with an
old epoch, and the tracker takes it with no effect.

A symbolic range (group and block, constant per run) is watched. Its timer
is live from the cycle the wheel takes an ARM until the wheel takes a CANCEL,
the tracker writes the range IDLE, or its expiry is taken. The assertion says
that every NACK the pipeline pushes for the range comes from an expiry taken
three cycles before while the timer was live with the same slot, and with no
cancel of the range since. A cancel in the cycle the expiry is taken wins.

The covers show the first NACK of the range at cycle 15, a CANCEL taken
while the wheel shows the range's expiry at cycle 17, and an expiry
of a dead timer taken at cycle 2. Bounded to 20 cycles, no counterexample
exists.

Aggregator minimum and union
----------------------------

``sal_aggr_formal`` runs ``sal_aggr`` with its child table, its minimum
stages and its NACK filter. Child frames are ACKs and NACKs with any field
but the frame stamp, the epoch and the stale mark, held until taken. Child
addresses stay at their reset value, so a frame passes the address check
when its source address is 0. The environment keeps the own tracker's ACK
moving forward by less than two windows at a time, and the first own value
after an open without join is START_PSN. The highest PSN + 1 of a group with a known own value is at or
after both the own and the reported value and less than 2^22 ahead of them,
and it never moves back while the group stays enabled, as the tracker's *h*
never does.
Without the 2^22 bound a child could report a value 2^23 away from the
reported value, where the order of PSNs is not defined.

No frames for the tracker are modelled. Both frame counts of the aggregator
and the stamp of every child frame are tied to one constant, so a child ACK
beyond *h* + 1 never waits for the frames queued before it and is judged as
soon as it reaches the table. The tracker epoch and the epoch of every child
frame are tied to zero, so no child frame is of an old run.

Minimum. An ACK is checked in the cycle the aggregator commits its value, the
cycle it enters the output register. The value must not be beyond the own
value, nor beyond the stored ACK of any child that counts in that cycle
(alive, reported since the enable and not waiting), and it must not be
before the group's previous ACK since the open. The stored ACK of a child is
the last ACK the table took from it, copied from the table's write of that
child's lane.

Union. A symbolic group, block base and bit are watched. A NACK sent upstream
that carries the bit must follow a NACK taken from a child (after the address
check) or from the own tracker that carried it.

The minimum task runs a smaller configuration than the union and cover
tasks, which keep all eight children and NACKs:

- Child frames name children 0 and 1 only, and CHILD_MASK enables only
  those two, so six of the eight lanes of a row stay empty.
- Child frames are ACKs, and the own tracker sends no NACK. A forwarded
  NACK only holds an ACK back from the output register, as a stalled
  transmitter does, and marks its child heard, which only postpones a drop.
  The transmitter stalls freely and MISSED_LIMIT is free, so both still
  happen.

In that configuration the minimum holds to 12 cycles. A child's report
reaches a committed ACK after nine cycles at the earliest (see the covers
below), so the depth covers a first report and a commit, or two reports in
flight, but not the long drop and readmission sequences the simulation runs.

A full proof is still open. With the RAM stand-in, ``abc pdr`` ran for eight
minutes to frame 17 without proving any of the assertions. On the model as
written, ``abc bmc3`` and ``btormc`` were no faster than the SMT solvers
past cycle 9, and yices, which was ahead of bitwuzla up to cycle 10, spent
over 15 minutes on cycle 11. After ``scorr`` (see Engines) ``bmc3`` takes
all 12 cycles in well under a minute. ``pdr`` after ``scorr`` proved the own
value check of both groups for every depth, with the RAM row checks and the
checks of the six children that never count, but after eight minutes the
previous ACK and the counted children 0 and 1 were still open. Restricting
every PSN input to 1,024 values above a free anchor, or giving stimulus to
one group only, did not make the deeper cycles cheap either, and we dropped
both. Before the child table was split, an induction over six cycles helped
by facts on the send state, the stored ACK of each known child, the bounds
of counted ACKs and the settled minimum of a quiet group passed its base
case, but its last step was still open after 30 minutes. It needs further
facts for the two minimum stages and for the groups without stimulus, whose
state an induction leaves free, and we have not written them. The task
therefore stays bounded at the depth it had.

The aggregator takes the minimum from the child table and the own value
once the table holds no event of the group, registers it, and commits no
ACK of a group in the cycle after the table or the own value of that group
changed. An earlier design kept the minimum in a register one cycle behind
the table without that gate, and this proof found the gate opening on a
minimum without the report that opened it. The child checks, run on their
own, also found a child that reported exactly 2^23 after *h* + 1 and was
taken, which the design now refuses.

The covers reach a readmitted child at cycle 5, a forwarded NACK at cycle 7
and an ACK with live children at cycle 9, since a child's report now passes
the address check, the read, compute and write-back stages and two minimum
stages before the minimum is registered. The union holds to 18 cycles.

Released PSN
------------

``sal_release_formal`` runs ``sal_repair`` with its CONFIRM queue, tail
timer and release logic. A scheduler model supplies the next PSN, which
starts at START_PSN and steps by one while the window of the cumulative ACK
allows. It asks for one pop at a time, offers a found REPAIR to a model of
the host DMA until the DMA takes it, and stops showing the offer once its
group is opened or closed. The DMA model drives all 16 fetch holds, one per
1 KiB transmit-buffer slot. It takes a job into the hold of any free slot
that a free input names, so up to 16 jobs can be live at once, and it may
free any slot in any cycle. A real job of two to four slots holds its PSN in
the entry of its first slot and leaves the other entries empty, which is one
of the cases the free choice includes. A slot taken from an offer of the old
epoch, or whose group is opened while it is busy, belongs to the old epoch
and is left out of the check. The DMA may also stop group 0 or 1 with an AXI
error in any cycle. ACKs and NACKs from the root have any value except their
flags, which are held at zero. PARTIAL and the LAST spacing (ACK_INTERVAL is
held at 0 and the transmitter's DATA notices are tied off) only decide when
a SYNC leaves, never a released PSN, and holding them keeps the model small
enough for the bounded task. TAIL_INTERVAL is held at 1 µs for the same
reason. The free blocked and DATA inputs then still start or withhold a
probe at nearly any tick, and the control output may stall at any time, so
the CONFIRM queue sees the same orders of SYNC and CONFIRM.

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
10, and a job in the last slot (15) whose PSN equals the released PSN at
cycle 12.

Assertions for the bound checkers
---------------------------------

Every property also belongs in the bound checkers, run in simulation. The
window arithmetic needs nothing new, because its cases on live signals are
already there: ``a_data_in_window`` in ``sal_sched_checker`` and
``a_high_inside_window`` in ``sal_tracker_checker``. The released PSN against
the cumulative ACK, a pop answer, the offer and the slots is in
``sal_repair_checker`` (``a_released_behind_cumack``,
``a_released_behind_pop``, ``a_released_behind_offer``,
``a_released_behind_fetch``), and so are the facts of the induction
(``a_next_in_window``, ``a_stage2_current``, ``a_release_offset_bounded``,
``a_release_minimum_bounded``, ``a_release_groups_distinct``). The checker
holds them for all 16 groups and every flag value. The lines below add the
rest.

The cancellation property runs in simulation as ``a_nack_from_live_timer``
in ``sal_tracker_checker``. It keeps the harness's timer shadow for all 128
ranges at once instead of one watched range. A timer lives from the arm the
wheel takes until a cancel is taken, the range is written IDLE or its expiry
is taken. Every NACK the pipeline pushes must come from the expiry of a
live timer of its range three cycles before, with no cancel since. The same
checker holds ``a_limit_follows_consumer``, which ties the registered ring
limit to the consumer PSN and RING_LOG2 of the cycle before, so the ring
limit proof above applies to the live signals.

The wheel's side is ``a_exp_armed`` in ``sal_wheel_checker``. Every expiry
taken must match an arm the wheel took for that range and slot, and a
cancel or a new arm of the range removes the earlier arm. An expiry on offer
is withdrawn when a command names its range. ``a_exp_not_early`` adds that
an expiry is shown only after the pointer has made every step its arm owed.
The cover statements of ``cancel-cover`` have no twin in simulation, because
the checkers hold assertions only.

``sal_aggr_checker`` holds the aggregator's properties as concurrent
assertions. ``a_ack_within_own``, ``a_ack_within_child`` and
``a_ack_not_backwards`` state the minimum, ``a_ack_from_settled_table`` the
commit rule (no ACK of a group is committed while the table's compute stage
holds an event of that group), and ``a_nack_union`` the union. The bind
connects the commit signals, the packed send state and child table records,
the child table's row writes and the NACKs the filter takes from the table.

Limits
------

- Depths count cycles after the init sweep. The cancellation and union
  proofs cover a few protocol round trips, not the long sequences the
  simulation runs.
- The harnesses keep settings constant and use groups 0 and 1. The proofs
  say nothing about settings changed while a group is enabled.
- The minimum is proved with two of the eight children and without NACKs
  (see above). The union and the covers use all eight.
- The RAMs hold only the rows of groups 0 and 1 (see RAM stand-in). A request
  for any other row fails the task, so the cut loses no behaviour of the
  groups under stimulus.
- The release proof leaves out REPAIRs of an old epoch, which the simulation
  checker handles with its stale flag. It also holds the ACK flags and
  ACK_INTERVAL at zero and TAIL_INTERVAL at 1 µs, so the PARTIAL backoff and
  the LAST spacing of the tail timer are covered by the repair unit
  testbench only.
- The aggregator proofs leave out the wait of a child ACK for the frames
  queued before it and the drop of a child frame of an old run, which only
  the simulation reaches.
- The wheel is not part of the cancellation proof. Its own checks
  (``a_exp_armed`` and ``a_exp_not_early``) run in simulation only.
