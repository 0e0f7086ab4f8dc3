Synthesis and timing
====================

Both builds are synthesized flat from their file lists (``rtl/sal_source.f``
and ``rtl/sal_receiver.f``) at the slow corner of IHP SG13G2 (1.08 V, 125 C).
Synthesis reads the slow standard-cell Liberty and the slow Liberty of every
SRAM macro that the RAM wrappers can pick, and estimates wires from the
technology LEF and the RC values of the layout flow. The clock-gate, signal
hold and ``sg13g2_dfrbp_2`` cells are not used, as in the layout flow. Which
tool runs the step is written in ``tools/README.rst``.

``make synth`` runs both builds and prints one summary for each. The netlist,
the reports and ``summary.txt`` of a build are written to
``build/syn/<build>/``. ``make synth-source`` and ``make synth-receiver`` run
one build alone.

Constraints
-----------

Both builds share ``syn/sal.sdc``. It is the only timing input of synthesis
and of the layout.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock on ``clk``
     - 10.417 ns (96 MHz)
     - The one clock of the block.
   * - Input delay on every input but ``clk``
     - max 3.125 ns, min 0
     - The MAC, AXI and APB partners run on ``clk`` and drive from flops, so
       we give each side 30 % of the period. ``rst_n`` gets the same delays,
       though its paths are false.
   * - Output delay on every output
     - max 3.125 ns, min 0
     - The partners capture in flops, with the same 30 % share. A minimum of
       0 leaves all hold margin to the router.
   * - Driving cell on every input but ``clk``
     - ``sg13g2_buf_4``, pin ``X``
     - Each partner drives its flop output through a medium buffer, so an
       input's slew and delay grow with the load that we hang on it.
   * - Load on every output
     - 0.01384 pF
     - Four A pins of ``sg13g2_buf_4`` at 3.46 fF each (slow corner), which
       stands for the partner's inputs and the wire to them.
   * - False path from ``rst_n``
     - \
     - The port reaches only the reset synchronizer, whose assertion is
       asynchronous.
   * - False path to every asynchronous reset pin
     - until clock tree synthesis
     - Before placement the synchronized reset drives all flops through one
       net, so its recovery time means nothing. The layout removes this
       exception before clock tree synthesis (``syn/reset_timing.tcl``), and
       the buffered reset tree is timed from there on.

No other exception, derate or uncertainty is set. Hold is not timed in
synthesis.

Results
-------

Every figure in the tables of this section comes from one synthesis run of
each build by ``make synth`` on the RTL and constraints of the tree as it
stands. The figures move with each RTL change. On an earlier RTL, a second
run of ``make synth`` gave the same cells, registers, slacks and failing
endpoints in both builds.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Source build
     - Receiver build
   * - Cells
     - 124,766
     - 177,290
   * - Registers
     - 16,861
     - 29,620
   * - Area (um2)
     - 3,253,716
     - 4,702,906
   * - Of which SRAM macros (um2)
     - 1,429,391
     - 1,909,889
   * - Macros
     - 4 x RM_IHPSG13_1P_256x64, 4 x RM_IHPSG13_2P_1024x32
     - 3 x RM_IHPSG13_1P_64x64, 7 x RM_IHPSG13_1P_256x64, 1 x RM_IHPSG13_1P_256x32, 4 x RM_IHPSG13_2P_1024x32
   * - Latches
     - 0
     - 0
   * - Worst setup slack, layout estimate (ns)
     - +0.032
     - +0.002
   * - Worst setup slack, netlist as written (ns)
     - -0.8008
     - +0.4651
   * - Total negative slack, netlist as written (ns)
     - -8.9725
     - 0
   * - Failing endpoints, netlist as written
     - 16
     - 0

We give two slack figures because synthesis leaves part of the timing to the
layout. The layout estimate adds wires from a rough placement, the clock tree
and the buffering and sizing that the layout will do, and it is the figure
that synthesis builds towards. The netlist as written is timed with an ideal
clock, wire loads by fan-out and no repair, so a path that synthesis left
for the layout to size can show up as failing there. Synthesis found no
combinational loop and no net with several drivers (either would stop the
run), and no latch.

