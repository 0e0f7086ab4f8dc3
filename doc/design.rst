Saltarello-RDMA design notes
============================

Both builds are assembled from the same units on one clock. The frame engine,
the host DMA and the register block are shared and take a ``BUILD``
parameter. The source adds the slot scheduler and the repair engine. The
receiver-aggregator adds the receive tracker, the suppression timer wheel
and the aggregator. The ports and the protocol are in the interface
specification.

Source build
------------

::

              APB                                     AXI4 (host ring, release record)
               |                                        ^          |
          +----v-----+     jobs     +----------+  reads |          | data
          | sal_regs |------------->| sal_host |--------+          v
          +----------+   +--------->|   _dma   |---> transmit buffer (1,024 x 128)
               |         |          +----------+                   |
          +----v-----+   |  ACKs,   +----------+   CONFIRM, SYNC   |
          | sal_sched|---+  NACKs   |sal_repair|------+            |
          +----------+<-------------+----------+      |            |
               ^ repair pops             ^            v            v
               |                         |       +----------------------+
               +-------------------------+-------| sal_frame_tx (pacer) |--> MAC
                                          \      +----------------------+
                                           +---- sal_frame_rx <------------- MAC

The scheduler holds 16 resident contexts, one per group, in flops. Whenever
a transmit-buffer slot is free it picks an eligible context by smooth weighted
round robin on credits, with ties to the context with the fewest reads in
flight. A context with a repair pending goes first and is still charged. A
context whose jobs wait on host memory parks and gives up its slots, and a
context whose segment would have to wait for such jobs' slots is passed over,
so one slow group never blocks the others.

The host DMA reads each segment in 256-byte bursts with ARID equal to the
group, at most 16 in flight, into the 16 KiB transmit buffer. The reads are
shared so that every active group keeps one, and groups with reads in
flight leave four free for groups that turn active later. The buffer has sixteen 1 KiB
slots, and a segment takes as many as its length needs, any free ones. Reads
of one group return in order, reads of different groups interleave. A segment is offered to the frame transmitter only once all of
its data is in the buffer, because the MAC must see ``tvalid`` held for the
whole frame. A job whose group was disabled or stopped in the meantime holds
its slot until every read has returned and is then dropped.

The repair engine takes the root's ACKs and NACKs. It owns the cumulative
ACK, the repair-pending bitmaps (128 x 64 RAM), the repair holdoff table
(``sal_held``), the CONFIRM queue, the release logic and the tail timers.

Receiver-aggregator build
-------------------------

::

           MAC --> sal_frame_rx --> receive buffer (1,024 x 128) --> sal_host_dma --> AXI4
                      |     \  segments, CONFIRM, SYNC                  ^    |
                      |      +------------------> sal_tracker ----------+    | placement done
                      |  child ACK, NACK            |   ^   ^---------------+
                      v                             |   |
                  sal_aggr <--- own ACK, NACK ------+   +--- expiries --- sal_wheel
                      |
                      +--> sal_frame_tx --> MAC (ACK, NACK to the parent)

The frame receiver validates every frame at line rate with no back pressure
on the MAC. Payload goes into a receive-buffer block of one to four 1 KiB
slots as it arrives, and the segment is handed to the tracker only at
``tlast`` with good status. Control frames use their own queues and never
wait for payload room.

The tracker and the aggregator each run one read-modify-write pipeline on a
single-port RAM (issue, read, compute, write back). The RAM is read in the
issue cycle, and nothing issues while the write-back stage writes, so a read
never meets a write on the one port. An event issues at most every second
cycle. In the tracker an event of a group that already has one in flight
waits at issue, so there is no bypass to get wrong. The aggregator forwards
one lane instead, as its unit notes describe.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Build
     - Array
     - Words x bits
     - Wrapper
   * - both
     - transmit or receive buffer
     - 1,024 x 128
     - ``sal_ram_2p``
   * - source
     - repair-pending bitmap
     - 128 x 64
     - ``sal_ram_1p``, masked
   * - source
     - repair holdoff
     - 128 x 146
     - ``sal_ram_1p`` in ``sal_held``
   * - receiver
     - loss bitmap
     - 128 x 64
     - ``sal_ram_1p``, masked
   * - receiver
     - timer wheel
     - 256 x 128
     - ``sal_ram_1p``, masked
   * - receiver
     - child ACK table
     - 16 x 192
     - ``sal_ram_1p``, three 64 x 64 macros
   * - receiver
     - child addresses
     - 128 x 32
     - ``sal_ram_1p``, one 256 x 32 macro
   * - receiver
     - NACK filter
     - 128 x 146
     - ``sal_ram_1p`` in ``sal_held``

The wrappers map arrays over 4,096 bits to the IHP SG13G2 SRAM macros in
synthesis and keep smaller ones in flops. An instance can ask for macros at
any size with the ``MACRO`` parameter of ``sal_ram_1p``, which the
aggregator's two tables do to save 7,168 flops. Arrays of up to 256 words and
32 bits take the 256 x 32 macro, and all others 64-bit tiles of the shallowest
macro that holds them. Simulation uses the wrappers' own behavioral models.

Idle power
----------

Every flop is a ``sal_reg`` or ``sal_reg_nr`` with an explicit enable, and
every enable is qualified so that an idle block moves only the time base.
Timers of groups with nothing pending do not count, and the timer wheel
skips empty slots through its occupied vector without touching the RAM.

Ready paths between units
-------------------------

Every ready that leaves a unit is formed from the unit's own flops and, in
two cases, from valid inputs. No ready or error input of a unit reaches a
ready output of the unit in the same cycle, in either build. ``sal_fifo``
takes its input ready from its count alone, so a full FIFO refuses a push
in the cycle it pops and takes it in the next one. ``sal_skid`` registers
its ready. A FIFO that must never refuse a push is kept from filling by
counts of its own unit.

We changed ``sal_fifo`` itself rather than adding a variant. Every instance
at a unit boundary either never fills or, like the release queue, loses one
cycle only when it is full. No instance has a depth of one, which would
halve its throughput.

