# Saltarello-RDMA 1.0

Saltarello-RDMA is a reliable-multicast RDMA-write transport engine. One
source streams segments of up to 4,096 bytes over UDP on IPv4 multicast to 16
groups of receivers. Receivers report losses with selective NACKs that are
merged through an aggregation tree of fan-out 8, and the source repairs them
by multicast. The block is hand-written SystemVerilog for IHP SG13G2 at
96 MHz and ships as two builds from one tree. This is release 1.0, and the
ID register of both builds reads version 1.

```
               source build                              receiver-aggregator build
   host ring  +---------------------------+   network   +-----------------------------+  host ring
  <---------->| host DMA   slot scheduler |------------>| frame rx -> tracker -> DMA  |<---------->
   AXI4 128   | repair eng. frame tx/rx   |  DATA       |   timer wheel  aggregator   |  AXI4 128
              |       registers (APB)     |<------------|   frame tx    registers     |
              +---------------------------+  ACK, NACK  +-----------------------------+
                                              (merged by every aggregator on the way up)
```

## Contents

| Folder | What it holds |
| --- | --- |
| `rtl/` | RTL: `common/` primitives, `shared/` units of both builds, `source/`, `receiver/`, and the file lists `sal_source.f` and `sal_receiver.f` |
| `dv/` | checkers bound to the RTL, unit testbenches, the top-level testbench and its tests, the reset bench of the netlists in `gls/`, test inputs in `cases/` and `fixtures/` |
| `doc/` | `interface.rst` (ports, wire format, registers, protocol rules), `design.rst`, `design_review.rst`, `protocol_models.rst`, `formal.rst`, `synthesis.rst`, `mutants.rst`, `test_plan.rst` (cover points) |
| `model/` | Murphi models of the protocol and the tracker pipeline |
| `sw/` | the C register header |
| `syn/` | constraints and layout settings |
| `tools/` | the tool include and notes on which tool runs each step |

## Use

The test command is `make ci`, which runs lint, the unit and top-level
tests, the coverage check, the synthesis elaboration checks, the formal
proofs and the mutants. `.ci/run` installs the Debian packages it needs and calls it.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and on every common module |
| `make test` | every unit and top-level test in Verilator and in the simulator (`top_repair` and `top_repair_full` in the simulator only), from a random start state; `TESTS="name ..."` picks tests, `SEED=n` overrides every test's own seed |
| `make elab` | synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line faults of `dv/mutants.tsv` of the units in `MUTANT_UNITS`, each applied to a copy and run against its unit test (`doc/mutants.rst`) |
| `make synth` | synthesis of both builds at the slow corner with `syn/sal.sdc` (outside CI) |
| `make gls` | the netlists of `make synth` from unknown state: the reset bench on each build and `top_stream` on both (outside CI, `doc/synthesis.rst`) |
| `make layout` | place and route of both builds from the netlists of `make synth`, then their figures (outside CI); `make layout-source` and `make layout-receiver` run one |
| `make pnr` | the release flow (outside CI): the synthesis timing of both builds, the layout of each build with its targets, the proofs of the synthesized and routed netlists and the gate-level runs, all steps run and any failure fails it (`doc/synthesis.rst`, Release flow) |
| `make eqcheck` | proof that the netlist of `make synth` equals the RTL, for both builds (outside CI, `doc/synthesis.rst`) |
| `make eqcheck-routed-<build>` | proof, register by register, that the final netlist of the layout of `source` or `receiver` equals the netlist of `make synth` it was laid out from (outside CI) |
| `make eqcheck-selftest` | the proof of the source netlist with a planted fault, which must fail (outside CI); `make eqcheck-selftest-routed` does the same for the routed source netlist |
| `make model` | the Murphi models with rumur (outside CI) |
| `make formal` | the SymbiYosys proofs of `doc/formal.rst` |
| `make coverage` | every test that Verilator runs, then the line and branch coverage of `rtl/` and the cover points |
| `make coverage-report` | that report from the runs already in `build/test/verilator/` |
| `make coverage-check` | the same report, failing below 90 % of lines or of branches or on a cover point never hit |

