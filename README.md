# Saltarello-RDMA

Saltarello-RDMA is a reliable-multicast RDMA-write transport engine. One
source streams segments of up to 4,096 bytes over UDP on IPv4 multicast to 16
groups of receivers. Receivers report losses with selective NACKs that are
merged through an aggregation tree of fan-out 8, and the source repairs them
by multicast. The block is hand-written SystemVerilog for IHP SG13G2 at
96 MHz and ships as two builds from one tree.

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
| `dv/` | checkers bound to the RTL, unit testbenches, the top-level testbench and its tests, test inputs in `cases/` and `fixtures/` |
| `doc/` | `interface.rst` (ports, wire format, registers, protocol rules), `design.rst`, `design_review.rst`, `protocol_models.rst`, `formal.rst`, `synthesis.rst`, `mutants.rst`, `test_plan.rst` (cover points) |
| `model/` | Murphi models of the protocol and the tracker pipeline |
| `sw/` | the C register header |
| `syn/` | constraints and layout settings |
| `tools/` | the tool include and notes on which tool runs each step |

## Use

The test command is `make ci`, which runs lint, the unit and top-level
tests, the coverage check, the synthesis elaboration checks and the
mutants. `.ci/run` installs the Debian packages it needs and calls it.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and on every common module |
| `make test` | every unit test in Verilator and in the simulator, and every top-level test in the simulator, from a random start state; `TESTS="name ..."` picks tests, `SEED=n` overrides every test's own seed |
| `make elab` | synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line faults of `dv/mutants.tsv` of the units in `MUTANT_UNITS`, each applied to a copy and run against its unit test (`doc/mutants.rst`) |
| `make synth` | synthesis of both builds at the slow corner with `syn/sal.sdc` (outside CI) |
| `make model` | the Murphi models with rumur (outside CI) |
| `make formal` | the SymbiYosys proofs of `doc/formal.rst` (outside CI) |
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

The top-level tests run in the simulator only (see Known issues). Verilator
compiles its benches without C++ optimization, because the tracker and
repair benches each hold their tests in one function of about 50 MB. For
the top-level bench the Makefile verilates the receiver as a hierarchical
block, once for all 21 instances (`lint/hierarchical.vlt`). That build is
left out of `make test` by `VERILATOR_SKIPPED` and can be tried with
`make test VERILATOR_SKIPPED=`.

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

On a clean clone with eight cores, `.ci/run` took 17.4 minutes from start
to end. The builds and runs of `make test` add up to 88 CPU-minutes, 57 of
them the simulator's runs of the top-level tests (`top_repair` alone takes
13.6 CPU-minutes), and `make mutants` ran its 27 rows within that time. On
two cores we expect about an hour.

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
  and the block-aligned 512-PSN window. Token-bucket pacer.
- Host DMA with 16 reads of 256 bytes in flight (ARID = group) into a 16 KiB
  transmit buffer, placement writes with completion records on one AWID, and
  release records. A disabled or stopped group's frames and placements that
  have not started are withdrawn.
- Receive tracker with the loss bitmap in RAM, duplicate discard, join mode,
  the ring limit, the beyond-window LOST sweep bounded by the ring limit,
  pending ranges, NACKs, CONFIRM and SYNC handling. Suppression timer wheel
  of 256 slots.
- Aggregator with the child table and child addresses in SRAM macros, the
  subtree minimum, the ACK triggers, the restart gate, readmission with
  PARTIAL, the NACK filter and child liveness.
- Repair engine with cumulative ACK and release (held back for repairs being
  fetched), NACK classification, repair holdoff, the CONFIRM queue, and the
  tail probe by SYNC with its PARTIAL back-off and LAST spacing.
- APB register file with statistics counters and interrupts. Post-reset
  initialisation of every control table. C register header in `sw/`,
  which `top_registers` reads through DPI-C to reach every register and
  counter of both builds.

## Measured results

