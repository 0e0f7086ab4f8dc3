# Failures seen by the top-level tests

Each case gives the stimulus, what the specification expects and what the design did.
The tests named stay in `dv/tests/tests.list` and keep failing until the design is fixed.

## F1. Valid and ready outputs high while `rst_n` is low at power-on (settled)

- Tests: every test in `dv/tests/tests.list`. Whether a test hits it depends on the
  random start state, so with seed 1 `top_reset` and `top_rx_drops` pass in the
  simulator and fail in Verilator, where the bound checker stops the run.
- Stimulus: every flop starts from a random value, and `rst_n` falls 1 ps after time 0
  and stays low for at least eight cycles.
- Expected: while `rst_n` is low, `sal_mac_tvalid` and every AXI valid and ready output
  are low (specification, "Reset, initialisation and group disable").
- Seen: at the first rising clock edge with `rst_n` low, both builds drive some of
  `sal_mac_tvalid`, `sal_mem_awvalid`, `sal_mem_wvalid`, `sal_mem_arvalid`,
  `sal_mem_bready` and `sal_mem_rready` high (which ones depends on the start state).
  From the second edge they are low, so these outputs see the reset only through a
  clocked path. The bound checker `sal_dma_checker` (`a_closed_in_reset` and
  `a_quiet_in_reset`) fails in the same cycle.

Outcome: in silicon a reset that is low at power-on holds every flop. In
simulation from a random start a reset that is already low at time zero gives
the flops no edge, so they take it at the first clock edge. The reset
synchronizer now passes assertion straight through, the power-on checks of the
memory and MAC models start at the second clock edge of the run, and the
bound checkers start with their checks off. Resets in mid-run fall with an
edge and are checked from their first cycle.

## Aggregator unit test (`aggr_directed`, `aggr_random`)

Found by the aggregator's unit testbench with ACK_INTERVAL 20 µs and
MISSED_LIMIT 2, a microsecond tick every 16 cycles. The upstream request
that changed while valid and not ready, and the NACK_SENT count, were fixed
by registering the request. These remain open:

- A1. After a restart with START_PSN 0x8C, child 1 reports 0x64. Expected an
  ACK of 0x64. Seen: the child's ACKs counted as ACK_IGNORED and an ACK of
  0x8C, past the child. In join mode nothing is sent at all.
- A2. Own value and children 0 and 1 at 0x2050, then child 2 reports 0x2048
  and opens the gate. Expected an ACK of 0x2048. Seen: 0x2050, after which
  0x2048 is ignored.
- A3. Two silent children: the ACK left 22 µs after enable against an
  expected 40 µs. Three silent children: one dropped at 25 µs and the other
  two at 45 µs.
- A4. A child that sends only NACKs, one every 6 µs, is dropped 54 µs after
  its last ACK.
- A5. A keepalive ACK 25 µs after the previous one with ACK_INTERVAL 36 µs.
- A6. After a SYNC, group 9 sent ACKs 0x2269F0, 0x2269EE, 0x2269F0 within
  five cycles.

## F2. A PSN completed that the source never sent (`top_disable`, simulator)

- Stimulus: groups streaming to one receiver, then an AXI read error armed on
  group 2 at PSN 0x8ED031, which stops the group at the source. The test then
  disables and enables the group from a new START_PSN.
- Expected: the receiver completes only PSNs that the source sent.
- Seen: at cycle 63,043 the receiver writes a completion record for group 2,
  PSN 0x8ED030, which the reference model never saw on the wire. Not yet
  traced to a unit.

## A7. The aggregator commits an ACK past a child's first report (formal, `aggr-minimum`)

- Stimulus: group 1 opened with START_PSN 0x7F00 and child 7 in CHILD_MASK;
  child 7 reports 0x3000 in the opening cycle and the own tracker reports
  0x8000 two cycles later.
- Expected: no ACK upstream beyond child 7's value (0x7F00 after the clamp).
- Seen: in cycle 4 the gate is open while the registered minimum still holds
  0x8000, so ACK 0x8000 is committed and the next ACK goes backwards. The
  minimum register lags the child table by one cycle, and once the reported
  value passes a known child its 10-bit offset wraps.
