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
     - 98,598
     - 160,841
   * - Registers
     - 15,058
     - 27,202
   * - Area (um2)
     - 2,933,340
     - 4,450,779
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
     - +0.325
     - +0.281
   * - Worst setup slack, netlist as written (ns)
     - +0.272
     - -0.910
   * - Total negative slack, netlist as written (ns)
     - 0.0
     - -16.6
   * - Failing endpoints, netlist as written
     - 0
     - 51

We give two slack figures because synthesis leaves part of the timing to the
layout. The layout estimate adds wires from a rough placement, the clock tree
and the buffering and sizing that the layout will do, and it is the figure
that synthesis builds towards. The netlist as written is timed with an ideal
clock, wire loads by fan-out and no repair, so every path that synthesis left
for the layout to size shows up as failing there. Synthesis found no
combinational loop and no net with several drivers (either would stop the
run), and no latch.

Results of this synthesis move from run to run by a few tenths of a
nanosecond on a path, because synthesis trades spare time for area where the
clock looks loose. Runs of the same receiver RTL with other RTL of the tree
still in change gave between +0.115 ns and -0.910 ns in the netlist as
written.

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
     - 6,295
     - 6,333
   * - ``u_tracker`` (``sal_tracker``)
     - \
     - 8,700
   * - ``u_aggr`` (``sal_aggr``)
     - \
     - 5,234
   * - ``u_repair`` (``sal_repair``)
     - 3,182
     - \
   * - ``u_frame_rx`` (``sal_frame_rx``)
     - 1,573
     - 2,971
   * - ``u_host_dma`` (``sal_host_dma``)
     - 1,530
     - 2,539
   * - ``u_sched`` (``sal_sched``)
     - 1,251
     - \
   * - ``u_frame_tx`` (``sal_frame_tx``)
     - 1,217
     - 995
   * - ``u_wheel`` (``sal_wheel``)
     - \
     - 420
   * - ``u_timebase`` and ``u_reset_sync``
     - 10
     - 10
   * - Total
     - 15,058
     - 27,202

These units hold more than 2,000 flops (counts from the same ``make synth``):

- ``u_regs``: the group registers (4,432), the 47 statistics counters with
  their pulse and carry flops (1,598) and the global registers (425 in the
  source build, 225 in the receiver build). Every counter is kept in both
  builds, including those that the build never moves.
- ``u_tracker``: the per-group window base, highest PSN, block counts and
  ring state (1,904), the pending ranges with their timer slots (1,408), the
  own ACK state (1,200) and ring limits (848) of every group, the four
  pipeline stages (1,911, of which the fetch stage's copy of the group state
  is most), and the done, placement, LOST and NACK queues.
- ``u_aggr``: the per-group ACK state (1,200) and child-table state
  (1,184), the minimum's two stages (676), the registered subtree minimum
  and own limit of every group (768), the NACK queue (368) and the table's
  pipeline registers (504).
- ``u_repair``: the tail timers (624), the CONFIRM queue (432), the released
  PSN (400) and cumulative ACK (384) of every group, and the pipeline stages
  (465).
- ``u_frame_rx`` (receiver): the upstream and downstream control queues of
  eight events each (1,088 and 816), the header capture (382), the segment
  queue (212), the check stage (182) and the input beat (147).
- ``u_host_dma`` (receiver): the placement entries (1,216), the write data
  path with its W beat queue (875) and the job setup stage (161).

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
   * - +0.272
     - ``u_repair.u_pending.g_macros.g_tile[0].g_256.u_macro`` (``sal_ram_1p``)
     - ``u_repair.u_stage4.q[133]`` (``sal_repair``)
   * - +0.276
     - ``u_repair.u_pending.g_macros.g_tile[0].g_256.u_macro`` (``sal_ram_1p``)
     - ``u_repair.u_stage4.q[130]`` (``sal_repair``)
   * - +0.304
     - ``u_repair.u_pending.g_macros.g_tile[0].g_256.u_macro`` (``sal_ram_1p``)
     - ``u_repair.u_stage4.q[135]`` (``sal_repair``)
   * - +0.305
     - ``u_repair.u_pending.g_macros.g_tile[0].g_256.u_macro`` (``sal_ram_1p``)
     - ``u_repair.u_stage4.q[134]`` (``sal_repair``)
   * - +0.352
     - ``apb_sal_penable`` (``sal_source_top``)
     - ``u_repair.u_ctl.u_entry.q[234]`` (``sal_repair_ctl``)
   * - +0.381
     - ``u_repair.u_pending.g_macros.g_tile[0].g_256.u_macro`` (``sal_ram_1p``)
     - ``u_repair.u_stage4.q[132]`` (``sal_repair``)
   * - +0.383
     - ``u_host_dma.g_source.u_read.u_setup_slot.q[1]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_issue_order.g_slot[3].u_data.q[0]`` (``sal_fifo``)
   * - +0.383
     - ``u_host_dma.g_source.u_read.u_setup_slot.q[1]`` (``sal_dma_read``)
     - ``u_host_dma.g_source.u_read.u_issue_order.g_slot[3].u_data.q[1]`` (``sal_fifo``)
   * - +0.412
     - ``u_repair.u_ctl.u_sync_rr.q[3]`` (``sal_repair_ctl``)
     - ``u_repair.u_tail.g_group[2].u_spacing.q[10]`` (``sal_repair_tail``)
   * - +0.416
     - ``u_repair.u_ctl.u_sync_rr.q[3]`` (``sal_repair_ctl``)
     - ``u_repair.u_tail.g_group[2].u_spacing.q[12]`` (``sal_repair_tail``)