``make synth`` and ``make synth-check`` fail when either worst slack of a
build is negative. Both builds meet 96 MHz in the layout estimate. The
receiver also meets it in the netlist as written, and the source misses it
there on 16 endpoints, so ``make synth`` fails on this tree. They are the
room bits of the read path's allocator
(``u_host_dma.g_source.u_read.u_alloc.u_room``), reached from the issue
count of a read slot (``g_slot[*].u_issued``) through the test of which
jobs have all their reads back, the count of open slots and the sum of the
blocks that the room bits leave to active groups. Each group's room test is
worked out from registered state for every size a take can have, and the
offered job only selects among them, so the paths from the job into the
room bits no longer fail. The issue count's path to the same bits failed
behind them before, by 1.25 ns in a run of the allocator as it was.

Three paths that failed in the netlist as written on earlier trees no longer
fail. Each read slot keeps its older slots of the same group in flops, and
the queue push is found apart from the one-hot retirement choice, so no
group compare of the slots lies between a slot's job and the segment queue.
The group open and close pulses of the register block leave from flops,
formed in the setup phase of the GROUP_ENABLE write, so no APB input
reaches the units that they reset, among them the aggregator's per-group
state. The read-share unit works out its cap and spare flags with and
without the take of the cycle, and the take selects between them, so the
offered job no longer reaches the flags (``u_tags.u_share``) through the
share count.
The receiver's worst path of the netlist as written lies inside the wheel's
drain register (``u_wheel.u_drain``).

The layout is left to size what synthesis leaves, and the routed layouts
below meet the clock on both builds. Synthesis trades spare time for area,
so the worst slack of the layout estimate sits close to zero whenever a
build meets the clock, and a change anywhere in a build can move its worst
path to another unit.

Flops by unit
-------------

The table counts the flops that synthesis kept, by the top-level instance
that holds them (``registers.tsv`` of each build).

.. list-table::
   :header-rows: 1

   * - Unit (``make synth``)
     - Source build
     - Receiver build
   * - ``u_regs`` (``sal_regs``)
     - 4,327
     - 5,753
   * - ``u_tracker`` (``sal_tracker``)
     - \
     - 8,899
   * - ``u_aggr`` (``sal_aggr``)
     - \
     - 5,634
   * - ``u_repair`` (``sal_repair``)
     - 3,592
     - \
   * - ``u_frame_rx`` (``sal_frame_rx``)
     - 1,591
     - 4,261
   * - ``u_host_dma`` (``sal_host_dma``)
     - 4,770
     - 2,612
   * - ``u_sched`` (``sal_sched``)
     - 1,336
     - \
   * - ``u_frame_tx`` (``sal_frame_tx``)
     - 1,235
     - 1,007
   * - ``u_wheel`` (``sal_wheel``)
     - \
     - 1,444
   * - ``u_timebase`` and ``u_reset_sync``
     - 10
     - 10
   * - Total
     - 16,861
     - 29,620

These units hold more than 2,000 flops. The breakdowns were counted on the
RTL before the receiver's run counts and the source's stale marks, which
added 75 flops to the tracker and 19 to the source's frame receiver and
repair engine.



- ``u_regs``: the group registers (3,024 in the source, 4,160 in the
  receiver), the statistics counters with their pulse and carry flops (1,020
  for the 30 counters of the source, 1,258 for the 37 of the receiver) and
  the global registers (180 and 194). Each build holds only the register
  fields that it uses. The APB slave, the group open and close pulses with
  the edges formed in the setup phase (64) and the interrupt status take the
  rest (103 in the source, 141 in the receiver, which also holds a
  child-address access).
- ``u_tracker``: the per-group window base, highest PSN, block counts and
  ring state (1,904), the pending ranges with their timer slots (1,408), the
  own ACK state (1,200) and ring limits (848) of every group, the four
  pipeline stages (1,987, of which 141, 561, 790 and 495 in stages 1 to 4),
  and the done, placement, LOST and NACK queues.
