Protocol models
===============

We check the group protocol with two Murphi models before and beside the RTL.
``model/sal_protocol.m`` holds the messages between the source, two
receiver-aggregator nodes and their leaves. ``model/sal_tracker_pipe.m`` holds
the receive tracker's read-modify-write pipeline cycle by cycle. Both run
under rumur from ``make model``, which is not part of CI. A model passes only
when every reachable state has been explored with no error, no deadlock, every
cover statement hit and every liveness property proved.

Message model
-------------

The source has one child, the root node. The root node has its own tracker,
one leaf and the second aggregator node as inputs. The second node has its own
tracker and one leaf. This gives one source, two aggregators and four
receivers (two own trackers and two leaves), and every receiver sits under an
aggregator. A leaf and a deeper leaf, an own tracker and an aggregator behind
an aggregator are all present, so every kind of input is checked.

.. list-table:: Scaled sizes
   :header-rows: 1

   * - Item
     - Design
     - Model
   * - PSN space
     - 2^24
     - 16
   * - block
     - 64 PSNs
     - 2 PSNs
   * - window
     - 8 blocks
     - 2 blocks (4 PSNs)
   * - ring entries at source and nodes
     - at least 512
     - 4
   * - first PSN
     - START_PSN
     - 13
   * - segments sent
     - unbounded
     - 5 (PSNs 13, 14, 15, 0, 1)
   * - faults per run
     - finite
     - 2 (lost frames, node resets and software stalls)
   * - duplicated frames per run
     - finite
     - 1
   * - node resets, software stalls
     - any
     - at most one each

The stream starts at the second PSN of a block and three PSNs short of the wrap,
so the first cumulative ACK is unaligned, the source window loses one PSN to
block alignment, and both the window and the block slots move across the
wrap. Offsets are taken as signed numbers modulo 16, so a PSN is in the window
at offsets 0 to 3, beyond it at 4 to 7 and behind the base at -8 to -1. A
larger window would need a larger PSN space and more segments to close it,
and the state count grows with both.

The model contains:

- the source's next PSN, cumulative ACK, producer PSN, repair-pending set and
  repair holdoff, one repair fetch at a time with the released PSN held by
  it, the window and the tail timer with SYNC
- per node the window base, highest PSN seen, consumer PSN, the completed
  PSNs of the window and the IDLE, ARMED and WAIT pending ranges
- per aggregator the restart gate, the child table (alive, known, ACK), the
  reported minimum and the NACK filter
- the child ACK checks: an ACK beyond the node's own *h* + 1, or taken while
  the node has no base, is ignored, a first report may lie up to one window
  behind the reported minimum, and a dropped child's stored ACK is forgotten,
  so its next ACK readmits it whatever its value
- CONFIRMs with and without RELEASED, join mode by DATA or SYNC, the receive
  ring limit *L*, the completion of PSNs beyond the window as LOST up to the
  lesser of the released point and *L*, and a SYNC at *s* that first sweeps
  as a segment at *s* - 1 and then marks PSNs as seen up to the first of
  *s* - 1, the window end and *L* - 1
- the source's PARTIAL flag, taken from every root ACK in [*c*, *n*], which
  keeps the tail timer running while *c* equals *n*

States that differ only in values nothing reads are merged, which loses no
behaviour:

- Once the fault budget is spent, the counters of node resets and software
  stalls are set to their limits. They only enable fault rules, and none of
  those can fire any more.
- A dropped input keeps no ACK, PARTIAL flag or known flag. Its next ACK
  overwrites them before anything reads them, and an ACK that does not
  readmit it leaves nothing behind.

Timing is abstract. We reduced it as follows to keep the run within five
minutes.

- A multicast frame reaches all four nodes in one step. It can be lost at one
  node, lost upstream of all of them, taken twice by one node, or taken with
  the ACK that a leaf sends in reply lost.
- A leaf's ACK and NACK reach its aggregator in the step that sends them or
  are lost. The two aggregator hops (second node to root, root to source)
  hold one ACK and one NACK in flight. A newer ACK replaces the one in flight.
- ACKs are sent on every change, which covers the block, interval and quiet
  triggers, and are repeated on SYNC. The LAST flag is therefore not carried,
  and neither is the LAST spacing of one per ACK_INTERVAL or the probe
  spacing that follows from it.
- The tail timer may fire whenever its condition holds and nothing is in
  flight. Its back-off (up to 8 or 256 x TAIL_INTERVAL) only spaces the
  probes in time, so it is not modelled.