.. list-table:: FIFO and skid instances on a ready path between units
   :header-rows: 1
   :widths: 16 24 8 52

   * - Unit
     - Instance
     - Depth
     - Ready path and why it is safe
   * - frame engine
     - ``u_frame_rx.u_up_queue``
     - 8
     - Popped by the repair engine's or aggregator's control ready. The MAC
       has no back pressure, so a frame meeting a full queue is dropped by
       the queue's count (DROP_NO_BUFFER).
   * - frame engine
     - ``u_frame_rx.u_down_queue``
     - 8
     - Popped by the tracker's control ready, dropped by count as above.
   * - frame engine
     - ``u_frame_rx.u_seg_queue``
     - 16
     - Popped by the tracker's segment ready. One entry per receive-buffer
       slot, so a committed segment always finds room.
   * - frame engine
     - ``u_frame_tx.u_out_fifo``
     - 4
     - Popped by ``tready``. A beat starts only with room for it and the
       beat in flight, counted from the FIFO's count.
   * - host DMA
     - ``u_read.u_ready_queue``
     - 16
     - Popped by the frame transmitter's segment ready. One entry per
       job, so it never refuses.
   * - host DMA
     - ``u_release.u_aw_skid``, ``u_release.u_w_skid``
     - skid
     - Their registered readies form the release ready towards the repair
       engine.
   * - host DMA
     - ``u_release.u_track``
     - 4
     - Holds a record until its write response. Its ready goes to the
       repair engine, and a record offered at full waits one cycle after the
       response that frees an entry.
   * - host DMA
     - ``u_place.u_track``, ``u_place.u_wdata.u_desc``
     - 16, 4
     - Gate the placement's AXI issue. The ready towards the tracker comes
       from the entry count alone.
   * - tracker
     - ``u_nack_fifo``
     - 2
     - Popped by the aggregator's NACK ready. Room is reserved at issue from
       the count and the events in the pipeline. A stale head is popped
       without being offered, which needs no ready.
   * - tracker
     - ``u_place.u_place_fifo``
     - 4
     - Feeds an output register that the host DMA's placement ready empties.
       Room is reserved at issue.
   * - aggregator
     - ``u_nack_queue``
     - 4
     - Feeds the upstream output register that the frame transmitter's
       control ready empties. Room is reserved with the filter's tags before a
       request enters the filter.

The other instances sit inside one unit: the DMA's issue order queue, AR,
AW and W queues towards AXI, the tracker's done, work and LOST queues and
the aggregator's filter tags.

.. list-table:: Readies between units that depend on another unit in the same cycle
   :header-rows: 1
   :widths: 26 26 48

   * - Ready
     - Depends on
     - Reason
   * - frame transmitter's segment ready to the host DMA (source)
     - control request valid of the repair engine
     - A control frame takes the next frame boundary ahead of a segment.
   * - tracker's expiry ready to the timer wheel
     - segment and control valids of the frame receiver, expiry valid of
       the wheel
     - The oldest of the three queues issues first.

Both are valid inputs, which the partner raises from its own flops. No ready
depends on another unit's ready or error in the same cycle.

Unit notes
----------

Frame engine:

- The transmitter latches a frame's configuration when it accepts the
  request. It accepts the next request once the current frame has at most
  four beats left, so a control request raised during a long segment still
  takes the next frame boundary.
- A frame whose group is closed or stopped by an AXI error between its pick
  and its first beat is dropped, and a segment's slot goes back to the host
  DMA. The generator does not start it in the cycle the group closes, so no
  frame of a disabled group starts after the register write. The stop is a
  one-cycle pulse, so the transmitter also cancels a pick made in the pulse
  cycle, and every source of requests (the host DMA's segment queue, the
  repair engine's output register and the aggregator's) withdraws a request
  of the group by the next cycle. The receiver's transmitter gets the close
  pulse as its stop.
- The generator starts a frame while the previous one may still wait on the
  MAC, to keep line rate. Each beat carries a frame parity bit, and the
  frame in the generator counts as shown once a beat with its parity is
  offered. A stop before that withdraws it: the generator gives its slot
  back and starts nothing new until the output is empty, and the output pops
  the beats of that parity without ``tvalid``. The output holds four beats
  and every frame has at least four, so a withdrawn frame has only header
  beats out, has not read the buffer and has not freed its slot.
- Back-to-back frames without payload leave every 7 cycles, because the next
  header is built after the current one is sent. Frames with three or more
  payload beats follow with no gap.
- Flags and bitmap are cleaned per opcode on transmit. A received frame's
  byte count is the sum of its ``tkeep`` bits.
- The receive buffer holds sixteen 1 KiB slots and shares ``sal_slot_alloc``
  with the transmit buffer. A block is one to four slots, the lowest free
  ones, listed in the entry of its first slot. The frame receiver registers
  a DATA or REPAIR frame's slot count from the IP total length in its second
  beat. It takes the block at the fourth beat if the registered room flag
  for that count is set, and otherwise drops the frame (DROP_NO_BUFFER).
  The unit writes at the block's entry and payload beat, and the buffer
  port maps that through the entry's list (``sal_slot_map``). No beat past
  the block is written, so a frame whose length field is too short writes
  only its own slots before the length check drops it. The segment carries
  the entry. A free from the tracker, from placement or from the receiver's
  own drop returns every slot of the list. Each free is registered before it
  reaches the slot map, so a freed block can be taken three cycles later.
- The allocator registers its four lowest free slots and its room flags
  from the slots in use, so a take only selects flops. The flags therefore
  follow the slots in use a cycle late and read clear in the cycle after a
  take. Short segments that arrive while a full segment's placement holds
  its slots still fill all sixteen slots one by one, so lists do not change
  the budget for runs of short segments.
- After reset the receiver starts on a frame only after an idle cycle or a
  ``tlast``, so the tail of a frame cut by reset is never counted.
