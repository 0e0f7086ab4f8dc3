Mutation testing
================

We check that the unit tests catch faults by running them against
deliberate test bugs: one-line faults in the RTL, each applied to a copy of
the working tree and never to the tree itself. ``dv/mutants.tsv`` holds
one row per fault with the unit, the file and line, whether the line is
control or data logic, the operator, the old and new text, and the test
that must catch it. The test is a name from a ``tests.list``, optionally
followed by extra plusargs.

Drawing rows
------------

``scripts/mutants.py draw`` picks lines with ``shuf`` from a fixed random
source, so a draw can be repeated. Control lines are those that name a
valid, ready, enable, state, busy, pending, done, stall, accept, grant,
issue, start, last, error or init signal. Half of all rows are on control
lines. Each drawn line gets the first operator of a fixed list that
applies to it (``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped,
comparisons widened or narrowed, ``+`` and ``-`` swapped, a constant bit
flipped, a ``!`` or ``~`` dropped, ``&`` made ``|``).

The table is committed before any run. A row leaves it only when its fault
does not build or its line is gone, and a later draw only adds rows.

Running rows
------------

``make mutants`` runs the rows of every unit whose tests all passed in
both simulators in the same build folder (it runs them first if their
results are missing). ``scripts/mutants.py run --all`` also runs the rows
of units whose tests fail. For every row the copy is first linted with
Verilator ``-Wall`` on the test's bench, and a row that fails lint does not
build. The test then runs in the simulator. Each test also runs once
without a fault, and a row counts as killed only when that clean run
passes and the faulty run fails. A time-out or a missing result is
undecided and fails the target, as does a survivor without a waiver.

A survivor needs a new test or an equivalence proof,
``scripts/mutants.py prove <id>``. The proof reads the unit with and without
the fault into Yosys, matches nets and flops by name, proves every matched
net over the last five cycles (``equiv_simple -seq 5``) and closes the rest
by induction (``equiv_induct``). It passes only when every net is proved.
eqy, which runs the same passes on one partition per net, was still
partitioning ``sal_regs`` after 14 minutes, so the whole unit goes to one
Yosys run. At most two survivors may be waived, each with its reason in the
table's ``waiver`` column.

A row proved equivalent is decided but can only survive a test run, so
``make ci`` leaves it out of ``MUTANT_IDS``.

Results
-------

Every row in ``MUTANT_IDS`` was run in the simulator by ``make mutants``
in the last recorded ``make ci``, on the current RTL. The line numbers are
those of the draw, and the runner found every line by its text.

===  =======  ===============================  =======  =================  ==========
Id   Unit     Line                             Class    Test               Outcome
===  =======  ===============================  =======  =================  ==========
1    frame    ``sal_frame_tx.sv`` 165          control  frame_tx_source    killed
2    frame    ``sal_frame_rx.sv`` 205          control  frame_rx_receiver  killed
3    frame    ``sal_frame_tx.sv`` 264          data     frame_tx_source    killed
4    frame    ``sal_frame_rx_check.sv`` 94     data     frame_rx_receiver  killed
5    dma      ``sal_dma_read.sv`` 135          control  dma_source         killed
8    dma      ``sal_dma_place.sv`` 442         data     dma_receiver       killed
10   tracker  ``sal_tracker_range.sv`` 100     control  tracker            killed
15   aggr     ``sal_aggr_table.sv`` 696        data     aggr_random        killed (3)
16   aggr     ``sal_aggr_table.sv`` 281        data     aggr_random        killed
18   wheel    ``sal_wheel.sv`` 73              control  wheel              killed
19   wheel    ``sal_wheel.sv`` 128             data     wheel              killed
20   sched    ``sal_sched.sv`` 176             control  sched_random       killed
21   repair   ``sal_repair.sv`` 342            control  repair_random      killed
22   regs     ``sal_regs.sv`` 211              control  regs_receiver      killed
23   sched    ``sal_sched.sv`` 161             control  sched_random       killed (1)
24   repair   ``sal_repair.sv`` 407            control  repair_random      killed
25   sched    ``sal_sched.sv`` 370             data     sched_random       killed
28   sched    ``sal_sched.sv`` 441             data     sched_random       killed
29   repair   ``sal_repair_tail.sv`` 74        data     repair_directed    killed
30   regs     ``sal_regs.sv`` 409              data     regs_receiver      equivalent (2)
31   sched    ``sal_sched.sv`` 150             data     sched_random       equivalent (2)
32   regs     ``sal_regs.sv`` 399              data     regs_receiver      equivalent (2)
33   aggr     ``sal_aggr.sv`` 268              control  aggr_random        killed
34   tracker  ``sal_tracker.sv`` 370           control  tracker            killed
36   dma      ``sal_dma_place.sv`` 190         data     dma_receiver       killed
39   tracker  ``sal_tracker_place.sv`` 134     data     tracker            killed (3)
40   repair   ``sal_repair_tail.sv`` 80        data     repair_directed    killed
41   aggr     ``sal_aggr.sv`` 266              control  aggr_random        killed
42   wheel    ``sal_wheel.sv`` 286             control  wheel              killed
43   dma      ``sal_dma_place.sv`` 340         control  dma_receiver       killed
===  =======  ===============================  =======  =================  ==========