- ``u_aggr``: the per-group ACK state (1,200) and child-table state
  (1,184), the minimum's two stages (676), the registered subtree minimum
  and own limit of every group (768), the NACK queue (375), the NACK filter
  (427) and the stage registers of the table and its address lookup (666,
  of which 81 carry the group's child state into stage C).
- ``u_repair``: the tail timers (624), the CONFIRM queue (432), the released
  PSN (400) and cumulative ACK (384) of every group, the pipeline stages,
  and the two age flops of each of the 128 held-PSN entries (256).
- ``u_frame_rx`` (receiver): the upstream and downstream control queues of
  eight events each (1,186 and 914), the segment queue with one entry for
  each of the sixteen buffer slots (973), each queue entry with its stale
  mark, the header capture (382), the check stage (209), the input beat
  (147), the slot map (``sal_slot_alloc``, 326, of which 288 are the slot
  lists and counts of the sixteen entries), the three registered frees
  ahead of it (15) and the slot count taken from the IP length (2).
- ``u_host_dma`` (source): the sixteen job slots of the read path (2,512),
  each with its job (34), its burst setup (60), its row of the age order,
  its row of older slots of the same group and its group (16 each), its issue and return counts (5 each) and its
  stale flag. The read tag unit holds 931, with the tag fields, the beat
  and buffer-write stages, the per-group in-flight, issue and return counts,
  the registered flags of the read share and the read ages. The block
  allocator (``sal_dma_read_alloc``) holds 470, of which 326 are in its slot
  map (``sal_slot_alloc``), and the rest the group sizes, the room bits for
  the scheduler and the active groups of the last age ticks. The release-record writer takes 228, the AR skid buffer 99
  and the segment queue 77.
- ``u_host_dma`` (receiver): the placement entries with their split address
  sums, the write data path with its W beat queue (875) and the job setup
  stage.

Memories
--------

Every array over 4,096 bits became SRAM macros. The aggregator asks its
wrappers for macros for its two smaller arrays as well. Arrays of 128 words
use 256-word macros, because the kit has no 128-word one-port macro of 64
bits.

.. list-table::
   :header-rows: 1

   * - Build
     - Instance
     - Words x bits
     - Built as (``make synth``)
   * - source
     - ``u_tx_buffer``
     - 1,024 x 128
     - 4 x RM_IHPSG13_2P_1024x32
   * - source
     - ``u_repair.u_pending``
     - 128 x 64
     - 1 x RM_IHPSG13_1P_256x64
   * - source
     - ``u_repair.u_held.u_table``
     - 128 x 146
     - 3 x RM_IHPSG13_1P_256x64
   * - receiver
     - ``u_rx_buffer``
     - 1,024 x 128
     - 4 x RM_IHPSG13_2P_1024x32
   * - receiver
     - ``u_tracker.u_state_ram``
     - 128 x 128
     - 2 x RM_IHPSG13_1P_256x64
   * - receiver
     - ``u_wheel.u_slot_ram``
     - 256 x 128
     - 2 x RM_IHPSG13_1P_256x64
   * - receiver
     - ``u_aggr.u_filter.u_table``
     - 128 x 146
     - 3 x RM_IHPSG13_1P_256x64
   * - receiver
     - ``u_aggr.u_table.u_address.u_address_ram``
     - 128 x 32
     - 1 x RM_IHPSG13_1P_256x32
   * - receiver
     - ``u_aggr.u_table.u_child_ram``
     - 16 x 192
     - 3 x RM_IHPSG13_1P_64x64

The group registers of ``sal_regs`` are not behind a RAM wrapper (see Flops
by unit). They are read by every unit at once, so they cannot move into a
one-port macro as they are.

Worst paths
-----------

The tables list the ten endpoints with the least slack in the netlist as
written, with the module that holds each register. A start at a macro is
given by the macro's wrapper. Both tables come from the runs under
Results.

.. list-table:: Source build (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Startpoint
     - Endpoint
   * - -0.8008
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[15]`` (``sal_dma_read_alloc``)
   * - -0.6751
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[0]`` (``sal_dma_read_alloc``)
   * - -0.6701
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[11]`` (``sal_dma_read_alloc``)
   * - -0.6645
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[6]`` (``sal_dma_read_alloc``)
   * - -0.6467
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[12]`` (``sal_dma_read_alloc``)
   * - -0.6288
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[1]`` (``sal_dma_read_alloc``)
   * - -0.6074
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[14]`` (``sal_dma_read_alloc``)
   * - -0.5695
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[8]`` (``sal_dma_read_alloc``)
   * - -0.5661
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[7]`` (``sal_dma_read_alloc``)
   * - -0.5186
     - ``u_host_dma.g_source.u_read.g_slot[6].u_issued.q[3]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_alloc.u_room.q[4]`` (``sal_dma_read_alloc``)

.. list-table:: Receiver build (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Startpoint
     - Endpoint
   * - +0.4651
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[82]`` (``sal_wheel``)
   * - +0.4654
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[101]`` (``sal_wheel``)
   * - +0.4658
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[77]`` (``sal_wheel``)
   * - +0.4889
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[90]`` (``sal_wheel``)
   * - +0.4890
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[66]`` (``sal_wheel``)
   * - +0.4893
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[67]`` (``sal_wheel``)
   * - +0.5016
     - ``u_wheel.u_drain.q[14]`` (``sal_wheel``)
     - ``u_wheel.u_drain.q[75]`` (``sal_wheel``)
   * - +0.5314
     - ``u_regs.g_global[13].g_rw.g_bit[0].g_field.u_reg.q[0]`` (``sal_regs``)
     - ``u_aggr.g_state[5].u_state.q[17]`` (``sal_aggr``)
   * - +0.5545
     - ``u_regs.g_global[13].g_rw.g_bit[0].g_field.u_reg.q[0]`` (``sal_regs``)
     - ``u_aggr.g_state[13].u_state.q[35]`` (``sal_aggr``)
   * - +0.5598
     - ``u_regs.g_global[13].g_rw.g_bit[0].g_field.u_reg.q[0]`` (``sal_regs``)
     - ``u_aggr.g_state[13].u_state.q[36]`` (``sal_aggr``)

Notes
-----

- Each statistics pulse is registered beside its counter, and the counter
  counts in two 16-bit halves whose carry comes from a flag flop. The APB
  slave registers its address decode in the setup phase, so no path runs
  from ``paddr`` to ``pready``, ``pslverr`` or ``prdata``. It also forms the
  open and close masks of a GROUP_ENABLE write in the setup phase and loads
  the pulses into flops one cycle ahead of ``pready``, so no APB input
  reaches the units that a pulse resets. The pacer
  registers its rate terms when PACE_RATE changes.
- The repair engine picks the group of a SYNC as a one-hot grant from the
  tail unit's request flops and a flop mask of the groups passed since the
  last SYNC, and each group's spacing count loads on its own bit of the
  grant, with no encode and decode between them. None of the paths from the
  pick into the spacing counts fails in the netlist as written, and their
  slack was not measured on this tree.
- The scheduler tests the increment of the cumulative ACK's block number
  for the window check with the same bitwise test that finds the PSN after
  the producer's, so no carry chain lies between the cumulative ACK and the
  pick snapshot. That path does not fail in the netlist as written, and its
  slack was not measured on this tree.
- In the layout estimate, the source's path with the least slack is the
  one that fails in the netlist as written, from a read slot's issue count
  into the allocator's room bits, +0.032 ns. In the receiver's estimate the path with the least slack
  runs from the tracker's current pending range (``u_tracker.u_range``)
  into the write enable of the wheel's slot RAM, +0.002 ns.
- The repair engine's stage 3 registers the pending word split at the
  search start, and stage 4 builds the clear mask from the found index.
- The DMA forms ring addresses as two 12-bit half sums with their own
  carries, resolved from each entry's flops, and registers the group's ring
  base and segment length when a read job is accepted.
- In the receiver, stage R of the aggregator's table registers the group's
  child state and the child's lane for stage C, the tracker's classify stage
  decodes the sweep's cut of the base block, and the delay draw multiplies
  halves of the value by halves of the scale. The tracker's PSN order test,
  highest-PSN clamp, count of leading ones and window upper end are built
  without carry chains.
- ``position_to_slot`` of the tracker package rotates a mask of window
  positions onto block slots by writing every bit at a fixed index and
  reading the position at a computed one. Written the other way round,
  synthesis cannot show that every bit is written and warns that an unknown
  value can reach the slots of a ``sal_fifo`` by way of the tracker's
  decide stage. Neither build's synthesis log holds a warning.

Equivalence
-----------

We prove each synthesized netlist equal to its RTL with the equivalence
checker. ``make eqcheck`` writes a reference of each build from its file
list and proves the netlist of the last ``make synth`` against it. The SRAM
macros stay library cells in both, so they are compared at their pins and
their contents are not modelled. The compare points are the outputs of the
top and the input pins of every macro, and ``clk`` is listed as the one
clock. The flops need not pair one to one, and a pass means that every
power-up state of the netlist behaves as some power-up state of the RTL.
The reference holds no x, undriven net or ``full_case``, so no value is
left free for the netlist to choose.

``make synth`` also writes the inner stages of each run to
``build/syn/<build>/stages/``, and the proof takes them as hints. They do
not change the netlist. On an earlier tree both builds gave the same
netlist, byte for byte, and the same ``summary.txt`` with and without them,
and this was not checked again on this tree. Stages only fit the netlist of
their own run, so ``make eqcheck`` must follow the ``make synth`` whose
netlist it proves.

Only a proof is a pass. A difference, no answer within the budget of
3,600 s and a time-out all fail the build. ``make eqcheck-source`` and
``make eqcheck-receiver`` run one build, in ``build/eqcheck/<build>/synth/``.
Both builds are proved whole.

.. list-table::
   :header-rows: 1

   * - Figure (``make eqcheck``)
     - Source build
     - Receiver build
   * - Result
     - equivalent (exit 0)
     - equivalent (exit 0)
   * - Run time, 3 threads, beside other runs (s)
     - 89
     - 130
   * - Compare points
     - 2,853
     - 4,687
   * - Of which outputs of the top
     - 461
     - 461
   * - Of which macro input pins
     - 2,392 (8 macros)
     - 4,226 (15 macros)
   * - Flops in the netlist
     - 16,861
     - 29,620

``make eqcheck-routed-source`` and ``make eqcheck-routed-receiver`` prove
the final netlist of the layout equal, register by register, to the
synthesized netlist that the layout started from. The Makefile first checks
that this netlist is, byte for byte, the netlist of the last ``make synth``,
so together with ``make eqcheck`` the proof takes the routed netlist back to
the RTL. We do not prove the routed netlist against the RTL directly,
because that proof had no verdict after 27 minutes on an earlier tree. The
routed netlist is named by ``source_ROUTED_NETLIST`` or
``receiver_ROUTED_NETLIST``, which default to
``build/layout/<build>/results/ihp-sg13g2/sal_<build>/base/6_final.v``, and
the work folder is ``build/eqcheck/<build>/routed/``. No hints are used.

Both routed netlists were proved. The layout adds buffers and delay cells,
and in the source it removed 30 flops that nothing reads. On an earlier
tree the 30 were 24 bits of ``u_repair.u_ctl.u_entry`` and 6 of
``u_repair.u_ctl.u_out``, and they were not listed again on this tree. The proof
allows them as unread registers and pairs the others. The receiver's layout
keeps every flop.

.. list-table::
   :header-rows: 1

   * - Figure (``make eqcheck-routed-<build>``)
     - Source build
     - Receiver build
   * - Result
     - equivalent (exit 0)
     - equivalent (exit 0)
   * - Run time, 3 threads, beside other runs (s)
     - 11
     - 10
   * - Compare points
     - 53,436
     - 93,547
   * - Of which outputs of the top
     - 461
     - 461
   * - Of which macro input pins
     - 2,392 (8 macros)
     - 4,226 (15 macros)
   * - Of which flop input pins
     - 50,583
     - 88,860
   * - Flops paired
     - 16,831 of 16,861
     - 29,620 of 29,620

We check that the proof can fail with ``make eqcheck-selftest``. It copies
the source netlist into ``build/eqcheck/source/fault.v``, connects the input
of the gate that drives ``sal_host_irq`` to ``rst_n`` there, and runs the
same proof on the copy, which must end as not equivalent (exit 1).
``make eqcheck-selftest-routed`` does the same to the output buffer of
``sal_host_irq`` in the routed source netlist and runs the routed proof on
it. On an earlier tree both ended as not equivalent, as required, the
synthesized one after 224 s and the routed one after 3 s. Neither was run
again on this tree.

A fault inside the register logic takes much longer to refute. On an
earlier tree, with one two-input NAND in the cumulative ACK logic of the
source netlist made a NOR, the proof had reached no verdict when it was
stopped. Left to run, it could end as not equivalent or with no answer at
the end of its budget, and either fails the build.

Gate-level simulation
---------------------

``make gls`` runs the netlists of ``make synth`` in the simulator with the
kit's Verilog views of the standard cells and SRAM macros, without timing.
Every flop and memory bit starts unknown, and no random start state is
drawn. A netlist older than its RTL, ``syn/sal.sdc`` or the synthesis script
is synthesized again first. Logs and results are written to ``build/gls/``.

Two steps run:

- The reset bench (``dv/gls/sal_gls_reset_tb.sv``) holds reset for 16
  cycles, releases it and reads STATUS at once. From the first cycle after
  the release it checks 11 control outputs at every falling edge and fails
  on any unknown value: ``sal_mac_tvalid``, ``sal_mac_tlast``, the AXI
  valids, readys and ``sal_mem_wlast``, ``sal_apb_pready``,
  ``sal_apb_pslverr`` while ``sal_apb_pready`` is high, and
  ``sal_host_irq``. In reset and until the first ``pready`` it also checks
  that every valid and ready is low, and the STATUS read must then show
  INIT_DONE. A frame arrives during the initialisation, and a few register
  reads, two accesses that must end in ``pslverr`` and 2,000 idle cycles
  follow.
- One top-level test, ``top_stream`` (``GLS_TEST``), runs with both
  netlists in place of the RTL tops, with the receivers it asks for. Its
  file list is the bench's own without the RTL and without the modules
  bound into the RTL.

.. list-table::
   :header-rows: 1

   * - Figure (``make gls``)
     - Source build
     - Receiver build
   * - Reset bench
     - passes
     - passes
   * - Control outputs checked for unknown values
     - 11
     - 11
   * - Checks of the reset bench passed, failed
     - 24,705, 0
     - 27,009, 0
   * - Cycles from reset release to the end of the first STATUS read (300 allowed, and 2 for the access)
     - 133
     - 261
   * - Valid or ready high before initialisation ended
     - none
     - none
   * - Cycles checked after reset release
     - 2,151
     - 2,279
   * - Reset bench run time, compilation included
     - 2.34 s
     - 2.77 s
   * - ``top_stream`` on both netlists
     - passes, 102,187 checks and 1,908 capture checks
     - same run
   * - ``top_stream`` run time, compilation included, beside other runs
     - 726 s, 401 CPU-seconds in user mode
     - same run

``sal_mac_tlast`` is read from the data slots of the frame transmitter's
output FIFO, and the receiver's ``sal_mem_wlast`` from those of the
placement's W queue. These slots are not reset, so both outputs are gated
with their valid (design review row T4), which keeps them known while the
valid is low.

The netlists hold no assertion, because synthesis drops them, and the run
of ``top_stream`` leaves out the checkers, cover modules and activity
monitors of ``dv/checkers`` that bind to RTL modules. Only the testbench's
own checks remain: the reference model, the host memory and MAC models, the
capture check, the counters read over APB, and the rule that no node drives
a valid or ready before its first register access. The concurrent
assertions of the DMA, FIFO, frame, held, RAM, repair, reset synchronizer,
scheduler, skid, time base, tracker and wheel checkers are therefore
absent, no cover point is counted, and ``top_idle`` and
``top_idle_readmit`` would measure nothing. ``top_stop_backpressure`` reads
a flop of the RTL and stops with a failure when ``SAL_NETLIST`` is defined.
Timing is not simulated, because the netlists carry no SDF, and setup and
hold are left to static timing.

Layout
------

Both builds are placed and routed by the stock OpenROAD-flow-scripts flow on
the PDK's ihp-sg13g2 platform, starting from the netlist of ``make synth``.
``syn/config.mk`` holds the settings of either build, chosen by
``SAL_BUILD`` (``source`` or ``receiver``), and both share ``syn/sal.sdc``.
``make layout`` runs both builds one after the other, and ``make
layout-source`` and ``make layout-receiver`` run one. The flow works in
``build/layout/<build>/`` with ``NUM_CORES`` taken from ``NPROC``, and each
run ends with ``scripts/layout_report.py``, which prints the figures below
from the flow's reports and logs. The script fails when a report or one of
its sections is missing or cannot be parsed, and when a target is missed.
The targets are:

- no negative setup or hold slack at the slow or the fast corner,
- every signal net with two or more pins routed, counted on the final
  database by ``syn/corner_reports.tcl``,
- no DRC violation left by the detailed router,
- a minimum and a maximum delay on every port but ``clk`` in the
  constraints that the final timing read (``6_final.sdc``), checked against
  the pins of the final DEF.

On a missed setup target the script also lists the worst failing setup
paths with their logic levels and unit, and it names every unrouted net and
every port without its delays. Which tool runs the step is written in
``tools/README.rst``. The layout is not part of CI.

The flow's own synthesis step is never run. The netlist and the SDC are
copied into the build's results folder as ``1_2_yosys.v`` and
``1_2_yosys.sdc``, and the flow's make is told to treat both as old files,
because it would otherwise remake every stage on each call. The flow then
sees neither a new netlist nor a changed setting, so a newer netlist or a
newer file in ``syn/`` removes the build's work folder and starts its
layout afresh. A repeated ``make layout`` with nothing changed redoes only
the GDS merge, which the stock flow always remakes. Such a call of ``make
layout-source``, with the merge and the report, took 31 s on this tree.

Results
~~~~~~~

Every figure comes from one run of ``make layout-source`` and one of ``make
layout-receiver`` on the netlists of the ``make synth`` run above, both
within one run of ``make pnr`` on four cores beside a run of ``make ci``,
so the run times are not those of a quiet machine. The receiver's netlist
gave the same cell count and slacks as on the previous tree, and its
layout the same figures.
Slacks are taken after detailed routing, with parasitics extracted from the
routed wires. Setup and hold are reported at the slow corner (1.08 V, 125 C)
and at the fast corner (1.32 V, -40 C for the cells, -55 C for the macros),
each by ``syn/corner_reports.tcl``, because the flow's own slack figures
merge both corners.

.. list-table::
   :header-rows: 1

   * - Figure (``make layout-<build>``)
     - Source build
     - Receiver build
   * - Worst setup slack at 96 MHz, slow corner (ns)
     - +0.649
     - +1.248
   * - Worst setup slack at 96 MHz, fast corner (ns)
     - +2.833
     - +2.930
   * - Worst hold slack, slow corner (ns)
     - +0.233
     - +0.153
   * - Worst hold slack, fast corner (ns)
     - +0.139
     - +0.081
   * - Total negative setup and hold slack, both corners (ns)
     - 0
     - 0
   * - Least recovery slack of the reset tree, flow's finish report (ns)
     - +3.22
     - +3.78
   * - Signal nets, of which unrouted
     - 144,073, 0
     - 201,891, 0
   * - Ports with a minimum and a maximum delay, ``clk`` left out
     - 811 of 811
     - 811 of 811
   * - Die (um)
     - 2,466.9 x 2,466.9
     - 3,102.4 x 3,102.4
   * - Die area (um2)
     - 6,085,470
     - 9,624,760
   * - Core area (um2)
     - 5,899,940
     - 9,401,280
   * - Core utilization setting
     - 55 %
     - 50 %
   * - Utilization, macros included
     - 57.4 %
     - 51.8 %
   * - Standard-cell share of the core outside the macros
     - 43.8 %
     - 39.5 %
   * - Standard cells after layout, fillers left out
     - 143,420
     - 200,981
   * - Flops after layout
     - 16,831
     - 29,620
   * - Macros
     - 8
     - 15
   * - Detailed-route DRC violations
     - 0
     - 0
   * - Antenna violations left
     - 0
     - 0
   * - Power estimate, slow corner (mW)
     - 102.0
     - 136
   * - Power estimate, fast corner (mW)
     - 159
     - 210
   * - Run time of the flow (s)
     - 181
     - 537

Both builds meet 96 MHz and hold at both corners, with every net routed
and no DRC violation left by the router, so no path is handed back to the
RTL. In the source the setup path with the least slack runs from an APB
input, which arrives 3.125 ns into the cycle, into the read data register
of the register block (``u_regs.u_read_data``). In the receiver it ends at
the output ``sal_apb_prdata``. The least hold slack of both builds is at a
data input of an SRAM macro. The reset tree is timed from clock tree
synthesis on. The flops that the source layout removed are listed under
Equivalence.

Settings
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Variable (``syn/config.mk``)
     - Value
     - Reason
   * - ``CORNERS``
     - ``slow fast``
     - Setup is signed off at the slow corner and hold at the fast one. The
       macros' Liberty files of both corners are added to the cells' own.
   * - ``CORE_UTILIZATION``
     - 55 (source), 50 (receiver)
     - Sizes a square die for the cell and macro area of the netlist. At 40
       both builds also routed clean on an earlier tree, with much larger
       dies. On an earlier tree the receiver's macro placement at 55 left a
       Metal1 channel that the power grid could not repair. At 50 it built,
       and so did 55 with a 25 um halo, but that run met setup with far less
       margin than 50 on the same netlist. The settings were not tried
       again on this tree.
   * - ``PLACE_DENSITY``
     - 0.60
     - Spreads the standard cells to at most 60 % of each placement bin, so
       the global route fits the five signal layers of the kit (Metal2 to
       Metal5) and leaves room for buffering.
   * - ``MACRO_PLACE_HALO``
     - 20 20
     - Keeps cells 20 um from every macro, which leaves room for the wires
       to the macro pins on the macro's lower edge. The flow's macro placer
       picks the places and orientations of the macros.
   * - ``PDN_TCL``
     - ``syn/pdn.tcl``
     - Ties ``VDD!`` and ``VDDARRAY!`` of every macro to the core supply
       and ``VSS!`` to its ground, and joins the macro pins on Metal4 to the
       TopMetal1 straps through Metal5 stripes across each macro. The power
       grid analysis of the flow found every shape of VDD and VSS connected.
   * - ``PRE_CTS_TCL``
     - ``syn/reset_timing.tcl``
     - Takes back the false path to the asynchronous reset pins, so the
       reset tree that placement has buffered is timed from clock tree
       synthesis on (see Constraints).
   * - ``HOLD_SLACK_MARGIN``
     - 0.2
     - Hold is repaired to 0.2 ns, which leaves a margin for the routed
       wires. The hold slack left after routing is given under Results.
   * - ``TNS_END_PERCENT``
     - 100
     - Repairs every failing endpoint, not only the worst ones.
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/corner_reports.tcl``
     - Writes the worst and every failing setup endpoint at the slow corner,
       the same for hold at the fast corner, and the 20 worst setup paths of
       each path group into the final reports.

The list of macros is kept once, in ``syn/macros.mk``, for synthesis and
layout alike.

Notes
~~~~~

- The power estimate is vectorless. Every net has the timing tool's
  default activity, and no simulation activity was read.
- The router repaired antenna violations with diodes in global and in
  detailed routing, and none was left after detailed routing.
- The macro placement step took 102 s in the source and 133 s in the
  receiver, beside other runs. The clock trees have 2,746 buffers in the source and 5,580 in
  the receiver. An earlier run of the same flow on a source netlist of
  16,189 flops built 4,674 and estimated 99.6 mW at the slow corner, and
  another on one of 16,205 built 2,765 and estimated 86.8 mW, so the power
  figure moves with the tree.
- The router's DRC is the only design rule check. KLayout's DRC and LVS of
  the merged GDS were not run.
- The figures come from one run of each build with the flow's default
  seed. They will move with every RTL change.

Release flow
------------

``make pnr`` runs the steps that a release must pass on both builds. Each
build is laid out whole and at full size, from ``syn/config.mk`` and
``syn/sal.sdc``, so no build is laid out at a reduced size or unit by unit
and every unit is placed and routed in its build's layout. The steps are:

1. ``make synth-check``: the netlists of ``make synth``, made again when
   they are older than their RTL, constraints or synthesis script, must
   meet the clock both in the layout estimate and in the netlist as
   written. ``make synth`` applies the same check to its own runs.
2. ``make layout-source`` and ``make layout-receiver``, each with the
   targets listed under Layout.
3. ``make eqcheck``: each synthesized netlist proved equal to its RTL.
4. ``make eqcheck-routed-source`` and ``make eqcheck-routed-receiver``:
   each routed netlist proved equal, register by register, to the netlist
   it was laid out from, which must be byte for byte the one of step 3. The
   two proofs together take each routed netlist back to its RTL.
5. ``make gls``: the reset bench on each synthesized netlist from unknown
   state, and ``top_stream`` on both.

Every step runs even after one has failed. ``build/pnr/summary.txt`` lists
each step with PASS or FAIL and its run time, and the target fails if any
step failed.

A proof of the routed source netlist against the RTL in one step was tried
on an earlier tree and ended with no answer each time: within 10 minutes with the
synthesis stages as hints, within 10 with the synthesized netlist added to
them as a further stage, and within 20 with the reset named as well. The
proof therefore goes through the synthesized netlist.