- A CONFIRM leaves in the step in which the source takes the NACK, ahead of
  any data.
- A first NACK timer (ARMED) may fire at any time. Retries (WAIT), holdoff
  ends, the tail timer and the missed-ACK drop fire only while no ACK, NACK
  or repair fetch is in flight, because each of them is far longer than a
  round trip. A retry also waits until no PSN is held anywhere.
- Placement is part of acceptance. Software consumes completions at once,
  except that the software of one leaf may stall once and catch up later.

.. list-table:: Properties of the message model
   :header-rows: 1

   * - Name
     - Property
     - How it is checked
   * - P1
     - Nothing is released at the source before every counted node holds it.
     - An invariant over every node that is running and alive along its path
       to the root, for every PSN from its join point to the cumulative ACK.
   * - P1
     - A PSN completes as LOST only after its release.
     - An assertion at every LOST completion.
   * - P2
     - Each PSN completes exactly once per node.
     - An assertion at every completion. No completion may overwrite an
       unconsumed ring slot.
   * - P3
     - Every node completes every PSN it owes once the faults are spent.
     - A liveness property. From every reachable state, after the remaining
       fault budget is spent, a state is reachable in which the source is
       fully acknowledged and every node has completed every PSN from its
       join point.
   * - P4
     - A REPAIR carries its own PSN's data.
     - An assertion that the ring slot still holds the REPAIR's PSN when its
       fetch ends.
   * -
     - A message that a state does not expect is an error.
     - Errors for an unaligned NACK or CONFIRM, a NACK at or beyond the next
       PSN, an ACK beyond the next PSN and a minimum that moves backwards.

A reset of a node starts a new session for the exactly-once check, because
software restarts its view of the ring with the node. A rejoined node owes
every PSN from its join point.

Pipeline model
--------------

The tracker pipeline has four stages. The issue stage picks an event and
presents its loss-bitmap read to the single-port RAM. The data returns in the
read stage, the compute stage works on it and the write-back stage writes the
word, updates the base, highest PSN, block-full summary and pending-range
table, and arms or cancels the timer wheel. An event issues at most every
second cycle. An event of a group with an event in any stage waits at issue,
and there is no bypass. The arbiter takes, in order, an internal advance, a
frame or placement, then a timer expiry. An expiry whose range is IDLE is
dropped at issue.

.. list-table:: Scaled sizes
   :header-rows: 1

   * - Item
     - Design
     - Model
   * - groups
     - 16
     - 2
   * - block
     - 64 PSNs
     - 2 PSNs
   * - window
     - 8 blocks
     - 2 blocks
   * - PSN space
     - 2^24
     - 8, with PSNs 0 to 5 used, so the third block reuses slot 0
   * - timer wheel
     - 256 slots of 1 us
     - one pending bit per range, drained at any time

Group 0 receives segments, placements, CONFIRMs with and without RELEASED and
SYNC. Group 1 receives duplicates only, which compete for the issue slot and
the RAM port but leave its tables unchanged. The tables of the two groups
never share a word, so the full checks on group 0 stand for both. One
placement is in flight at a time, and a CONFIRM lists PSNs that the node
misses or missed when it was sent.

A reference applies each event at once when it issues. After every write
back of a group with nothing else in flight, the model compares the RAM words
and flops of that group with the reference.

.. list-table:: Properties of the pipeline model
   :header-rows: 1

   * - Property
     - How it is checked
   * - no lost update
     - The tables equal the reference after write back. No RAM word is read
       while an older event still has to write it.
   * - one RAM access per cycle
     - An assertion on the issue read and the write back.
   * - no NACK for a canceled range
     - An expiry that reaches the RAM finds its range ARMED or WAIT. An expiry
       never issues ahead of a waiting segment that completes its block.
   * - no NACK with an empty bitmap
     - A NACK carries exactly the missing PSNs of the reference, and an
       expiry with none goes IDLE.
   * - base never passes an incomplete PSN
     - An assertion at every base step.
   * - an armed range keeps its timer
     - An invariant. A range that is not IDLE has a wheel entry or an expiry
       on its way.
   * - no deadlock
     - A liveness property. From every state the pipeline and its queues can
       drain.

Results
-------

