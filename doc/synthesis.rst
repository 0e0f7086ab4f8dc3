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
   * - Input delay on every input but ``clk`` and ``rst_n``
     - max 3.125 ns, min 0
     - The MAC, AXI and APB partners run on ``clk`` and drive from flops, so
       we give each side 30 % of the period.
   * - Output delay on every output
     - max 3.125 ns, min 0
     - The partners capture in flops, with the same 30 % share. A minimum of
       0 leaves all hold margin to the router.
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

Every figure in the tables of this section comes from ``make synth``, run on
the RTL as it stood for this trial. The figures move with each RTL change.

.. list-table::
   :header-rows: 1

   * - Figure (``make synth``)
     - Source build
     - Receiver build
   * - Cells
     - 94,404
     - 154,975
   * - Registers
     - 14,794
     - 24,365
   * - Area (um2)
     - 2,880,087
     - 4,298,201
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
     - +0.103
     - -3.028
   * - Worst setup slack, netlist as written (ns)
     - -1.872
     - -3.856
   * - Total negative slack, netlist as written (ns)
     - -63.0
     - -6,239.6
   * - Failing endpoints, netlist as written
     - 155
     - 3,082

We give two slack figures because synthesis leaves part of the timing to the
layout. The layout estimate adds wires from a rough placement, the clock tree
and the buffering and sizing that the layout will do, and it is the figure
that synthesis builds towards. The netlist as written is timed with an ideal
clock, wire loads by fan-out and no repair, so every path that synthesis left
for the layout to size shows up as failing there. Synthesis found no
combinational loop and no net with several drivers (either would stop the
run), and no latch.

The receiver's layout estimate is negative in this run, so synthesis did not
reach the clock in that build. Its log notes that it then builds towards the
paths within reach, so other receiver paths can miss by as much as the worst
one, and the receiver figures move more than usual with small changes.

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
     - 6,495
     - 6,333
   * - ``u_tracker`` (``sal_tracker``)
     - \
     - 7,393
   * - ``u_aggr`` (``sal_aggr``)
     - \
     - 3,816
   * - ``u_repair`` (``sal_repair``)
     - 2,937
     - \
   * - ``u_frame_rx`` (``sal_frame_rx``)
     - 1,573
     - 2,971
   * - ``u_host_dma`` (``sal_host_dma``)
     - 1,530
     - 2,435
   * - ``u_sched`` (``sal_sched``)
     - 1,164
     - \
   * - ``u_frame_tx`` (``sal_frame_tx``)
     - 1,085
     - 995
   * - ``u_wheel`` (``sal_wheel``)
     - \
     - 412
   * - ``u_timebase`` and ``u_reset_sync``
     - 10
     - 10
   * - Total
     - 14,794
     - 24,365

These units hold more than 2,000 flops (counts from the same ``make synth``):

- ``u_regs``: the group registers (4,432), the 47 statistics counters with
  their pulse and carry flops (1,598) and the global registers (425 in the
  source build, 225 in the receiver build). Every counter is kept in both
  builds, including those that the build never moves.
- ``u_tracker``: the pipeline stages (1,056), the per-range timer slots
  (1,024) and states (384), the per-block complete counts (896), the own ACK
  state of every group (1,152), the window base and highest PSN of every
  group (768), the ring limits (464) and the done, placement, LOST and NACK
  queues (836).
- ``u_aggr``: the per-group state of the child table (1,584) and of the
  ACK logic (1,200), the NACK queue (344) and the pipeline registers.
- ``u_repair``: the cumulative ACK and the released PSN of every group (384
  each), the CONFIRM queue (372), the tail timers (592) and the pipeline
  stages (497).
- ``u_frame_rx`` (receiver): the upstream and downstream control queues of
  eight events each (1,088 and 816), the header capture (382), the segment
  queue (212), the check stage (182) and the input beat (147).
- ``u_host_dma`` (receiver): the placement entries (1,160), the W beat queue
  (576) and the descriptor queue (212).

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
     - 128 x 155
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
     - 128 x 155
     - 3 x RM_IHPSG13_1P_256x64
   * - receiver
     - ``u_aggr.u_table.u_address_ram``
     - 128 x 32
     - 1 x RM_IHPSG13_1P_256x32
   * - receiver
     - ``u_aggr.u_table.u_child_ram``
     - 16 x 192
     - 3 x RM_IHPSG13_1P_64x64

The group registers of ``sal_regs`` are not behind a RAM wrapper and hold
4,432 flops in each build. They are read by every unit at once, so they
cannot move into a one-port macro as they are.

Worst paths
-----------