Tests are rows of `tests.list` files: a name, a file list, a top and
optional plusargs. Verilator builds each file list and top once, in
`build/test/bench/verilator/`, and every test of it runs from that binary
with its own plusargs. The simulator compiles at every run. The top-level
tests share one bench, `sal_tb_top` with `+TEST=<name>`, which holds the
source and up to 21 receivers. Each top-level run is compiled with only the
receivers its test asks `setup()` for, and the nodes it leaves out are held
in reset with their clocks stopped. Builds start first and tests run in
parallel up to `NPROC`. Each test has `TEST_TIMEOUT` seconds (1,800) of
wall-clock time, and its log, capture and timing sit in
`build/test/<simulator>/<name>/`.

Every Verilator bench leaves loops of more than 100 statements rolled
(`--unroll-stmts 100`). Unrolled, the tracker bench became 150 MB of C++ and
its compiler took 6.4 GB per file. The unit benches are compiled without C++
optimization and build in under a minute each. The top-level bench is built
once with every test and all 21 receivers, and each test picks its receivers
with `setup()`. Its build differs from the unit benches' in four ways:

- The receiver is a hierarchical block, verilated and compiled once for all
  its instances (`lint/hierarchical.vlt`).
- The environment's tasks are thin wrappers around methods of the software
  model's class (`dv/tb/sal_tb_software.sv`, with the register access in
  `dv/tb/sal_tb_apb.sv`), because Verilator copies a module's task into
  every call. The methods hold no `fork` or delay, which the hierarchical
  build refuses, and nothing that a clocked process reaches is recursive,
  which made Verilator's scheduling of the bench grow past 13 GB.
- Every test runs in a forked process of its own, so it becomes a C++
  function of its own.
- Its C++ is compiled with `-O1`. Without it the build takes 3 CPU-minutes
  less and `top_repair_loss` runs 6.5 times as long.

The bench builds in about 7 CPU-minutes. `top_repair` and
`top_repair_full`, the two repair-latency measurements, and `top_late_random`
run in the simulator only (`VERILATOR_SKIPPED_TESTS`). In Verilator they took 13 and 14
CPU-minutes against 8 and 9 in the simulator, and the line, branch and cover
point figures of the other Verilator runs were the same without them.

A bench named in `VERILATOR_SKIPPED` runs in the simulator only. The list
is empty by default.

Every Verilator bench is built with line and branch coverage of the RTL
and with the cover points of the test plan (`doc/test_plan.rst`), which
sit in cover modules bound to each unit. The testbench and checkers get no
line or branch coverage (`lint/coverage.vlt`). Each run writes
`coverage.dat` next to its log, and `make coverage-report` merges the files
of the passing runs and prints each RTL file's lines and branches and each
cover point's hits, with the misses in `build/coverage/misses.txt`.
`make coverage-check` fails below 90 % of lines or of branches, on a cover
point of the plan that was never hit and has no waiver, on a passing run
without a coverage file, and on a report it cannot read. A waiver in
`dv/coverage_waivers.list` names a line or a cover point and gives the
reason. The report builds and runs nothing, so `make ci` calls it after
`make test`.

`.ci/run` passed on a clean clone of the commit whose RTL and tests this
tree holds, on all eight cores, in 47 minutes, while a run of `make pnr` on
four cores shared the machine for its first half. The commits after the
measured one change only documents and one comment of the RTL. On an
earlier release tree `.ci/run` took 69 minutes on two cores.
`make test` ran 252 tests, 125 in Verilator and 127 in the simulator, and
all passed. `top_late_random` took 1,317 s of wall time in Verilator on the
loaded machine (855 s of CPU), against 65 s in the simulator, so it now
runs in the simulator only, like `top_repair` and `top_repair_full`. That
change was made after the measured run and has not been through `.ci/run`.
A two-core run of `.ci/run` on this tree was still in its simulator tests
after 79 minutes, so the two-core aim of 75 minutes is missed.
`make formal` passed its nine tasks and `make mutants` killed its 27 rows.

The tools and their versions are listed in `tools/README.rst`.

## Features

Built and exercised by the tests listed in `dv/unit/*/tests.list` and
`dv/tests/tests.list`:

- Wire format of `doc/interface.rst`: Ethernet II, IPv4 with header checksum,
  UDP with a zero checksum and a 22-byte transport header, DATA, REPAIR, NACK,
  ACK, CONFIRM and SYNC, with the RELEASED, LAST and PARTIAL flags.
  Multicast MAC mapping, unicast control frames to the parent, and every
  receive drop reason with its own counter.
