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
| `doc/` | `interface.rst` (ports, wire format, registers, protocol rules), `design.rst`, `design_review.rst`, `protocol_models.rst` |
| `model/` | Murphi models of the protocol and the tracker pipeline |
| `sw/` | the C register header |
| `syn/` | constraints and layout settings |
| `tools/` | the tool include and notes on which tool runs each step |

## Use

The test command is `make ci`, which runs lint, the unit and top-level
tests in both simulators, and the synthesis elaboration checks. `.ci/run`
installs the Debian packages it needs and calls it.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and on every common module |
| `make test` | every unit and top-level test in Verilator and in the simulator, from a random start state |
| `make elab` | synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make mutants` | one-line faults of `dv/mutants.tsv`, each applied to a copy and run against its unit test |
| `make synth` | synthesis of both builds at the slow corner with `syn/sal.sdc` (outside CI) |
| `make model` | the Murphi models with rumur (outside CI) |
| `make formal` | the SymbiYosys proofs of `doc/formal.rst` (outside CI) |

The tools and their versions are listed in `tools/README.rst`.

## Features

Built and exercised by the tests listed in `dv/unit/*/tests.list` and
`dv/tests/tests.list`:

- Wire format of `doc/interface.rst`: Ethernet II, IPv4 with header checksum,
  UDP with a zero checksum and a 22-byte transport header, DATA, REPAIR, NACK,
  ACK, CONFIRM and SYNC. Multicast MAC mapping, unicast control frames to the
  parent, and every receive drop reason with its own counter.
- Slot scheduler with 16 resident contexts, weighted shares, ties to the
  fewest reads in flight, repairs ahead of share order, parking, group epochs
  and the block-aligned 512-PSN window. Token-bucket pacer.
- Host DMA with 16 reads of 256 bytes in flight (ARID = group) into a 16 KiB
  transmit buffer, placement writes with completion records on one AWID, and
  release records.
- Receive tracker with the loss bitmap in RAM, duplicate discard, join mode,
  the consumer limit, the out-of-window LOST sweep, pending ranges, NACKs,
  CONFIRM and SYNC handling. Suppression timer wheel of 256 slots.
- Aggregator with the child table, the subtree minimum, the ACK triggers, the
  restart gate, the NACK filter and child liveness.
- Repair engine with cumulative ACK and release (held back for repairs being
  fetched), NACK classification, repair holdoff, the CONFIRM queue and the
  tail probe by SYNC.
- APB register file with statistics counters and interrupts. Post-reset
  initialisation of every control table.

## Measured results

| Figure | Source build | Receiver build | Make target |
| --- | --- | --- | --- |
| cells | 89,116 | 181,354 | `make synth` |
| area, of which SRAM macros (µm²) | 2,818,105, 1,429,391 | 4,557,111, 1,708,933 | `make synth` |
| worst setup slack at 96 MHz, slow corner, layout estimate | +0.267 ns | +0.136 ns | `make synth` |
| worst setup slack, netlist as written (ideal clock, no sizing) | -2.051 ns | -1.155 ns | `make synth` |

`doc/synthesis.rst` has the worst paths. The requirements' targets for
goodput, repair count, repair latency and idle activity have not been
measured yet (see below).

## Known issues

- The aggregator's unit tests fail on six cases (a restarted child's first
  ACK behind the start value is dropped, the report that opens the restart
  gate is left out of the minimum, silent children are dropped early, a child
  that sends only NACKs is dropped, keepalive ACKs leave early, and ACKs can
  go out of order after a SYNC), and the `aggr-minimum` proof of `make formal`
  finds a seventh: the registered minimum lags the child table by a cycle, so
  an ACK can pass a child's first report. They are written up in `dv/tests/failures.md`
  and listed in `dv/known_issues.list`.
- `top_disable` fails in the simulator: after a read error stops a group, the
  receiver completes a PSN that the source never sent (`dv/tests/failures.md`,
  F2). `top_loss` and `top_tree` have not been seen passing on the final RTL.
  All three are in `dv/known_issues.list`.
- The PARTIAL ACK flag, which the protocol model showed is needed so that a
  readmitted node that lost the tail still finishes, is specified but not yet
  in the RTL. The aggregator still counts a readmitted child at the reported
  minimum, and the source's tail timer does not look at PARTIAL.
- The counterexamples of the Murphi models (`doc/protocol_models.rst`) are
  not yet directed RTL tests.
- Not built yet: the goodput, single-NACK, repairs-per-PSN and 100 µs latency
  target tests, the idle-activity measurement, line and branch coverage, the
  SymbiYosys proofs in CI (`make formal` gives 8 passed, 1 failed), and the top-level tests of the corner cases that
  need a tree (timer expiring with its repair, silent child, receiver rejoin,
  lost final ACK, root rejoin after more than the window).
- Synthesis meets 96 MHz only after layout sizing. The netlist as written
  fails by up to 2.05 ns on paths listed in `doc/synthesis.rst`, and these
  are to be pipelined in the RTL.
- The group configuration registers hold 4,432 flops in all, counting the
  doorbells and start PSNs.
- The held-PSN table's epoch number is 8 bits, so an entry left untouched for
  a multiple of 256 epochs with the same tag can hold its old PSNs for up to
  two more epochs. A closed and quickly reopened group keeps its holdoff
  entries, so a NACK within two holdoff times of the close is confirmed but
  not repaired until the receiver retries.
- Mutants run in CI for the frame engine and the DMA only. Wheel mutant 17
  survives its test, so the wheel's lag path needs a test of its own, and the
  other units' rows have not all been seen killed yet.