The tables list the ten endpoints with the least slack in the netlist as
written, with the module that holds each register. A start at a macro is
given by the macro's wrapper.

.. list-table:: Source build (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Startpoint
     - Endpoint
   * - -1.872
     - ``u_regs.g_global[17].g_rw.u_reg.q[1]`` (``sal_regs``)
     - ``u_frame_tx.g_pacer.u_pacer.u_bucket.q[21]`` (``sal_pacer``)
   * - -1.787
     - ``u_regs.g_global[17].g_rw.u_reg.q[1]`` (``sal_regs``)
     - ``u_frame_tx.g_pacer.u_pacer.u_bucket.q[20]`` (``sal_pacer``)
   * - -1.505
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[2]`` (``sal_repair_release``)
   * - -1.505
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[3]`` (``sal_repair_release``)
   * - -1.505
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[6]`` (``sal_repair_release``)
   * - -1.505
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[8]`` (``sal_repair_release``)
   * - -1.505
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[9]`` (``sal_repair_release``)
   * - -1.468
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[7]`` (``sal_repair_release``)
   * - -1.468
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[1]`` (``sal_repair_release``)
   * - -1.457
     - ``u_repair.u_release.u_offset_s2.q[12]`` (``sal_repair_release``)
     - ``u_repair.u_release.u_min_s3.q[0]`` (``sal_repair_release``)

.. list-table:: Receiver build (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Startpoint
     - Endpoint
   * - -3.856
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[14].u_state.q[26]`` (``sal_aggr_table``)
   * - -3.856
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[4].u_state.q[26]`` (``sal_aggr_table``)
   * - -3.847
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[9].u_state.q[21]`` (``sal_aggr_table``)
   * - -3.844
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[2].u_state.q[11]`` (``sal_aggr_table``)
   * - -3.844
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[3].u_state.q[11]`` (``sal_aggr_table``)
   * - -3.843
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[6].u_state.q[11]`` (``sal_aggr_table``)
   * - -3.843
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[4].u_state.q[11]`` (``sal_aggr_table``)
   * - -3.835
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[13].u_state.q[11]`` (``sal_aggr_table``)
   * - -3.835
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[1].u_state.q[11]`` (``sal_aggr_table``)
   * - -3.834
     - ``u_aggr.u_table.u_child_ram.g_macros.g_tile[0].g_64.u_macro`` (``sal_ram_1p``)
     - ``u_aggr.u_table.g_state[12].u_state.q[11]`` (``sal_aggr_table``)

Ten endpoints often share one register word, so ``summary.txt`` also groups
every failing endpoint by register word, with the worst slack and the number
of endpoints in each group. The RTL fixes are planned from those groups.

Notes
-----

The slacks and counts in these notes come from the same ``make synth`` run.

- Each statistics pulse is registered beside its counter, and the counter
  counts in two 16-bit halves whose carry comes from a flag flop. No counter
  register fails in either build.
- The APB slave registers its address decode in the setup phase, so no path
  runs from ``paddr`` to ``pready``, ``pslverr`` or ``prdata``, or to the
  group open and close pulses. Interrupt causes are registered before the
  status merge.
- Every failing path that touches ``sal_regs`` has its logic in another
  unit: the pacer's bucket update from PACE_RATE (-1.872 ns), the CONFIRM
  queue of the repair engine after the group open and close pulses
  (-0.215 ns, from ``penable``), the tracker's ring limit from RING_LOG2
  (-0.298 ns), and the aggregator's statistics pulses and interrupt cause,
  which leave it straight from its child table (-0.561 ns and -0.438 ns).
- The worst logic paths of the receiver build run from the aggregator's child
  table RAM to its per-group state (-3.856 ns), and from the tracker's
  highest PSN into the aggregator (-3.833 ns).
- Synthesis warns that unreset FIFO slots in ``sal_fifo`` can carry an
  unknown value into a decision while the FIFO is empty (240 places in the
  receiver build). Simulations from a random start state cover this.

Layout settings
---------------

``syn/config.mk`` holds the OpenROAD-flow-scripts settings for the layout of
either build, chosen by ``SAL_BUILD`` (``source`` or ``receiver``), and takes
the netlist of ``make synth``. It times the slow and fast corners with the
macros' own Liberty files and repairs hold with a margin of 0.2 ns. The die is
sized for 40 % utilization, macros included, and the macros keep a halo of
20 um. The power grid of ``syn/pdn.tcl`` ties ``VDD!`` and ``VDDARRAY!`` of
every macro to the core supply and joins the macro pins on Metal4 to the
TopMetal1 straps through Metal5 stripes. The list of macros is kept once, in
``syn/macros.mk``, for synthesis and layout alike.