- Slot scheduler with 16 resident contexts, weighted shares, ties to the
  fewest reads in flight, repairs ahead of share order, parking, group epochs
  and the block-aligned 512-PSN window. A group is picked only when its
  segment has room that no host read holds, and a group passed over for room
  claims the slots that frames free once its credit is at its cap. An
  offered job is withdrawn when its group is closed or stopped. Token-bucket
  pacer.
- Host DMA with 16 reads of 256 bytes in flight (ARID = group), shared so
  that every group that can use one finds one, with four kept from groups
  whose reads may be slow (at most 12 for one group), into a
  16 KiB transmit buffer of sixteen 1 KiB slots, where a segment takes as
  many slots as its length needs, any free ones, with each group's segments
  offered in job order. Placement writes
  with completion records on one AWID, and release records. A write answered
  in error stops its group and gets no OK record. A disabled or stopped
  group's frames, CONFIRMs, SYNCs, release records and placements that have
  not started are withdrawn, and GROUP_DISABLE_DONE waits for its release
  record.
- Receive tracker that takes segments and control frames in arrival order,
  with the loss bitmap in RAM, duplicate discard, join mode,
  the ring limit, the beyond-window LOST sweep bounded by the ring limit,
  pending ranges, NACKs, CONFIRM and SYNC handling, and the discard of an old
  run's segments, control frames, NACKs and jobs by a run count that steps
  the cycle after the enable falls, with a stale mark that survives any
  number of restarts. The source marks waiting ACKs and NACKs of a disabled
  group the same way. Suppression timer wheel of 256
  slots that keeps its timers through a stall of any length.
- Aggregator with the child table and child addresses in SRAM macros, the
  subtree minimum, the ACK triggers, the restart gate, readmission with
  PARTIAL, the NACK filter and child liveness. A child ACK beyond the node's
  highest PSN waits for the DATA, REPAIR, CONFIRM and SYNC frames queued
  before it, and a closed group's queued ACKs and NACKs are withdrawn.
- Repair engine with cumulative ACK and release (held back for repairs being
  fetched), NACK classification, repair holdoff, the CONFIRM queue, and the
  tail probe by SYNC with its PARTIAL back-off and LAST spacing.
- APB register file with statistics counters and interrupts. Each build
  holds only the register fields it uses, and the other build's fields read
  as zero. Post-reset initialisation of every control table. C register header in `sw/`,
  which `top_registers` reads through DPI-C to reach every register and
  counter of both builds.

## Measured results