Of the 30 rows, 27 were killed and three are proved equivalent (on earlier RTL, see note 2). No row is
waived. The hangs of rows 5 and 8 now end at the cycle watchdogs of the
DMA and aggregator benches, and the checks that fired in those runs fail the
test first.

1. ``any_group_event`` with ``&&`` in place of the first ``||`` stops a group
   that opens or closes alone from counting as a group event, so a pick in
   flight is not thrown away. ``sched_random`` now opens or closes one group
   in the snapshot, tournament or decision cycle of a pick in about one
   iteration in twenty, and expects nothing to be offered from that pick
   and the next pick to follow the model.
2. Proved with ``scripts/mutants.py prove``, which took 2 min (row 31), 24 min
   (row 30) and 22 min (row 32) on a loaded machine. Rows 30 and 32 were proved
   again, in about 4 min each, after the register block dropped the counters
   a build never moves, and once more (7 min and 3.5 min on a loaded machine)
   after it dropped the register fields of the other build. In rows 30 and
   32 the written value is masked to the field's bits, so a value equal to
   the bound is the bound itself. The proof reads ``sal_regs`` with its
   default ``BUILD``, the source. SEG_LEN is a source field, so the line of
   row 32 is not built in the receiver that its test ``regs_receiver``
   runs. In row 31 a sum equal to the lower bound has that bound
   in its low bits. Row 31 was proved again (2 min) on the scheduler as it
   is now, after its room and withdraw changes.
3. The line of row 15 gained a term that leaves events of an old run out of
   the count. The row applies the same fault, the first ``&&`` made ``||``,
   to the line as it reads now. The line of row 39 gained the LOST
   register's stale mark, which now compares with the group's run count,
   and the row applies the same ``!=`` made ``==`` to it, at its new line
   134.

Removed rows:

- Row 11 (``sal_tracker_place.sv`` 197) and row 27 (``sal_regs.sv`` 517)
  widen a generate loop by one, so the loop selects past the end of a
  vector and Verilator ``-Wall`` refuses the design. Row 32 was drawn to
  replace row 27.
- Row 14 (``sal_aggr_table.sv`` 403) is gone, because the line it changed
  is no longer in the file. Row 33 was drawn to replace it.
- Rows 7 (``sal_dma_place.sv`` 149), 9 and 12 (``sal_tracker_pipe.sv`` 672
  and 529) and 26 (``sal_repair_ctl.sv`` 106) are gone, because the
  pipelining rewrote their lines. Rows 34 to 37 were drawn to replace them.
  Rows 35 (``sal_tracker_range.sv`` 238) and 37 (``sal_repair.sv`` 668)
  widen a generate loop and do not build, so rows 39 and 40 were drawn in
  their place.
- Row 13 (``sal_aggr_table.sv`` 82) is gone, because the address table and
  its initialisation moved into ``sal_aggr_address`` under a new signal
  name. Row 41 was drawn to replace it, and the aggregator's new file is in
  the draw pool.
- Row 17 (``sal_wheel.sv`` 90) is gone, because the wheel's pointer now
  waits for the read of the previous slot rather than for a drain. Row 42
  was drawn to replace it.
- Row 6 (``sal_dma_read.sv`` 519) is gone, because the transmit buffer's
  slot index on that line became ``tx_slot_t``. Row 43 was drawn to replace
  it, from a pool that now holds ``sal_dma_read_alloc.sv``.
