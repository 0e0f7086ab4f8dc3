Saltarello-RDMA design notes
============================

Both builds are assembled from the same units on one clock. The frame engine,
the host DMA and the register block are shared and take a ``BUILD``
parameter. The source adds the slot scheduler and the repair engine. The
receiver-aggregator adds the receive tracker, the suppression timer wheel
and the aggregator. The ports and the protocol are in ``interface.rst``.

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

The scheduler holds 16 resident contexts, one per group, in flops. For every
free transmit-buffer slot it picks an eligible context by smooth weighted
round robin on credits, with ties to the context with the fewest reads in
flight. A context with a repair pending goes first and is still charged. A
context whose jobs wait on host memory parks and gives up its slots, so one
slow group never blocks the others.

The host DMA reads each segment in 256-byte bursts with ARID equal to the
group, at most 16 in flight, into one of four 4 KiB slots of the transmit
buffer. Reads of one group return in order, reads of different groups
interleave. A segment is offered to the frame transmitter only once all of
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
on the MAC. Payload goes into one of four receive-buffer slots as it
arrives, and the segment is handed to the tracker only at ``tlast`` with
good status. Control frames use their own queues and never wait for payload
room.

The tracker and the aggregator each run one read-modify-write pipeline on a
single-port RAM (issue, read, compute, write back). The RAM is read in the
issue cycle, and nothing issues while the write-back stage writes, so a read
never meets a write on the one port. An event issues at most every second
cycle, and an event of a group that already has one in flight waits at
issue, so there is no bypass to get wrong.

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
     - 128 x 155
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
     - child table
     - 16 x one word per group
     - ``sal_ram_1p``
   * - receiver
     - child addresses
     - 128 x 32
     - ``sal_ram_1p`` (4,096 bits, held in flops)
   * - receiver
     - NACK filter
     - 128 x 155
     - ``sal_ram_1p`` in ``sal_held``

The wrappers map arrays over 4,096 bits to the IHP SG13G2 SRAM macros in
synthesis and keep smaller ones in flops. Simulation uses the wrappers' own
behavioral models.

Idle power
----------

Every flop is a ``sal_reg`` or ``sal_reg_nr`` with an explicit enable, and
every enable is qualified so that an idle block moves only the time base.
Timers of groups with nothing pending do not count, and the timer wheel
skips empty slots through its occupied vector without touching the RAM.

Unit notes
----------

Frame engine:

- The transmitter latches a frame's configuration when it accepts the
  request. It accepts the next request once the current frame has at most
  four beats left, so a control request raised during a long segment still
  takes the next frame boundary.
- Back-to-back frames without payload leave every 7 cycles, because the next
  header is built after the current one is sent. Frames with three or more
  payload beats follow with no gap.
- Flags and bitmap are cleaned per opcode on transmit. A received frame's
  byte count is the sum of its ``tkeep`` bits. A DATA or REPAIR frame takes
  its receive-buffer slot at its fourth beat.
- After reset the receiver starts on a frame only after an idle cycle or a
  ``tlast``, so the tail of a frame cut by reset is never counted.

Host DMA:

- The W beats of a burst are queued in the cycle its AW enters the output
  register, so W never leads AW.
- A segment whose group was closed while it waited for the frame
  transmitter is withdrawn and its slot freed, so ``valid`` towards the frame
  transmitter can fall without a handshake.
- A read error always counts AXI_ERROR, but stops the group only if the job's
  epoch is still current, so a drained read of a closed group never stops the
  reopened group.
- The read count per group runs up to two bursts ahead of the AR handshake.

Receive tracker and timer wheel:

- The state RAM holds two bitmaps per block, received and complete. A 7-bit
  count of complete PSNs per block in flops finds the next incomplete block,
  so a base advance never needs a second RAM read.
- LOST PSNs count as complete as soon as they are marked. Only one
  out-of-window sweep runs at a time.
- Among the segment, control and expiry queues the oldest event goes first.
  Ties go to the segment, so a repair is seen before an expiry that arrives
  with it.
- The delay draw is a 16-bit Galois LFSR (taps 0xB400) mixed with the node IP,
  so nodes do not draw in lockstep. Draws and the retry delay are capped at
  254 µs.
- A re-arm first cancels the old wheel bit, so the wheel holds at most one bit
  per range. The wheel's current slot waits while a drain is in progress, so
  no slot is skipped.

Aggregator:

- Alive, known, pending and missed-interval state of the children sits in
  flops per group. The child table RAM holds the eight ACK values, so a child
  ACK is one read and one write.
- One ACK-interval counter serves every group and runs only while some group
  has a child to watch.
- A child ACK that arrives before the node has a base of its own is ignored
  (ACK_IGNORED) and the child's next keepalive brings it in.
- Forwarded NACKs leave ahead of ACKs. Each request in the NACK filter keeps a
  place in the upstream queue, so no response is ever lost.

Held-PSN table:

- The epoch counter stops two epochs after the last write, when nothing can
  still be held, so an idle table moves no flop. The epoch number is 8 bits,
  so an entry left untouched for a multiple of 256 epochs with the same tag
  can read as recent and hold its old PSNs for up to two more epochs.