| Figure | Source build | Receiver build | Make target |
| --- | --- | --- | --- |
| cells | 98,598 | 160,841 | `make synth` |
| area, of which SRAM macros (µm²) | 2,933,340, 1,429,391 | 4,450,779, 1,909,889 | `make synth` |
| worst setup slack at 96 MHz, slow corner, layout estimate | +0.325 ns | +0.281 ns | `make synth` |
| worst setup slack, netlist as written (ideal clock, no sizing) | +0.272 ns | -0.910 ns, 51 endpoints | `make synth` |
| new-data goodput, one group to 8 receivers with 1 % loss each, 592 full segments, steady state over the middle 512 in 16 stretches, 1 µs hops (target at least 88 % of the line's payload rate) | 92.6 % in steady state, 95 % lower bound 90.8 %, 92.1 % first DATA to last completion | | `make test TESTS=top_goodput` |
| repairs per distinct lost PSN, reference tree with 1 % loss at each of its 21 receivers, 16 groups at once of 64 segments of 64 bytes each, 1 µs hops (target at most 1.1) | 1.010 (197 repairs for 195 PSNs), 95 % upper bound 1.023 | | `make test TESTS=top_repair_loss` |
| upstream losses drawing one NACK at the source and one repair, reference tree, 304 isolated losses in 16 groups at once, 64-byte segments, 1 µs hops (target at least 99 %) | 100 % (304 of 304), 95 % lower bound 99.02 % | | `make test TESTS=top_repair` |
| isolated single losses repaired at every receiver within 100 µs, same run, 304 upstream and 304 at one receiver (target at least 99 %) | 100 % (608 of 608), 95 % lower bound 99.51 %, 99th percentile 21.8 µs upstream and 56.0 µs at one receiver, medians 12.2 µs and 31.6 µs | | `make test TESTS=top_repair` |
| peak queue at an aggregator's port in the goodput and reference-tree runs | | 2,368 to 4,608 bytes, no drop | `make test TESTS="top_goodput top_repair top_repair_loss"` |
| idle flop enables asserted per cycle, 16 groups open, 300 µs measured after 300 µs without traffic (target under 1 %) | 0.039 % | 0.025 % | `make test TESTS=top_idle` |
| idle RAM accesses per µs in that window (target at most 1) | 0 | 0 | `make test TESTS=top_idle` |
| only the time base moves when idle | yes | yes | `make test TESTS=top_idle` |
| the same after a leaf was dropped and admitted again | 0.039 %, no RAM access | 0.025 %, no RAM access | `make test TESTS=top_idle_readmit` |
| ACK load at an aggregator of 8 children, 16 groups fed one segment at a time to 90 % of the line, PACE_RATE 0x0C01 (F = 8, G = 16), 768 µs measured | | peak queue 15,168 bytes with no drop, ACKs 5.28 % of the port against the pacer rule's 7.30 % | `make test TESTS=top_ack_load` |
| RTL lines run by the 29 unit tests in Verilator (target 90 %) | 97.8 % (1,618 of 1,655), both builds' RTL together | | `make test coverage-check` |
| RTL branches taken, same runs (target 90 %) | 98.2 % (2,295 of 2,337) | | `make test coverage-check` |
| cover points of the test plan hit, same runs | 88 of 92, 4 waived with reasons | | `make test coverage-check` |

`doc/synthesis.rst` has the worst paths and the flops of each unit. The
goodput, repair, idle and ACK-load figures come from the simulator, one seed
each, with the network's hop delay at 1 µs. The idle and ACK-load figures are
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

The repair tests run all 16 groups at once with 64-byte segments. Each group
gets a segment every 3.34 µs, the line time of a full segment, so a gap is
found as soon as it would be with full segments at line rate. Each group has
a loss every 30 PSNs (100 µs), and the losses of the groups are spread
evenly in between. A trial is therefore over before the next loss of its
group, and every trial stays an isolated loss within its group. The bound on
repairs per lost PSN rests on only two groups with an extra repair, and a
Poisson bound on those two extra repairs gives 1.032, which also meets the
target.

With `SEED=7` the three tests also pass. The goodput is then 89.8 % by
completion and 90.4 % as sent, with a lower bound of 88.3 %, so its margin
depends on the seed. The repair count is 1.019 with an upper bound of 1.037,
and the repair trials again have no miss.

In the simulator, `top_repair` takes about 15 CPU-minutes, `top_repair_loss`
7.5 and `top_goodput` 3.5, each including its compilation.

## Known issues

- The top-level tests run in the simulator only, so the coverage figures
  come from the unit tests alone. Latch-gated node clocks made Verilator's
  scheduling grow past 16 GB. Under `VERILATOR` the clock process now
  gates the node clocks itself, and with the receiver as a hierarchical
  block the model around the designs stays under 650 MB. Its verilation
  time then grows with the number of tests included (about 15 CPU-seconds
  for one test and 85 for ten, with one receiver), and with 21 receivers
  and all 38 tests it had not finished after 8 CPU-minutes, so the bench
  stays out of `make test` (`VERILATOR_SKIPPED`). A one-receiver build ran
  `top_stream` to its end in 298 s against 37 s in the simulator, and then
  crashed while writing its coverage file, because a hierarchical block
  frees its model first. The testbench now writes the file before
  `$finish`, which no build has run yet. One earlier Verilator run of
  `top_stream`, on RTL that was changing at the time, reported
  TAIL_PROBE 2 where 0 was expected. It was not repeated.
- The receiver build meets 96 MHz in the layout estimate (+0.281 ns) but
  not in the netlist as written, which misses by up to 0.910 ns on 51
  endpoints: the aggregator's compute stage into its per-group drop flags,
  the tracker's decide stage into its write-back register, and a partial
  product of the range delay (`doc/synthesis.rst`). Runs of the same RTL
  gave between +0.115 ns and -0.910 ns, because synthesis trades spare time
  for area. The DMA setup paths also move from run to run. In other runs of
  nearly the same RTL, the source's read setup missed by up to 0.87 ns in
  the netlist as written, and the receiver's placement setup by up to
  1.89 ns. So the source's pass in the table is one run's result. This is
  the third round of pipelining, and no further round was made.
- `make formal` and `make model` are not part of CI. The nine proofs take
  about 44 CPU-minutes, 40 of them `aggr-minimum`, which is too long for
  CI's two-hour limit on two cores. The proofs passed in their last runs
  (`doc/formal.rst`).
- `aggr-minimum` (the upstream ACK never passes a counted child or the own
  value and never moves back) is proved only to 12 cycles, with two of the
  eight children and without NACKs. A child's report reaches a committed ACK
  after nine cycles, so the proof covers little more than one report. The
  same properties run as concurrent assertions in `sal_aggr_checker` in
  every simulation.
- The message model takes 141 s on an idle machine and 569 s on a loaded
  one, over the five-minute limit of `make model`. It is not cut down,
  because a smaller ring never reaches the ring-limit cases.
- Four cover points of the test plan are waived because no test reaches
  them yet: a readmission whose ACK carries PARTIAL in the aggregator's unit
  test, a stale segment dropped at the head of the DMA's queue, a release
  held by a repair popped in the cycle of the ACK, and the carry into a
  statistics counter's upper half (`doc/test_plan.rst`).
- The repair latency is measured with 64-byte segments. A full-segment
  repair also waits behind full frames on the way to the receivers, and that
  case is not measured at the requirements' confidence. The idle and
  ACK-load figures come from one seed each. A permanently dropped child's
  12.8 ms probe interval at the default TAIL_INTERVAL is not measured; the
  back-off was measured with TAIL_INTERVAL at 1 µs.
- `top_error_repair` counts the REPAIR reads in flight within a fixed
  window, so one more cycle of DMA read latency can make it see none.
- Read from the RTL and not tested: with `tready` held low, a DATA frame
  that the frame transmitter has taken behind a frame waiting on the MAC
  counts as started, so stopping its group does not withdraw it.
- The held-PSN table's epoch number is 8 bits, so an entry left untouched for
  a multiple of 256 epochs with the same tag can hold its old PSNs for up to
  two more epochs. A closed and quickly reopened group keeps its holdoff
  entries, so a NACK within two holdoff times of the close is confirmed but
  not repaired until the receiver retries.
- The register block holds about 6,300 flops in each build: the group
  configuration registers, the doorbells and start PSNs, and all 47
  statistics counters, including about 1,000 flops of counters that a build
  never moves.
- Synthesis warns that an unknown value can reach a FIFO's slots by way of
  the tracker's decide stage, where simulation and the netlist could
  differ. It was not traced further.