.. list-table:: Receiver build (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Startpoint
     - Endpoint
   * - -0.910
     - ``u_aggr.u_table.u_c_event.q[257]`` (``sal_aggr_table``)
     - ``u_aggr.u_table.g_state[14].u_state.q[1]`` (``sal_aggr_table``)
   * - -0.880
     - ``u_aggr.u_table.u_c_event.q[257]`` (``sal_aggr_table``)
     - ``u_aggr.u_table.g_state[15].u_state.q[1]`` (``sal_aggr_table``)
   * - -0.730
     - ``u_tracker.u_pipe.u_s3.q[255]`` (``sal_tracker_pipe``)
     - ``u_tracker.u_pipe.u_s4.q[310]`` (``sal_tracker_pipe``)
   * - -0.702
     - ``u_aggr.u_table.u_c_event.q[257]`` (``sal_aggr_table``)
     - ``u_aggr.u_table.g_state[6].u_state.q[1]`` (``sal_aggr_table``)
   * - -0.696
     - ``u_aggr.u_table.u_c_event.q[257]`` (``sal_aggr_table``)
     - ``u_aggr.u_table.g_state[7].u_state.q[1]`` (``sal_aggr_table``)
   * - -0.678
     - ``u_aggr.u_table.u_c_event.q[257]`` (``sal_aggr_table``)
     - ``u_aggr.u_table.g_state[5].u_state.q[1]`` (``sal_aggr_table``)
   * - -0.397
     - ``u_tracker.u_pipe.u_s3.q[255]`` (``sal_tracker_pipe``)
     - ``u_tracker.u_pipe.u_s4.q[347]`` (``sal_tracker_pipe``)
   * - -0.394
     - ``u_tracker.u_pipe.u_s3.q[255]`` (``sal_tracker_pipe``)
     - ``u_tracker.u_pipe.u_s4.q[353]`` (``sal_tracker_pipe``)
   * - -0.385
     - ``u_tracker.u_pipe.u_s3.q[255]`` (``sal_tracker_pipe``)
     - ``u_tracker.u_pipe.u_s4.q[352]`` (``sal_tracker_pipe``)
   * - -0.385
     - ``u_tracker.u_pipe.u_s3.q[255]`` (``sal_tracker_pipe``)
     - ``u_tracker.u_pipe.u_s4.q[297]`` (``sal_tracker_pipe``)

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
- No failing path touches ``sal_regs``. The pacer registers its rate terms
  when PACE_RATE changes, and the aggregator's statistics pulses and
  interrupt cause leave it from flops.
- The source build meets the clock in both figures. Its worst paths run
  from the repair-pending macro into the repair engine's fourth stage
  (+0.272 ns).
- The receiver build meets the clock in the layout estimate (+0.281 ns) and
  misses it in the netlist as written on 51 endpoints in three groups: the
  aggregator's compute stage into the per-group drop flags (-0.910 ns, 31
  endpoints, and -0.127 ns into the minimum's first stage), the tracker's
  decide stage into the write-back register (-0.730 ns, 17 endpoints), and
  the range delay's partial product (-0.251 ns, 2 endpoints). Before this
  pipelining the receiver missed by 3.856 ns on 3,082 endpoints.
- Synthesis warns once, in the receiver build, that an unknown value can
  reach the slots of a ``sal_fifo`` by way of the tracker's decide stage and
  248 further places, where simulation and the netlist could then differ.
  This was not traced further. The simulations start from a random state in
  both simulators, which would show a decision taken on such a value.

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