The figures come from one ``make BUILD=build/fm NPROC=2 model`` run, with the
checker on two threads (``rumur --threads 2``) and the generated C compiled
with ``-O2 -mcx16``, on an eight-core machine that other jobs kept at a load
average of about 14. Run time is the checker's own, including the final
liveness pass. Generating and compiling the C took about another 30 s per
model.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - ``sal_protocol``
     - 410,207
     - 2,058,746
     - 125 s
     - pass
   * - ``sal_tracker_pipe``
     - 1,244,282
     - 2,866,471
     - 87 s
     - pass

Before the merges above, the message model had 491,035 states and took
192 s at a load of about 15, 141 s on an idle machine and 569 s at a load of
20 to 40, which is past the 300 s limit of ``make model``. About half of its
time is the final liveness pass, which runs on one thread and scans every
state again until no new state is proved, so the time follows the state
count. A message model with four segments instead of five is faster still,
but it never fills the receive ring of the stalled node and so loses the ring
limit cases, and we kept five. Every cover statement of both models is hit,
among them the receive ring limit and the LOST sweep before it.

The first run of the changed message model found no error, but a new cover
statement for a SYNC clipped at *L* - 1 was never reached. A node in the
minimum limits the source window to its own *L* - 512, so *s* - 1 stays
below *L* for every counted node. The clip only acts for a node outside the
minimum whose software lags, which the model does not reach with one stall.
The cover was removed and the clip kept. There is no new counterexample, and
so no new directed test.

The cover statements confirm that each scenario of interest is reached. In
the message model these include a repair fetch that outlives the cumulative
ACK, a NACK for a released PSN, a held PSN confirmed but not repaired, a
segment beyond the window, the receive ring limit, SYNC giving a joining node
its base, the restart gate opening, the tail probe with a closed window, and
child ACKs ignored beyond the node's *h* + 1 or before the node has a base.
In the pipeline model they include an expiry meeting its repair at issue, a
new gap re-arming a WAIT range, a CONFIRM that leaves a range ARMED, the base
entering a block it has not read and an issue held back by a write back.

What the models leave out
-------------------------

- Real delays and their ratios. Timers fire in the order that the timing
  bullets above allow, so a result that needs, for example, a NACK storm
  during one suppression interval is outside the models.
- A live child dropped because several keepalives in a row were lost. Only
  silent inputs are dropped (a node in reset, a joining own tracker, or an
  aggregator whose gate is closed).
- Reordering on a link, group disable and epochs, AXI errors, pacing, shares
  and the transmit buffer.
- In the pipeline model the second RAM access of the timer wheel, the wheel's
  slot arithmetic and the draw of delays, join mode, segments beyond the
  window (the message model covers them) and more than one placement in
  flight.
- The aggregator's pipeline (read, compute and write-back stages with a
  forwarded lane, then two minimum stages). The formal minimum proof covers
  it instead.

What we had to decide
---------------------

- The own tracker of a node is an input of its aggregator with a lossless
  path. While it is joining it has no ACK, so the restart gate may drop it as
  silent, and it is counted again like any other input.
- A SYNC whose PSN minus one lies beyond the window first completes the
  released PSNs as LOST, as a segment beyond the window does, and then marks
  PSNs as seen up to the window end.
- A RELEASED CONFIRM completes only PSNs that the node has seen and misses.
- Completions beyond the ring limit are never written. A segment beyond the
  window therefore completes released PSNs as LOST only as far as the ring
  allows, and is dropped when the base cannot reach the point it proves.
- A child ACK is bounded by the node's own *h* + 1, not by the reported
  minimum plus the window. An ACK exactly one window ahead of the reported
  minimum is accepted when the own tracker has seen the PSN before it (see
  below).
- A first report is counted when it lies at most one window behind the
  reported minimum, and the check is skipped while the node has reported
  nothing since its restart.
- In the pipeline, a SYNC works on the block of its PSN minus one, and an
  event whose block has left the window does not touch the RAM word.
- An advance that reaches a block that is not full and was not read is
  finished by an internal advance event, which is the second RAM read that
  an advance may take.

Counterexamples and their fixes
-------------------------------

Tail loss at a node outside the minimum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a readmitted child that is behind counts at the reported minimum and
the tail timer stops at full acknowledgement, the message model deadlocks
after one reset and one lost frame.

#. The second aggregator node resets and comes back in join mode. Its gate is
   closed, so it is silent, and the root drops it from its minimum.
#. The node joins at the next DATA and its gate opens. The source sends the
   rest of the burst and the root, without the node, acknowledges it.
#. The last DATA of the burst is lost at that node only.
#. The node's ACK reaches the root, which readmits it at the reported minimum
   because the ACK is behind it.