- The source's ACKs and NACKs wait in a stale-marking queue as the
  receiver's do. The source has no tracker epoch, so the group's disabled
  state takes the place of the epoch's low bit. A frame that passed its
  check with the group enabled is marked in the first cycle the enable bit
  reads clear, in the header check or in the queue, and the mark stays
  however often the group is enabled again. The queue's mark lands a cycle
  late, so the head also shows the enable bit of its own cycle. The repair
  engine takes a marked event with no effect, and the frame has counted
  only in its receive counter. GROUP_DISABLE_DONE therefore need not wait
  for the queue to drain.

Register block:

- Most of the block's flops are the group registers. The specification
  gives each group 277 writable bits: the configuration that the units read
  (addresses, ring and record bases, sizes, level and child index, 217
  bits), START_PSN and DOORBELL (24 bits each), CHILD_MASK (8 bits) and
  SHARE (4 bits). The global registers add 225 bits, and the APB slave
  keeps its decode and read value in flops.
- Each build holds only the fields that its units read, which is 189 bits
  per group and 180 global bits in the source, and 260 per group and 194
  global in the receiver. A field of the other build has no flops, reads 0
  and ignores writes, as an absent counter does. ``global_bits`` and
  ``group_bits`` give the bits a build keeps from ``BUILD``, and every run
  of kept bits in a register becomes one ``sal_reg`` of its own width. An
  interrupt cause that the build never raises loses its cause and status
  flops with its enable bit.
- We keep the group registers in flops rather than in a RAM. The units read
  the configuration of every group at once, so a RAM would need a read
  arbiter and would change when a write takes effect. The child addresses,
  4,096 bits, sit with the aggregator's tables.
- The block builds only the statistics counters that its build moves. The
  tops pass ``SOURCE_STATS`` or ``RECEIVER_STATS`` from the package to the
  ``STATS_PRESENT`` parameter. An absent counter has no flops and no enable,
  reads 0 and ignores its event input. The source keeps 30 counters and the
  receiver 37.
- Each statistics pulse is registered beside its counter, and each counter
  is split into two 16-bit halves with a flag flop that marks a full lower
  half. A count therefore lands a cycle later than the pulse alone would
  put it, and no path runs from a unit through a 32-bit increment.
- The group registers are clocked every cycle and hold with their enables.
  The idle target is met that way, so we use no clock gate.
- The open and close pulses of a GROUP_ENABLE write leave from flops. The
  edges are formed in the setup phase, while PWDATA is stable, and the
  pulse flops load a cycle ahead of ``pready``, so a pulse is high in the
  cycle the write completes and no APB input reaches the units that it
  resets. This relies on the master completing every access that it sets
  up, as APB requires, which ``sal_regs_checker`` asserts.

.. list-table:: Statistics counters left out of each build
   :header-rows: 1
   :widths: 12 44 44

   * - Build
     - Counters
     - Why no unit moves them
   * - source
     - TX_NACK, TX_ACK, RX_DATA, RX_REPAIR, RX_CONFIRM, RX_SYNC, and 28 to 38
       (DUPLICATE to ACK_IGNORED)
     - The source sends no NACK or ACK, its frame receiver takes only NACKs
       and ACKs, and it has no tracker or aggregator.
   * - receiver
     - TX_DATA, TX_REPAIR, TX_CONFIRM, TX_SYNC, 39 to 41 (REPAIR_HELD to
       BEYOND_NEXT_ERROR) and 43 to 45 (ACK_ERROR to TAIL_PROBE)
     - The receiver sends only NACKs and ACKs and has no repair engine.

.. list-table:: Register fields left out of each build
   :header-rows: 1
   :widths: 12 44 44

   * - Build
     - Fields
     - Why no unit reads them
   * - source
     - PARENT_IP, PARENT_MAC_LO, PARENT_MAC_HI, CHILD_MASK of TREE (88 bits
       per group), SUPP_INTERVAL, RETRY_DELAY, ACK_QUIET, MISSED_LIMIT,
       GROUP_JOIN and CHILD_DROP of IRQ_ENABLE (45 bits)
     - The source sends nothing to a parent, has no children to count and
       no tracker or aggregator to time.
   * - receiver
     - SEG_LEN and SHARE of TREE (17 bits per group), TAIL_INTERVAL,
       PACE_RATE and PARK_LIMIT (31 bits)
     - The receiver fetches no segments, so it has no scheduler, pacer or
       tail probe.

Repair engine:

- The tail probe is a SYNC, not a REPAIR of the highest PSN. Every node
  discards a probe REPAIR as a duplicate without answering, so a lost final
  ACK was never repeated, and a root that rejoined after more than the
  window time had no DATA to take a base from while the window was closed.
  A SYNC shows a trailing gap to every receiver and costs 88 bytes instead
  of a full segment. For the same reason the tail timer also runs while the
  window is closed.
- The tail timer keeps running while the root's ACK carries PARTIAL. The
  message model found a node that was dropped, rejoined, lost the last DATA
  and was readmitted at the reported minimum. The source was then fully
  acknowledged and stopped its timer, and the node never finished.
- The released PSN waits for repairs in flight, so a ring slot is never
  refilled while a REPAIR of its old PSN is still being fetched.
- Stage 1 keeps a stale mark beside its event. It is loaded from the frame
  receiver's mark and set at an open or close of the group, or in any cycle
  the group reads disabled, while the event waits. A NACK can wait there
  for CONFIRM room as long as the MAC is stalled, and a group disabled and
  enabled again meanwhile would otherwise take it in its new run. A marked
  event issues dead and does not wait for CONFIRM
  room, because it pushes nothing.
- Each group keeps a spacing count, loaded with ACK_INTERVAL + 1 µs when
  the frame transmitter takes a LAST DATA or a SYNC is queued. The
  transmitter sets LAST only while the count is zero, and it reads the flag
  in the cycle it picks the segment, so the decision is made at send time
  rather than when the fetch was scheduled. The extra microsecond covers a
  tick that falls right after the load.
- The tail count restarts both when the scheduler hands out a DATA job and
  when the transmitter takes the DATA, so it measures from the DATA on the
  wire. A count that runs out inside the spacing waits at one rather than
  firing, unless the last DATA carried LAST.
