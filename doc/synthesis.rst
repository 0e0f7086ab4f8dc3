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
     - 89,116
     - 181,354
   * - Registers
     - 14,330
     - 30,316
   * - Area (um2)
     - 2,818,105
     - 4,557,111
   * - Of which SRAM macros (um2)
     - 1,429,391
     - 1,708,933
   * - Macros
     - 4 x RM_IHPSG13_1P_256x64, 4 x RM_IHPSG13_2P_1024x32
     - 7 x RM_IHPSG13_1P_256x64, 4 x RM_IHPSG13_2P_1024x32
   * - Latches
     - 0
     - 0
   * - Worst setup slack, layout estimate (ns)
     - +0.267
     - +0.136
   * - Worst setup slack, netlist as written (ns)
     - -2.051
     - -1.155
   * - Total negative slack, netlist as written (ns)
     - -336.0
     - -643.7
   * - Failing endpoints, netlist as written
     - 799
     - 1,439

We give two slack figures because synthesis leaves part of the timing to the
layout. The layout estimate adds wires from a rough placement, the clock tree
and the buffering and sizing that the layout will do, and it is the figure
that synthesis builds towards. The netlist as written is timed with an ideal
clock, wire loads by fan-out and no repair, so every path that synthesis left
for the layout to size shows up as failing there. Synthesis found no
combinational loop and no net with several drivers (either would stop the
run), and no latch.

Memories
--------

Every array over 4,096 bits became SRAM macros, and the two smaller ones
stayed in flops. Arrays of 128 words use 256-word macros, because the kit has
no 128-word one-port macro.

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
     - 4,096 flops
   * - receiver
     - ``u_aggr.u_table.u_child_ram``
     - 16 x 192
     - 3,072 flops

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
   * - -2.051
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[18].u_counter.q[31]`` (``sal_regs``)
   * - -2.002
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[24].u_counter.q[31]`` (``sal_regs``)
   * - -1.982
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[20].u_counter.q[31]`` (``sal_regs``)
   * - -1.958
     - ``u_frame_rx.u_stat_index.q[1]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[46].u_counter.q[31]`` (``sal_regs``)
   * - -1.905
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[18].u_counter.q[30]`` (``sal_regs``)
   * - -1.858
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[24].u_counter.q[30]`` (``sal_regs``)
   * - -1.830
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[30].u_counter.q[31]`` (``sal_regs``)
   * - -1.824
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[20].u_counter.q[30]`` (``sal_regs``)
   * - -1.779
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[17].u_counter.q[31]`` (``sal_regs``)
   * - -1.772
     - ``u_frame_rx.u_stat_index.q[5]`` (``sal_frame_rx``)
     - ``u_regs.g_stat[23].u_counter.q[31]`` (``sal_regs``)

.. list-table:: Receiver build (``make synth``)
   :header-rows: 1

   * - Slack (ns)
     - Startpoint
     - Endpoint
   * - -1.155
     - ``u_regs.g_group[15].g_reg[7].g_rw.u_reg.q[4]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[6].u_sent.q[22]`` (``sal_tracker_ack``)
   * - -1.129
     - ``u_regs.g_group[6].g_reg[7].g_rw.u_reg.q[3]`` (``sal_regs``)
     - ``u_tracker.u_ack.u_ack.q[3]`` (``sal_tracker_ack``)
   * - -1.123
     - ``u_regs.g_group[15].g_reg[7].g_rw.u_reg.q[4]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[6].u_sent.q[1]`` (``sal_tracker_ack``)
   * - -1.123
     - ``u_regs.g_group[15].g_reg[7].g_rw.u_reg.q[4]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[6].u_sent.q[18]`` (``sal_tracker_ack``)
   * - -1.122
     - ``u_regs.g_group[15].g_reg[7].g_rw.u_reg.q[4]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[6].u_sent.q[11]`` (``sal_tracker_ack``)
   * - -1.111
     - ``u_regs.g_group[6].g_reg[7].g_rw.u_reg.q[3]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[5].u_sent.q[0]`` (``sal_tracker_ack``)
   * - -1.111
     - ``u_regs.g_group[6].g_reg[7].g_rw.u_reg.q[3]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[5].u_sent.q[1]`` (``sal_tracker_ack``)
   * - -1.111
     - ``u_regs.g_group[6].g_reg[7].g_rw.u_reg.q[3]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[5].u_sent.q[2]`` (``sal_tracker_ack``)
   * - -1.111
     - ``u_regs.g_group[15].g_reg[7].g_rw.u_reg.q[4]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[6].u_sent.q[16]`` (``sal_tracker_ack``)
   * - -1.111
     - ``u_regs.g_group[15].g_reg[7].g_rw.u_reg.q[4]`` (``sal_regs``)
     - ``u_tracker.u_ack.g_own[6].u_sent.q[23]`` (``sal_tracker_ack``)

Ten endpoints often share one register word, so ``summary.txt`` also groups
every failing endpoint by register word, with the worst slack and the number
of endpoints in each group. The RTL fixes are planned from those groups.

Notes
-----

- The statistics counters are built with their increment as a ripple chain
  whose carry in is the enable, because the layout estimate left time for
  it. They are the worst paths of the netlist as written in the source build.
- The ring limit in ``sal_tracker_ack`` (``ring_log2`` of ``R_RING_LOG2``,
  a shift, two additions and two comparisons, then the pick of one of 16
  groups) is the worst logic path of the receiver build.
- Synthesis warns that unreset FIFO slots in ``sal_fifo`` can carry an
  unknown value into a decision while the FIFO is empty (218 places in the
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