#. The root reports the next PSN. The source is fully acknowledged and its
   tail timer stops.

The node never learns that the last PSN exists and never completes it. The
same happens to a leaf under a dropped aggregator. With the PARTIAL flag
below but the readmission at the reported minimum kept, the model finds the
same deadlock, because the readmitted node clears the flag before it has
caught up.

Fix, as modelled and proved:

- An aggregator marks its ACK PARTIAL while any configured input is dropped
  or the last ACK of a child aggregator was PARTIAL. A change of the flag
  sends an ACK.
- A dropped input is counted again only once its ACK reaches the node's
  reported minimum. Until then it stays out of the minimum and keeps the
  flag set.
- The source's tail timer also runs while the root's last ACK is PARTIAL and
  no DATA can be sent.

Directed test. Reset the level-2 aggregator under traffic and hold it in
reset until the root drops it. Release it, let it rejoin, then drop the last
DATA segment of the burst at that node only. We expect that the root's
ACKs carry PARTIAL, the source keeps sending SYNC with a doubling interval
although it is fully acknowledged, the node sees the last PSN missing after
the first SYNC, NACKs it, gets a RELEASED CONFIRM and writes one LOST
completion record for it. Its ACK then reaches the reported minimum, the
root's ACK clears PARTIAL and the tail timer stops.

A second pipeline read in the write-back cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the read in the stage after issue and the write back three stages after
issue, one event every two cycles puts the second event's read in the first
event's write-back cycle. The pipeline model shows it in four cycles. A
segment of group 0 issues in cycle 0 and writes in cycle 3, and a frame of
group 1 issues in cycle 2 and reads in cycle 3.

As a fix, which the model proves, the issue stage presents the RAM read
itself, and no event issues in a cycle in which the write-back stage writes.
Two events still issue two cycles apart, and an issue three cycles after the
previous one slips by one cycle.

Directed test. Present control frames of two groups to the tracker in
consecutive cycles and with gaps of one, two and three cycles, with the
same-group case in between. We expect that the RAM checker never sees a
read and a write in one cycle, and every event's effect is in the tables
when compared with the reference model.

ACK exactly one window ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A first version of the message model ignored a child ACK at the reported
minimum plus the window and deadlocked. A leaf that misses only the PSN at
an aligned reported minimum *r* lets the source fill the window to
*r* + 511. When the repair arrives, the leaf's ACK jumps to *r* + 512. The
child ACK is now bounded by the node's own *h* + 1 instead, which is
*r* + 512 once the own tracker has seen *r* + 511, and the model passes
with it.

Directed test. Hold the cumulative ACK at an aligned PSN *r* by dropping *r*
at one leaf, let the source send up to *r* + 511, then deliver the repair.
We expect that the aggregator accepts the ACK *r* + 512 and the source's
cumulative ACK moves to *r* + 512.

A related case is legal and harmless. A child whose ACK runs ahead of the
node's own *h* + 1, because the own tracker lost the frame the child took,
or that reports while a restarted node has no base yet, is ignored. The
covers reach both cases, and the liveness property shows the group still
completes, because the child's later ACKs and the ACKs repeated on SYNC
resend the value once the node has caught up.

Rules removed one at a time
---------------------------

To show that the models see the faults the rules were written for, we ran
each model once by hand with one rule taken out. These runs are not part of
``make model``.

.. list-table::
   :header-rows: 1

   * - Rule taken out
     - What the model reports
   * - released PSN held by a repair fetch
     - a REPAIR reads a ring entry that software has refilled
   * - restart gate (a restarted node reports its own progress)
     - a PSN is released before a counted node holds it
   * - ACK repeated on SYNC
     - deadlock after a lost final ACK
   * - SYNC as the tail probe (a REPAIR of the highest PSN instead)
     - deadlock
   * - receive ring limit
     - a completion overwrites an unconsumed ring slot
   * - a REPAIR never sets the base in join mode
     - a PSN is released before a counted node holds it
   * - block-aligned source window
     - a PSN completes as LOST before its release
   * - PARTIAL in the tail timer condition
     - deadlock
   * - same-group stall until write back (stall until compute only)
     - an armed range loses its timer
   * - expiries last at issue
     - an expiry overtakes the repair that completes its block
   * - cancel of a range with nothing missing
     - lost update of a pending range

With the completion of PSNs beyond the window taken out, the message model
still passes, because SYNC and the PARTIAL flag bring such a node back. That
rule shortens recovery from one probe round trip per block to one frame, and
we keep it.