- The interval scale is four bits. It stops at 3 while PSNs are
  unacknowledged and at 8 while only PARTIAL keeps the timer running, and it
  is cleared by DATA or when c equals n with PARTIAL clear.
- The release choice registers the group's released PSN and cumulative ACK
  with the group, so stage 1 subtracts from flops. The released PSN cannot
  move while the group is chosen or in the pipe. The cumulative ACK only
  moves forward and the holds are sampled a cycle after it, so the older copy
  never lets the released PSN pass a hold. Open and close pulses do not
  steer the choice. A group chosen in its reset cycle is
  dropped before stage 1.
- The round-robin choices of the release unit mask the groups below the
  pointer and take the lowest group left, or the lowest of all when none is
  left. No rotate or add of the pointer then sits ahead of the select of the
  group's released PSN and cumulative ACK.
- Release offsets are split at bit 11, with the upper part classed from a
  short subtract and the lower borrow. The minimum of the seven terms
  compares every pair at once and selects the lowest, because a tree of
  compares is three compares deep and misses the clock. The released PSN
  travels down the pipe with its upper part incremented in stage 2, so the
  advance in stage 3 is an 11-bit add and a select.
- The ACK check in stage 2 works on ten-bit distances from the cumulative
  ACK. The window keeps the next PSN within 512 of it, so only the upper bits'
  match, or match plus one after a borrow, is needed. The blocks an ACK
  passes are counted in four bits for the same reason.
- The CONFIRM queue builds its next state for both head decisions and for a
  push or none, and the late head and push decisions only select one. A
  push never comes from a group in its open or close cycle. A push in the
  cycle of its group's AXI error stop, or while the group is closed or
  stopped, is dropped. Each group has a blocked flag, set at a close or
  error stop and cleared at an open, that masks its SYNC requests and
  pushes. The push item is chosen by stage 3 alone, because stages 3 and 4
  never hold events together.
- Queued CONFIRMs of a group are marked dead at its open, close or error
  stop, one flag per entry, so a later open cannot revive them. The output
  register is withdrawn at such an event unless the transmitter takes it in
  that cycle, and the transmitter then cancels the frame itself. A SYNC
  chosen in an event cycle of its group is not loaded, because it would
  carry the next PSN of the old run.
- The release record register is withdrawn at an open or close of its group
  unless the DMA takes it in that cycle, and a disabled group raises no
  record request, because its released PSN can still advance as the fetches
  of its old run drain.
- A SYNC yields to a CONFIRM at the head only if the head was alive at the
  start of the cycle. A head dropped by an open or close in that cycle can
  therefore put the SYNC behind the next CONFIRM, which keeps the late pulse
  away from the SYNC choice and the tail spacing.
- The SYNC round robin keeps a mask of the groups up to the last one served
  and takes the lowest request above it, or the lowest of all when none is
  left. The grant stays one-hot, and each group's spacing count loads on its
  own bit of it, so no encode and decode of the group sits ahead of the load.
- A pop's lowest pending bit is found in stage 3 as an index, by a tree of
  pairs six selects deep. Stage 3 registers the word split at the search
  start, and stage 4 builds the clear mask from the index and the bits below
  the start and decides whether the block is empty. The RAM's read data
  arrives about 5 ns after the clock edge at the slow corner, and a one-hot
  word from a prefix OR behind it missed 96 MHz in the netlist as written.
- The stage 2 classification of ACKs and NACKs sits in
  ``sal_repair_classify``, and the pop's block choice and lowest-bit search
  in ``sal_repair_search``. Both are combinational, and the pipeline
  registers stay in ``sal_repair``.
- An open or close clears the group's entries in the holdoff table, because
  the reopened group starts a new PSN space. Otherwise a NACK within two
  holdoff times of the close would be confirmed but not repaired.
- An ACK of a group does not issue while a pop of the group is in stage 3 or
  4, so a popped PSN is never behind the cumulative ACK in the cycle of its
  answer. The pop's term of the release minimum therefore never holds the
  released PSN below the cumulative ACK by itself, and the cover point for
  that case is waived.

Slot scheduler:

- The snapshot takes every credit with its weight already added. Only
  credited contexts write it back, and an ineligible key loses on its top
  bit, so eligibility steers no credit bit. The credited total is summed from
  the snapshot's weights in the first tournament cycle, since it is first
  used at the decision.
- A context with work but no room in the transmit buffer is still credited
  its weight at each pick, and the winner pays for it, while its credit is
  below twice the total of the last pick. It wins once it fits and makes up
  about two slots at most. Frozen credits lost it about 21 slots in 600
  picks when it missed room three picks in eight, and unbounded credits let
  a long wait on host memory buy a run of up to 50 slots.
- The winner's room is checked again at the decision, and a pick whose
  winner lost room is thrown away uncharged.
- A close or read error of the offered job's group ends the offer at the
  edge that steps the epoch, with no handshake. A repair pop out at that
  time is dropped by a flag. The scheduler keeps no epoch of a job across a
  wait, so the 4-bit epoch can wrap without reviving a job.
- Each four-way maximum of the tournament compares all six pairs at once and
  selects with a one-hot mask. The result is the same as a two-level
  tournament, the highest key with the lowest group among equal keys.
- The window test compares the high part of the block numbers with the
  cumulative ACK's or its increment. The next PSN is incremented in two
  12-bit halves, with the carry of the low half kept in a flop, and the test
  for LAST (next PSN + 1 equals the producer PSN) checks each bit against
  its neighbour, so no carry runs the width of the PSN.

Pacer:

- The rate terms (the refill, the cap level less a refill and the refill
  less a frame's fixed bytes) are registered when PACE_RATE changes and
  follow it one cycle late.
- A frame is charged in the cycle after it starts. The start comes late from
  the frame transmitter, and the next frame can start no earlier than seven
  cycles later, so the charge always lands first.

Host DMA:

- The placement unit marks every job of a group that is opened or closed
  as stale, as well as jobs taken while the group is closed and the one job
  the tracker still offers when the group is opened again. The tracker drops
  the jobs it still queues from the cycle after the disable, so only the job
  in its output register can be offered later, and the marks cover that
  job however soon the group is opened again. A stale job issues
  none of its remaining payload bursts and never writes its record. If some
  bursts were already out, a free descriptor queued behind them returns the
  buffer slot once they are read. The job leaves a marker in the response
  queue, so it retires in order behind its writes with a completion of its
  old epoch, which the tracker ignores.
- The placement unit takes a B response at most every second cycle, so a
  marker at the head of the response queue is always settled before the
  next response is matched. One response per 16-beat burst leaves ample
  margin.
- Every write answered in error counts AXI_ERROR once, two cycles after its
  response. A write answered in error for a job that is not stale stops the
  group one cycle after its response is taken. Every entry of the group
  turns stale as on a close, and jobs taken until the group is opened again
  are stale too. The failed job writes no record. It retires through its
  marker with the error flag in its completion, which the tracker takes as
  a stop if the stop pulse has not been handled yet. A write error of a
  stale job stops nothing, so a drained write of a closed group never stops
  the reopened one.
- The stale flags land one cycle after the response, so no AW is queued in
  the cycle after any error response. This hold has no group compare, and
  the stale marking does not check for a close in the same cycle, because
  both checks put placement paths past 96 MHz in the netlist as written.
- The W beats of a burst are queued in the cycle its AW enters the output
  register, so W never leads AW.
- A segment whose group was closed while it waited for the frame
  transmitter is withdrawn and its slot freed, so ``valid`` towards the frame
  transmitter can fall without a handshake.
- A read error counts AXI_ERROR at the first failed beat of each burst. The
  first failed beat of a job whose epoch is still current also stops the
  group. It is reported from the beat stage, so the stop does not wait for
  the job's other bursts. A drained read of a closed group never stops the
  reopened group.
- The failing job issues no further bursts but keeps its slot and tags until
  the bursts already out have returned, as a canceled job does. The slot is
  then freed without a segment.
- The scheduler steps the epoch at the edge after the report. In the report
  cycle a failed beat of another job of the same group is recognised by its
  group and not reported again, and a segment of the group at the head of
  the queue is dropped as stale.
- A failed release write is reported from a register that waits while the
  read side's registered error pulse is high, so the two error sources never
  pulse together. A second failed response waits in the response stage, with
  BREADY low, while the first one waits. The read side's pulse is a flop, so
  no returning beat reaches the release queue's ready, and through it the
  repair engine, in the cycle it arrives.
- Each read slot compares its job's epoch with the scheduler's, and issue,
  retirement, the segment queue and the error report only select that flag.
  The flag holds from the first cycle the epochs differ until the slot is
  taken again, because the 4-bit epoch wraps and a job that waited through
  sixteen closes would match again. Each tag keeps in
  a flop whether its sequence number is the next one its group expects. The
  flag is loaded at allocation, counting a burst of the group that ends in
  that cycle, and again whenever a burst of the group ends. The path from a
  returning beat to the error report then holds only the group compare.
  With the compare left combinational, that path missed 96 MHz by 0.34 ns
  in the netlist as written.
- The read count per group runs up to two bursts ahead of the AR handshake.
- A group that holds no read tag takes any free one. A group that holds tags
  takes another only below its cap, ceil(12 / n) for n groups with reads to
  issue, and while more tags are free than four plus the groups holding none
  that have reads to issue or are active with room for a segment. The four
  are kept for groups that turn active later, since reads waiting on slow
  host memory hold their tags for any time. An active group without room
  cannot take a job until a frame leaves, so it holds back no tag. With
  4 KiB segments the transmit buffer holds only three jobs, and eight or
  sixteen active groups would otherwise keep most tags unused.
- A group that is fast may also take the last four tags. It becomes fast
  when a read of its own returns within the budget while another read is
  slow, and stops when it holds a slow read or no read is slow. A group
  that has had no read back since the slowdown is not fast, because groups
  whose memory slowed together have young reads for up to 770 cycles and
  would take the last four before a late group arrives.
- Both tests of the rule are registered from bounds on the next cycle:
  every group with reads to issue or a job taken, this cycle's ready groups,
  every group's reads and the free tags after this cycle's issue, and no
  return. A return adds a waiting group only by freeing a tag. A group can
  turn ready unseen, so holders take nothing in a cycle in which any group
  turns ready. A take by a holder then never leaves fewer free tags than the
  rule asks, which the checker asserts.
- Reads issue by slot age, not from a queue. Each slot keeps a mask of the
  slots taken before it, written when its job is taken. The oldest slot that
  is canceled or has tag room issues, so a slot waiting for room does not
  hold back younger slots of other groups. Within a group, bursts still
  issue in job order.
- The choice over the 16 jobs is registered, and the issue cycle checks the
  chosen job again against the state of its own cycle. A job whose last
  burst issues in the choice cycle is chosen once more and then idles a
  cycle. With the choice in the issue cycle, that path missed 96 MHz by
  0.62 ns in the netlist as written.
- The transmit buffer holds sixteen 1 KiB slots. A job takes one slot per
  started KiB of payload (one for a zero-length job), the lowest free ones,
  listed in the entry of its first slot. The job table has one entry per
  slot, and a job sits in its block's entry. The DMA writes at the entry and
  the beat within the block, and the buffer port maps that through the
  entry's list. A free returns every slot of the list.
- Each group's slot count is registered from its SEG_LEN. The ready to the
  scheduler is the registered room flag for the offered job's count, or for
  one slot while no job is offered.
- The room bit of each group for the scheduler is set while the group's
  slot count fits in the slots that are free or held by jobs whose reads
  have all returned. It is registered with the take of the cycle
  subtracted. A job therefore waits for room only behind frames on their
  way to the MAC, never behind a host read.
- A group with a job still waiting on host data must also leave the block
  of every active group that has none, which the room bit adds from the
  scheduler's active groups and the job table, and one full block beyond
  them for groups that turn active later. A group with no job waiting
  leaves that block as well, because its new job may end up waiting on
  slow host memory too. Without it, six groups streaming from fast memory
  held all sixteen slots with one job each when their reads slowed down.
- The tag unit ages every read in ticks of 256 cycles, which run only
  while a group is active or a read is in flight, and sets a flag once a
  read has seen three ticks, 513 to 770 cycles after its AR. After two
  ticks a read at the 2 µs budget could still be waiting behind the beats
  of fifteen others, and a flag raised in fast operation would let new jobs
  take the last block.
- While the flag is set, a group with no job waiting may take the last
  block if it is not slow (no slow read held, and its last read back was
  not slow) and either is fast or has not been active ever since a slow
  read's AR. Each tag keeps the groups that were active at its AR and
  clears a group's bit when it turns inactive. A group that was active
  through the slowdown may share its peers' slow memory, and such groups
  would take the last block as soon as the flag rose. A group that went
  idle and turned active again is taken to be fast, whatever it sent
  before the slowdown.
- A group whose credit is at its cap while it has no room and no job
  waiting claims the transmit buffer (the scheduler reports such groups as
  owed). Every other group must then leave open the claimant's block and
  the reserve the claimant must leave. Otherwise groups of one-slot
  segments take the open slots one at a time as their frames leave, and a
  group of 4 KiB segments beside them is never served. While a read is slow
  only a group that may take the last block claims, and a claim lapses
  after 2,047 cycles, because jobs waiting on slow memory can hold the
  slots a claimant needs for as long as they wait, and every other group
  would wait with it.
- The room bits read only registered state. Each group's reserve or claim
  need is registered from the claim and the block flags, so a claim or a
  change of those flags reaches the room bits a cycle later. Selected in
  the room test itself, the claimant's size made the source miss 96 MHz by
  1.29 ns in the netlist as written.
- The setup cuts a job's length to its slots. A SEG_LEN write taken up to
  two cycles after the job therefore never lets that job write past its
  slots.
- Every free is registered before it reaches the slot table and the
  allocation. A disable write reaches the frame transmitter's free within
  its cycle, and the retirement choice spans sixteen jobs, so either would
  otherwise run on into the room flags. A block, and a REPAIR's fetch
  hold, clear one cycle after the free.
- Retirement keeps job order within a group. A complete slot waits while an
  older slot of its group that is not stale is still fetching. Slots of
  other groups pass it, and so do slots of an old epoch, which are freed
  without a segment.
- The release writer counts, per group in three bits, the records from
  acceptance until their entry leaves the response queue, one cycle after
  the B handshake. The scheduler holds GROUP_DISABLE_DONE clear while the
  count is not zero.
- The source read path is split in three modules. ``sal_dma_read_alloc``
  holds the group sizes, the head's ready and the room bits. The slot map,
  the entry lists and the room flags are in ``sal_slot_alloc``, which also
  serves the receive buffer. ``sal_dma_read_tags`` holds the tag table, the beat stage, the
  buffer write and the read counts of each group. ``sal_dma_read`` keeps the
  job table and its setup, the job ages, the error report, retirement and
  the segment queue.
- The read and placement units take the group's bases and the masked ring
  index with the job, so the configuration select and the adds fall in
  different cycles. The setup cycle adds each 12-bit half of the index to
  the base with its own carry, and a slot or entry keeps both half sums
  beside the upper bits of the base. Every slot or entry resolves the
  carries from its own flops, ahead of the select that feeds AR or AW. A
  24-bit carry chain followed by the increment above it did not fit the
  setup cycle in the netlist as written, because synthesis builds adders as
  ripple chains wherever the layout estimate shows time to spare.

Receive tracker and timer wheel:

- The tracker's pipeline runs issue, fetch, classify, decide and write back.
  The RAM word read at issue arrives in the fetch stage, where the group's
  base, highest PSN, mode, epoch, block summary, range states, sweep job,
  ring limit and open values are copied beside the event. No other event of
  the group is in flight, so the copy holds until the event writes back, and
  the classify and decide stages read no state indexed by group. The classify
  stage also forms everything that does not wait for the decision: where the
  base lands once the base block is complete, the missing bits and the gap
  an accepted segment or a SYNC would open, and the block numbers the
  decision may need. The decide stage then mostly selects. Events of
  different groups can issue in consecutive cycles. An issue that meets the
  write back slips by one cycle, so the pipeline keeps one read-modify-write
  every two cycles at the least.
- The state RAM holds two bitmaps per block, received and complete. A 7-bit
  count of complete PSNs per block in flops finds the next incomplete block,
  so a base advance never needs a second RAM read.
- LOST PSNs count as complete as soon as they are marked. Only one
  out-of-window sweep runs at a time. A segment or SYNC that needs a sweep
  sets its bound, floor64(p) - 448 or the ring limit if that comes first,
  and waits at the head of its queue. The sweep issues one event per block
  at the pipeline's rate, and the waiting head is then classified again.
  A segment issued again carries a flag, so it counts OUT_OF_WINDOW once.
- The sweep treats the whole base block below its bound as complete,
  including received PSNs whose placement is still in flight, so the base
  reaches the bound in one pass and a bound inside a block never needs a
  second event. The done response of such a PSN then falls before the base
  and is ignored.
- The ring limit (consumer PSN plus ring entries) of every group is
  registered when the consumer PSN or RING_LOG2 changes, and the pipeline's
  fetch stage reads the register. The change is found against a registered
  copy of the consumer PSN, and each bit of the sum flips by its own AND
  tree, so no carry chain feeds the register or its enable. The own ACK is
  formed from registered copies of the base, of the limit less a window and
  of whether the base is held at the limit, all taken in the same cycle, so
  the path into the own ACK output holds no adder. The ACK follows a base move one cycle later,
  and a DOORBELL write reaches the pipeline one cycle and the own ACK two
  cycles after the register file shows it. A group that has just become
  active sends no ACK until the copies hold its new base.
- Offsets from the ring limit are split at bit 12. The upper half is formed
  for both borrows of the lower half and checked before the borrow picks
  one, because a 24-bit carry chain alone takes most of a cycle in the slow
  corner. The other PSN differences of the classify stage and of the write
  back are split the same way, and the fetch stage forms the window end and
  the limit's offset from floor64(base) and the SYNC's PSN - 1, so no stage
  holds two carry chains in series. The split difference and sum
  (``psn_diff`` and ``psn_sum``) and the order test ``psn_earlier`` are
  written once, in ``sal_pkg``, for the tracker and the aggregator alike.
  The order test takes the borrow into the top bit of the difference from a
  compare tree of the lower 23 bits and the inequality from the operands, so
  it holds no carry chain at all.
- At write back the highest PSN is raised to base - 1 when a base move leaves
  it further behind. That test selects the highest-PSN flops of all 16
  groups, so it is built from the order test and two equality tests (base is
  *h* + 1, base is *h* + 2^23) rather than from a difference.
- The classify stage decodes a sweep's cut of the base block (whether the
  sweep target lies in the base block, and the mask of PSNs before it).
  Whether the new base is still before the sweep target is found in the
  decide stage from the base block's open bits below the target's offset,
  beside the count of leading complete PSNs rather than after it. That count
  is formed by a tree of halves, and the upper end of a block's window bits
  by a compare of block numbers, so neither runs a chain through the block.
  The decide stage also picks the SYNC bound (the PSN, the ring limit less
  one or the window end) from the classify stage's results, which keeps the
  ring limit check off a 24-bit select in the classify stage.