| Figure | Source build | Receiver build | Make target |
| --- | --- | --- | --- |
| cells | 124,766 | 177,290 | `make synth` |
| area, of which SRAM macros (µm²) | 3,253,716, 1,429,391 | 4,702,906, 1,909,889 | `make synth` |
| worst setup slack at 96 MHz, slow corner, layout estimate (target 0 or more) | +0.032 ns | +0.002 ns | `make synth` |
| worst setup slack, netlist as written (ideal clock, no sizing; target 0 or more) | -0.801 ns on 16 endpoints (missed) | +0.465 ns | `make synth` |
| after detailed routing: worst setup slack at 96 MHz, slow and fast corner (target 0 or more) | +0.649 ns, +2.833 ns | +1.248 ns, +2.930 ns | `make layout` |
| after detailed routing: worst hold slack, slow and fast corner (target 0 or more) | +0.233 ns, +0.139 ns | +0.153 ns, +0.081 ns | `make layout` |
| unrouted signal nets, routing DRC violations, antenna violations left (target 0, 0) | 0 of 144,073, 0, 0 | 0 of 201,891, 0, 0 | `make layout` |
| ports with a minimum and a maximum delay, `clk` left out (target all) | 811 of 811 | 811 of 811 | `make layout` |
| die, utilization with macros | 2,466.9 x 2,466.9 µm, 57.4 % | 3,102.4 x 3,102.4 µm, 51.8 % | `make layout` |
| power estimate, vectorless, slow corner | 102 mW | 136 mW | `make layout` |
| synthesized netlist proved equal to the RTL, macros compared at their pins | yes, 2,853 compare points, 89 s | yes, 4,687 compare points, 130 s | `make eqcheck` |
| routed netlist proved equal, register by register, to the synthesized netlist it was laid out from | yes, 53,436 compare points, 11 s (30 unread flops removed by the layout) | yes, 93,547 compare points, 10 s | `make eqcheck-routed-<build>` |
| netlist from unknown state: every control output known after reset, no transfer before initialisation | passes, 11 outputs over 2,151 cycles | passes, 11 outputs over 2,279 cycles | `make gls` |
| `top_stream` on both synthesized netlists, started from unknown state | passes, 102,187 checks | | `make gls` |
| formal proofs of `doc/formal.rst` (nine tasks, bounded ones with their depth) | 9 of 9 pass | | `make formal` |
| new-data goodput, one group to 8 receivers with 1 % loss each, 592 full segments, steady state over the middle 512 in 16 stretches, 1 µs hops (target at least 88 % of the line's payload rate) | 92.6 % in steady state, 95 % lower bound 90.8 %, 92.1 % first DATA to last completion | | `make test TESTS=top_goodput` |
| repairs per distinct lost PSN, reference tree with 1 % loss at each of its 21 receivers, 16 groups at once of 64 segments of 64 bytes each, 1 µs hops (target at most 1.1) | 1.005 (186 repairs for 185 PSNs), 95 % upper bound 1.015 | | `make test TESTS=top_repair_loss` |
| upstream losses drawing one NACK at the source and one repair, reference tree, 304 isolated losses in 16 groups at once, 64-byte segments, 1 µs hops (target at least 99 %) | 100 % (304 of 304), 95 % lower bound 99.02 % | | `make test TESTS=top_repair` |
| isolated single losses repaired at every receiver within 100 µs, same run, 304 upstream and 304 at one receiver (target at least 99 %) | 100 % (608 of 608), 95 % lower bound 99.51 %, 99th percentile 21.9 µs upstream and 56.2 µs at one receiver, medians 12.0 µs and 31.6 µs | | `make test TESTS=top_repair` |
| isolated single losses placed at every receiver within 100 µs with 4,096-byte segments at line rate, reference tree, 4 groups sharing the line, 152 upstream and 152 at one leaf, timed to the completion record, 1 µs hops (target at least 99 %) | 100 % (304 of 304), 95 % lower bound 99.02 %, 99th percentile 58.3 µs upstream and 94.9 µs at one leaf, medians 45.1 µs and 71.0 µs, longest 95.0 µs | | `make test TESTS=top_repair_full` |
| peak queue at an aggregator's port in the goodput and reference-tree runs | | at most 5,248 bytes, no drop | `make test TESTS="top_goodput top_repair top_repair_loss top_repair_full"` |
| idle flop enables asserted per cycle, 16 groups open, 300 µs measured after 300 µs without traffic (target under 1 %) | 0.040 % | 0.023 % | `make test TESTS=top_idle` |
| idle RAM accesses per µs in that window (target at most 1) | 0 | 0 | `make test TESTS=top_idle` |
| only the time base moves when idle | yes | yes | `make test TESTS=top_idle` |
| the same after a leaf was dropped and admitted again | 0.040 %, no RAM access | 0.023 %, no RAM access | `make test TESTS=top_idle_readmit` |
| ACK load at an aggregator of 8 children, 16 groups fed one segment at a time to 90 % of the line, PACE_RATE 0x0C01 (F = 8, G = 16), 768 µs measured | | peak queue 14,592 bytes with no drop, ACKs 5.28 % of the port against the pacer rule's 7.30 % | `make test TESTS=top_ack_load` |
| RTL lines run by the unit and top-level tests in Verilator (target 90 %) | 96.4 % (1,967 of 2,040), both builds' RTL together | | `make test coverage-check` |
| RTL branches taken, same runs (target 90 %) | 95.6 % (7,463 of 7,807) | | `make test coverage-check` |
| cover points of the test plan hit, same runs | 121 of 122, 1 waived with its reason | | `make test coverage-check` |
| mutants of `dv/mutants.tsv` killed by their tests (30 in the table, at most two waived) | 27 of the 27 rows run; rows 30 to 32 proved equivalent | | `make mutants` |
| `.ci/run` on a clean clone, eight cores (aim half an hour) and two cores (aim 75 minutes) | 47 min on eight cores beside a layout run for its first half (aim missed on a shared machine), two cores not measured on this tree (69 min on an earlier one) | | `.ci/run` (`make ci`) |

`doc/synthesis.rst` has the worst paths and the flops of each unit. Each
build is laid out whole and at full size, with every unit in it, from one
config (`syn/config.mk`) and one SDC (`syn/sal.sdc`), so neither is laid
out at a reduced size or unit by unit. The synthesis, layout, equivalence
and gate-level figures come from one run of `make pnr` on the RTL of commit
5c4e3c9 (later commits change only comments, tests and documents), in which
every step passed except `make synth-check`, which failed on the source's
netlist as written (see Known issues). Both builds were laid out again in
full runs of the flow. The receiver's netlist gave the same figures as
before, and so did its layout. No ECO or metal change was made, so the tree
holds no script or patch for one. The
goodput, repair, idle and ACK-load figures come from the simulator's runs in
`make ci`, one seed each, with the network's hop delay at 1 µs. The same
tests also pass in Verilator, but for `top_repair` and `top_repair_full`,
which run in the simulator only. The idle and ACK-load figures are
single measurements. The goodput and repair tests are sized to show their
targets with 95 % confidence, and each fails when its bound misses the
target:

- A share of trials is bounded below by the one-sided Clopper-Pearson bound.
  Showing 99 % takes 299 trials without a miss, and `top_repair` runs 304 of
  each kind.
- A ratio of totals (repairs per lost PSN, goodput) is bounded by the ratio
  estimate plus or minus Student's t times its standard error, taken from the
  spread over 16 independent stretches. These are the groups of
  `top_repair_loss` and 16 stretches of 32 PSNs in the steady state of
  `top_goodput`.

The goodput stretches are timed by their first DATA at the source. Timed by
completion at every receiver, each boundary moves with the repair latency of
any loss near it, and the spread then measures latency rather than the
repair share. Every PSN completes at every receiver, and the steady-state
rate by completion is the figure in the table.

`top_repair` and `top_repair_loss` run all 16 groups at once with 64-byte segments. Each group
gets a segment every 3.34 µs, the line time of a full segment, so a gap is
found as soon as it would be with full segments at line rate. Each group has
a loss every 30 PSNs (100 µs), and the losses of the groups are spread
evenly in between. A trial is therefore over before the next loss of its
group, and every trial stays an isolated loss within its group. The bound on
repairs per lost PSN rests on a single extra repair, and a one-sided 95 %
Poisson bound on that count gives 1.026, which also meets the target.

`top_repair_full` sends 4,096-byte segments at line rate in four groups
that share the line, so a group gets a segment every 13.6 µs and a receiver
finds a gap that much later. A group's next loss is planned as soon as every
receiver has placed its previous one, and the trials of both kinds count
together towards the 299. The test plan gives its sizing and the stages of a repair (Repair latency with
full segments).

On an earlier RTL, with `SEED=7`, the goodput and the two 64-byte repair
tests also passed. The goodput was then 89.8 % by completion and 90.4 % as
sent, with a lower bound of 88.3 %, so its margin depends on the seed. The
repair count was 1.019 with an upper bound of 1.037, and the repair trials
again had no miss.

In the simulator, `top_repair` takes about 8 CPU-minutes, `top_repair_full`
8, `top_repair_loss` 3.5 and `top_goodput` 1.7, each including its
compilation.

## Known issues

- `make model` is not part of CI. `make formal` is, and its large bounded
  tasks run in an engine that does not check at every cycle that the
  assumptions can still be met (`doc/formal.rst`, Engines). `aggr-minimum`
  (the upstream ACK never passes a counted child or the own value and never moves back) is proved only to 12
  cycles, with two of the eight children and without NACKs, which covers
  little more than one report. `cancel-bmc`, `aggr-union` and
  `release-holds` are bounded proofs as well. The aggregator's proofs tie
  the frame counts to one value and carry no stale marks, so in them a
  child ACK never waits for the frames queued before it and no child report
  is of an old run. The same properties run as concurrent assertions in the checkers in
  every simulation. The Murphi models were not run again on this tree.
- The message model took 125 s at a load average of about 14 and 569 s on a
  more heavily loaded machine, so on a busy machine it can pass the
  five-minute limit of `make model`.
- `make synth`, and with it `make pnr`, fail because the source misses
  96 MHz in the netlist as written (ideal clock, wire loads by fan-out, no
  sizing): by 0.801 ns on 16 endpoints, the room bits that the read path's
  allocator registers for the scheduler. They are reached from a read
  slot's issue count through the test of which jobs have all their reads
  back, the count of open transmit-buffer slots and the reserve that the
  room rule leaves to active groups (`doc/synthesis.rst`, Results). The
  source meets the clock in the layout estimate (+0.032 ns) and after place
  and route, and the receiver meets it in all three. Five other cycle-exact ways of
  writing the sum and compares landed between -0.69 and -1.53 ns in trial
  runs, and registering the settled slots, which would make a job's slots
  count as open a cycle later, measured -0.82 ns, so neither is in the
  tree. Moving the settled test itself ahead by a cycle was not tried. The
  paths that failed there before from the offered job into the room bits
  and the read-share flags, from the read slots into the retirement choice,
  and from the receiver's APB select into the aggregator were moved into
  the RTL's margin. The claim's reserve is registered per group, because
  selecting the claimant's size in the room test made this path miss by
  1.29 ns.
- A run of segments under 256 bytes right behind a full segment can find
  too few free receive slots while the full segment's placement holds its
  slots: in a trial run of `top_rx_run` with 64-byte segments (not a test of
  the suite), one full and one 64-byte group at shares 1 and 15 lost 18 and
  17 of 400 segments at the two receivers to DROP_NO_BUFFER, and with
  128-byte segments 3 of 400, which the repairs then recover (review row
  B5). Each short segment
  holds a whole 1 KiB slot, so taking any free slots did not change this.
- Slow host memory is recognised only by the age of reads. A group that is
  not yet slow may take the last block of the transmit buffer, or a fast
  group the last four reads, and if its own reads then turn slow, a group
  that turns active after it waits for the slow reads to return. The
  testbench does not exercise this case.
- While jobs waiting on slow host memory hold twelve of the sixteen
  transmit-buffer slots, a group of 4 KiB segments gets its share of the
  packet slots through a claim, but its fetch and its frame take the four
  open slots in turn, and the groups of short segments beside it wait for
  them. In `top_claim_room` groups 5 and 6 (256 bytes) and group 7 (4 KiB)
  send 33, 32 and 29 DATA in 20,000 cycles, about half the line, where
  groups 5 and 6 sent 378 and 377 without the claim and group 7 nothing.
  A claim lapses after 2,047 cycles, so a claimant refused room that long
  keeps only its credit until it takes a job, and a REPAIR of another group
  waits behind a claim like any take.
- With every read answered after 2 µs, eight and sixteen groups of 4 KiB
  segments fill 78.0 % and 77.8 % of the bus cycles in `top_read_groups`,
  96 % of the 80.9 % that the line needs, with 12 reads at the peak. The
  test accepts 95 % of the line rate, as `top_read_depth` does. Two and four
  groups reach 80.9 %.
- The tracker paces the LOST records of a sweep by the done events it
  takes, since a job counts as outstanding until its done event leaves the
  done queue. A sweep writes about one record every five cycles, where the
  host DMA could take one every two, so a long sweep holds the queues of
  every group behind it for longer.
- After a payload write answered in error, up to two write addresses of the
  group that were queued before the stop can still start while `awready`
  is low.
- The frame transmitter's checker does not see the stop pulse, so the
  withdrawal of a frame stopped before its first beat is checked by the
  unit bench and by the reference model's check of frames against disables,
  not by an assertion. The placement checker reads four signals of
  `sal_dma_place` by upward reference rather than through its bind.
- The full-segment repair latency is measured with four groups sharing the
  line. A receiver finds a loss only when the next segment of its group
  arrives, so the figure depends on how often a group gets a segment, which
  the requirement does not state. At four groups the slowest leaf loss took
  95.0 µs in the last `make ci`. At eight groups, on the RTL of release 1.0, 5 of 48 leaf losses took longer than 100 µs (the
  longest 105.6 µs) in one run of 96 trials, so the target is missed there.
  Most of a leaf loss's time is its suppression draw (up to 49 µs), the gap
  (one segment time of its group), the NACK waiting behind full frames on
  the way up (about 7 µs) and the repair waiting behind DATA already in the
  transmit buffer (11 to 18 µs). A repair ahead of fetched DATA at the
  source has not been tried.
- The idle and ACK-load figures come from one seed each. A permanently
  dropped child's 12.8 ms probe interval at the default TAIL_INTERVAL is not
  measured; the back-off was measured with TAIL_INTERVAL at 1 µs.
- The wire format carries no run number. A frame of a group's old run that
  reaches a receiver after the group was enabled again at a new START_PSN
  is taken as a segment of the new run and can complete up to a ring of its
  PSNs as LOST. The specification makes software wait for the old run to
  leave the network before a restart.
- At the source a NACK that needs more CONFIRM room than is free waits in
  the repair engine's first stage, as the holdoff rule allows. Meanwhile the
  ACKs and NACKs of every other group wait behind it in the up queue (and
  are dropped as DROP_NO_BUFFER once it is full), and the scheduler's
  repair pop cannot load, so no group is picked until a CONFIRM leaves.
  The wait ends as the MAC takes CONFIRMs and was not mended.
- A group enabled again at the source before GROUP_DISABLE_DONE sets can be
  delayed by its old run: a REPAIR read of the old run still counts as a
  repair being fetched and holds the released PSN at START_PSN, and the old
  run's jobs count towards PARK_LIMIT, until those reads drain. Nothing of
  the old run is sent.
- A receiver group's run count steps by two when its close and a tracker
  stop of the same group fall in one cycle. The stale-marking queues mark an
  entry only when the count's low bit flips, so an item waiting in the frame
  receiver's queues through exactly that cycle is not marked there. No test
  covers this coincidence, and it was not mended.
- A segment that the tracker takes in the cycle of the disable write itself
  is still tracked: its DATA pulse and highest PSN reach the aggregator,
  while its placement is dropped. The aggregator also sees the group's old
  highest PSN until the tracker has handled the enable.
- Seven FIFOs whose producers never look at the input ready (the DMA's W
  queue, the tracker's NACK, work, placement and LOST queues, and the
  aggregator's tag and NACK queues) rely on counts of their own units to
  never fill, and no assertion checks that a push is never refused. The
  tracker's done queue has that assertion.
- The register accesses of the top-level bench wait on a copy of the clock
  in an interface, and the order in which the simulator resumes the waiters
  of the two clock edges decides the cycle an access ends on. With the copy
  changing second, `top_expiry_repair` failed in the simulator. The bench
  reads the cycle of an access's end after every process of its edge has
  run. A monitor that reads the count at that edge before it moves then
  numbers the edge one lower, so a check of a frame against a disable can
  pass a frame offered one cycle late in such a simulator.
- Line and branch coverage are 96.4 % and 95.6 %. The register block's
  functions that pick each build's fields run only at elaboration, so
  Verilator counts their 39 lines as never run and the block shows 69.0 % of
  its lines. In the tracker's decide stage the join by DATA at the ring limit
  and a done event that carries a write error are not reached: the host
  DMA's stop pulse reaches the tracker before the failed job's done event,
  so the event finds an old epoch. These lines are not waived.
- One cover point of the test plan is waived because it cannot occur: a
  release held by a repair popped in the cycle of the ACK. An ACK waits
  while a pop of its group is in the repair pipeline, which
  `sal_repair_checker` asserts (`doc/test_plan.rst`).
- The layout's only design-rule check is the router's own. KLayout's DRC
  and LVS of the GDS were not run, the power figures are vectorless, and
  each build was laid out with one seed. The routed netlist is proved
  against the synthesized netlist it was laid out from, and that netlist
  against the RTL, rather than the routed netlist against the RTL in one
  proof. On this tree that proof of the source ended with no answer three
  times, within 10, 10 and 20 minutes (`doc/synthesis.rst`, Release flow).
- Gate-level simulation runs without timing and without the bound checkers
  and cover modules, which bind to RTL modules a flat netlist does not
  have. `top_stop_backpressure` reads an RTL flop and cannot run on
  netlists.
- `make eqcheck` proves the netlist of the last `make synth` with the
  stages of that run, and does not check that the two come from the same
  run.
- `make test-lint` reports four warnings on the top-level bench that its
  build waives, because it does not read `lint/hierarchical.vlt`.