- The landing search of the classify stage takes its own copy of the base's
  block slot from the fetch stage. The base register drives the whole
  stage, and the copy keeps the search off that fan-out.
- PSNs at or beyond the ring limit are refused, so a node that was dropped
  from the minimum never overwrites slots that software has not consumed.
- Each group has an epoch, which the pipeline reads, and a run count, which
  the tracker exports. The run count steps in the cycle after the enable bit
  falls and at every stop. The epoch steps with a stop and takes the run
  count when the tracker handles a close, which can be many cycles later
  while the group is busy. Closes that wait together are handled once, so
  the epoch can then move by more than one.
- The frame receiver reads the group's run count at the header check, in
  the same cycle as the enable bit, and the segment carries it through the
  segment queue. The decide stage frees a segment whose count is not the
  group's epoch, as it ignores a placement done of an old epoch. A segment
  checked before the enable bit fell is therefore old however long it
  waited behind a full placement queue, and however soon the group is
  enabled again. A segment checked after the group is enabled again, before
  the tracker has handled the close, carries the new count and is taken in
  the new run.
- Every place that holds a frame or job with a group's epoch keeps a stale
  mark: the header check, the LOST register, and the segment, control,
  placement, LOST, done and NACK queues (``sal_fifo_stale``, one mark per
  entry). The mark sets when the low bit of the group's run count differs
  from the item's in any cycle the item is held, and a marked item counts
  as old. The run count steps by one, so the mark catches every step, and
  sixteen closes while an item waits never make it current again. Items
  formed in the pipeline take the epoch, which lags the run count while a
  close waits, so work decided between the disable and the close is stale
  from the start. The host DMA marks the done event of an entry that was
  closed, opened or stopped.
- A frame keeps the mark it had when it issued. A frame issued in the
  cycle of the disable is handled as before the disable, although its
  queue marks it while it is in the pipeline. From the next cycle the
  group's close issues ahead of every frame of the group.
- An own NACK carries the group's epoch at its push. A NACK that is stale
  leaves the queue at the head without being offered, and one that is
  already offered is withdrawn in the cycle after the disable, so a NACK
  held back by the aggregator across a close never leaves for a later
  run. The aggregator reads a tracker NACK only in the cycle it takes it,
  so the withdrawal is safe, and the checkers allow it only in the cycle
  the run count moves.
- No own ACK leaves while the run count leads the epoch, so no value of the
  old run reaches the aggregator after the group is enabled again.
- A segment beyond the window completes the released PSNs as LOST and
  restarts reception there, so a receiver that missed more than a window
  recovers without software.
- Segments and control frames are taken in the order the frame receiver
  queued them. Each control event carries the count of frames queued for
  the tracker before it (DATA, REPAIR, CONFIRM and SYNC), the tracker counts
  every frame it takes from either queue, and the control head goes first
  exactly when its stamp equals that count. One order then holds across
  groups, and a head that waits for a sweep holds everything behind it. Expiries keep their
  place by age against the frame heads, and ties go to the segment, so a
  repair is seen before an expiry that arrives with it.
- A placement or LOST record counts against the eight the tracker may have
  outstanding from the cycle it leaves the output register until its done
  event leaves the done queue, so the done queue never fills and the host
  DMA's done output needs no ready. The checker asserts that no push is
  refused. LOST records of a sweep are therefore paced by the done events
  that the pipeline takes, about one every five cycles.
- Control events carry the group's epoch from the header check, as segments
  do. A CONFIRM or SYNC of an older epoch is taken with no effect.
- The count of frames taken goes to the aggregator one cycle after the
  take, so it never moves before the aggregator's registered *h* + 1 covers
  the frame. After a group opens or joins, the count holds until the
  group's first own ACK has left, and that ACK goes ahead of the others, so
  an ACK released by the count always meets the group's base.
- The delay draw is a 16-bit Galois LFSR (taps 0xB400) mixed with the node IP,
  so nodes do not draw in lockstep. Draws and the retry delay are capped at
  254 µs. SUPP_INTERVAL times the group's level is registered when a work
  item is loaded, and the LFSR value mixed with the node IP is registered
  after each step. The draw then takes two cycles. The first forms the four
  products of a half of the value (8 bits) and a half of the scale (6 bits),
  and the second adds them and applies the cap. Products of halves keep the
  first cycle's carry chain short.
- A re-arm first cancels the old wheel bit, so the wheel holds at most one bit
  per range. The pointer follows the ticks and waits only for the read of
  the previous slot. Each read is merged into a word of due ranges, filtered
  by a per-range copy of the last arm's slot, so a bit left in a slot by an
  earlier arm never fires the range early. The drain finds its next due
  range in two levels, the first block row with a due range and the first
  group in each row, clears it with the one-hot mask and puts it in an
  output register with its slot. An arm or a cancel clears its range from
  the due word and from the output. The tracker's issue stage therefore
  sees the expiry from flops, and a range that comes due while the tracker
  takes no expiry fires once, late, when it takes them again.
- An empty wheel drops its ticks and keeps its pointer still, so an idle
  receiver moves only the time base. Every arm is taken relative to the
  pointer, so no delay changes, and a tick that meets the first arm still
  counts.

Aggregator:

- Alive, reported, waiting, PARTIAL, heard and missed-interval state of the
  children sits in flops per group. The child ACK table holds the eight ACK
  values of a group in one row, so a child ACK is one read and one write.
  The child addresses sit in their own macro, read as a frame enters and
  written by software in the cycles no frame takes, with ``pready`` held
  low meanwhile. The address table, its reset sweep and the two frame stages
  of the address check are a module of their own (``sal_aggr_address``)
  inside ``sal_aggr_table``, which keeps the child table pipeline and the
  liveness state.
- The child table pipeline has the stages issue (RAM read), R, C, B, M1 and
  M2. The macro's read data goes straight into the stage R register,
  because the macro's clock-to-output time at the slow corner is about half
  the period. Stage C updates the group's flops, and stage B writes only the
  event's own lane of the row, with the bit mask, three cycles after the
  read. Nothing issues in a write-back cycle, so steady issue every second
  cycle leaves the odd cycles to the writes. A child frame enters the
  address stage in the cycle the frame ahead of it leaves for the table, so
  frames can also follow every second cycle.
- Events of one group may issue every second cycle. The second then reads
  its row one cycle before the first writes its lane, so stage R compares
  the write-back register with its own group and child lanes, and stage C
  takes the matching lane from the register. The register holds the last
  write until the next event leaves stage C, so the row seen in C always
  matches the table.
- Stage R selects the group's child state and registers it for stage C,
  with the heard bit of a NACK and the gate expiry of that cycle applied,
  together with the event's child as a one-hot lane. Stage C therefore reads
  no state indexed by group or child, and the drop flags and the minimum's
  inputs do not wait for a 16-way select. The copy is exact because stage C
  is always empty while an event sits in stage R (issue at most every second
  cycle), which the checker asserts.
- The child minimum is taken after stage C from the counted values, eight
  to two in M1 and two to one in M2. M1 compares all six pairs of each four
  at once, so it holds one compare in depth. Counted values are at or after *r*,
  except first reports since the enable, which are at most 512 behind, so
  any two values less than 2^23 - 512 ahead of *r* are ordered by their
  difference.
- The subtree minimum over the own value and the child minimum is
  registered per group, and so is whether the own value is behind the
  tracker's *h* + 1. A group counts as busy from stage R until M2 writes its
  child minimum and for one cycle after that, or after a new own ACK, an
  open or a close. No ACK of a busy group is committed, so the ACK always
  matches the table state that opened the gate, and *r* never passes a
  counted child. A child ACK taken in cycle *t* can be committed from cycle
  *t* + 8 and is offered upstream from *t* + 9.
- PSN order in the table and in the minimum is tested with the package's
  compare tree, as in the tracker.
- The tracker's highest PSN *h* enters through a register that holds
  *h* + 1. Every check against it (ACKs beyond the node, the liveness scan
  and the outstanding test) uses the register, so it trails the tracker by
  one cycle or more.
- The statistics pulses and the child-drop interrupt cause leave through a
  register, one cycle after their event.
- The restart gate is timed per group. Until the gate opens, the group's
  interval timer counts whole ACK intervals from the enable, and at
  MISSED_LIMIT of them the table drops the children that have not reported,
  one drop event each.
- One ACK-interval counter serves the liveness scans of every group and runs
  only while some group has a child to watch. A NACK from a child sets its
  heard bit directly, and an ignored ACK does not.
- A child ACK that still finds the node without a base of its own once the
  frames queued before it have been taken is ignored (ACK_IGNORED), and the
  child's next keepalive brings it in.
- An event of a group that closes while it is in the pipeline changes no
  counter.
- Forwarded NACKs leave ahead of ACKs. Each request in the NACK filter keeps a
  place in the upstream queue, so no response is ever lost.
- A close withdraws the group's frame from the output register, and flags
  kept beside the tag FIFO and the NACK queue drop the group's entries when
  they come out. NACKs of a group that is not enabled are taken and dropped
  before the filter.
- The address stage holds a child ACK beyond the registered *h* + 1, or
  one that finds a joining group without a base, while a frame queued for
  the tracker before it has not been counted. The frame receiver stamps
  each control event with its count of frames queued for the tracker, and
  the ACK waits while its stamp lies between the tracker's count of frames
  taken and the frame receiver's count of frames queued. The hold after an
  open lets up to about 44 frames be queued but not counted, so a 6-bit
  count orders them, and an ACK whose stamp is older than every queued
  frame never waits.
- Child ACKs and NACKs reach the aggregator through a stale-marking queue
  of the frame receiver, and the address stage keeps the mark while an ACK
  waits there, from the low bit of the group's run count in the tracker.
  The count moves in the cycle after the disable, so a marked event is
  dropped without a count, and a child report from before a close never
  acts in a later run, even when the group is enabled again before the
  tracker has handled the close.

Held-PSN table:

- The age of each of the 128 entries is two flops beside the RAM, one for an
  entry written in this epoch and one for the epoch before. An epoch step
  moves the first into the second, so an entry ages out after two steps
  however long it then stays untouched, and the RAM word holds only the tag
  and the two bitmaps. The step enables only the entries that are still
  aged, and a lookup reads the two flops of its entry beside the RAM word.
- The epoch counter stops two epochs after the last write, when every age
  flop is clear, so an idle table moves no flop and reads no RAM.
- A group clear drops the ages of the group's eight entries at once. A
  request of that group in its read or write stage then writes nothing, so
  a lookup that was already under way cannot bring an old entry back. The
  repair engine clears a group on open and close, and the aggregator's NACK
  filter does not use the clear.
