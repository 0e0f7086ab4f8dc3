Saltarello-RDMA interface specification
=======================================

Saltarello-RDMA carries RDMA-write segments from one source to every node of
a multicast group and repairs losses without each receiver asking the source.
Two builds come from one tree. ``sal_source_top`` fetches segments from a host
ring, sends them, answers NACKs with CONFIRMs and repairs, and releases ring
entries on the group's cumulative ACK. ``sal_receiver_top`` places segments in
host memory, tracks losses, sends suppressed NACKs, and merges the ACKs and
NACKs of up to eight children into one stream towards its parent. Both builds
have the same ports and run on one 96 MHz clock.

This document is what a testbench needs. Everything seen at the ports, in
host memory and in the registers is defined here. Internal structure is in
the design notes.

Wire format
-----------

Every frame is Ethernet II, IPv4 without options, UDP with a zero checksum,
and a 22-byte transport header, followed by 0 to 4,096 payload bytes. All
headers end at byte 64, so payload beats stay aligned to the 128-bit bus.
Multi-byte fields are in network order (most significant byte first). On the
AXI4-Stream bus, byte 0 of a frame is ``tdata[7:0]`` of the first beat and
byte 15 is ``tdata[127:120]``. The FCS is not on the bus.

.. list-table:: Frame header
   :header-rows: 1
   :widths: 10 22 8 60

   * - Bytes
     - Field
     - Bits
     - Value sent; check on receive
   * - 0-5
     - destination MAC
     - 48
     - group frames: 01:00:5e and the low 23 bits of the group IP;
       ACK and NACK: the group's parent MAC. Received: node MAC or the mapped
       group address
   * - 6-11
     - source MAC
     - 48
     - node MAC; not checked
   * - 12-13
     - EtherType
     - 16
     - 0x0800; checked
   * - 14
     - version, IHL
     - 8
     - 0x45; checked
   * - 15
     - TOS
     - 8
     - 0; not checked
   * - 16-17
     - IP total length
     - 16
     - 50 + payload bytes; checked against the frame
   * - 18-19
     - identification
     - 16
     - 0; not checked
   * - 20-21
     - flags, fragment offset
     - 16
     - 0x4000 (DF); MF and offset must be 0
   * - 22
     - TTL
     - 8
     - IP_TTL register; not checked
   * - 23
     - protocol
     - 8
     - 17; checked
   * - 24-25
     - header checksum
     - 16
     - IPv4 header checksum; checked
   * - 26-29
     - source IP
     - 32
     - node IP; a child's ACK and NACK must come from its configured address
   * - 30-33
     - destination IP
     - 32
     - group frames: group IP; ACK and NACK: parent IP. Received: node IP or
       the group's IP
   * - 34-35
     - UDP source port
     - 16
     - UDP_PORT register; not checked
   * - 36-37
     - UDP destination port
     - 16
     - UDP_PORT register; checked
   * - 38-39
     - UDP length
     - 16
     - 30 + payload bytes; checked
   * - 40-41
     - UDP checksum
     - 16
     - 0; not checked
   * - 42
     - opcode
     - 8
     - see the opcode table
   * - 43
     - flags
     - 8
     - bit 0 RELEASED, bit 1 LAST, bit 2 PARTIAL, others 0
   * - 44
     - group
     - 8
     - 0 to 15 in bits 3:0, upper bits 0
   * - 45
     - child index
     - 8
     - sender's index under its parent, bits 2:0
   * - 46
     - tree level
     - 8
     - sender's level in this group, bits 3:0
   * - 47
     - reserved
     - 8
     - 0; ignored
   * - 48-50
     - PSN
     - 24
     - see the opcode table
   * - 51
     - reserved
     - 8
     - 0; ignored
   * - 52-53
     - payload length
     - 16
     - payload bytes; 0 for control frames
   * - 54-61
     - bitmap
     - 64
     - NACK and CONFIRM: bit *i* (bit 0 is the least significant bit of
       byte 61) stands for PSN base + *i*; 0 otherwise
   * - 62-63
     - reserved
     - 16
     - 0; ignored

.. list-table:: Opcodes
   :header-rows: 1

   * - Opcode
     - Name
     - From, to
     - PSN field
     - Bitmap
     - Flags
     - Payload
   * - 1
     - DATA
     - source, group
     - segment PSN
     - 0
     - LAST as set out in the Source rules
     - 0 to 4,096 bytes
   * - 2
     - REPAIR
     - source, group
     - segment PSN
     - 0
     - 0
     - as the original DATA
   * - 3
     - NACK
     - node, parent
     - block base
     - PSNs missing
     - 0
     - none
   * - 4
     - ACK
     - node, parent
     - cumulative PSN
     - 0
     - PARTIAL while part of the subtree is not counted (see the Aggregator
       rules)
     - none
   * - 5
     - CONFIRM
     - source, group
     - block base
     - PSNs covered
     - RELEASED when the PSNs are gone and will never be repaired
     - none
   * - 6
     - SYNC
     - source, group
     - source's next PSN
     - 0
     - 0
     - none

An ACK of value *a* states that every PSN before *a* is placed at every live
node of the sender's subtree. A CONFIRM without RELEASED states that the
source has the NACK and a repair is queued or was just sent.

Protocol rules
--------------

PSN and window
~~~~~~~~~~~~~~

- PSNs are 24 bits. Every comparison is made as an offset from a window base,
  modulo 2^24. "a before b" means (b - a) mod 2^24 is between 1 and 2^23 - 1.
  PSNs exactly 2^23 apart are in neither order, and an ACK exactly 2^23 from
  the cumulative ACK is ignored and counted (ACK_OLD).
- A block is 64 PSNs with a base that is a multiple of 64. The block index of
  PSN *p* is (p / 64) mod 8, and per-block state carries the block's base.
- The source sends DATA *p* only while p - floor64(cumulative ACK) < 512.
  A receiver accepts *p* only while p - floor64(window base) < 512. The
  window therefore covers at most eight blocks, at a cost of up to 63 PSNs.
- NACK and CONFIRM bases must be multiples of 64. Any other base is a
  protocol error, counted (UNALIGNED) and dropped.
- The ring limit *L* of a receiver group is its consumer PSN plus its ring
  entries. A PSN *p* is at or beyond *L* when (p - consumer PSN) mod 2^24 lies
  in [ring entries, 2^23), so a consumer PSN ahead of *p* never limits it, and
  a ring of 2^24 entries has no limit. No completion record, OK or LOST, is
  ever written for a PSN at or beyond *L*.

Source
~~~~~~

- Software fills the 4 KiB ring slot ``p mod ring entries`` for each PSN and
  then writes the group's producer PSN. Every segment of a group carries
  SEG_LEN bytes.
- The next PSN starts at START_PSN when the group is enabled, as do the
  cumulative ACK and the released PSN.
- Each NACK bit for PSN *p* is classified against the cumulative ACK *c* and
  the next PSN *n*:

  - *p* before *c*: released. Counted (RELEASED_ERROR), error interrupt, and
    the bit is answered in a CONFIRM with RELEASED.
  - *p* at or beyond *n*: counted (BEYOND_NEXT_ERROR) and ignored.
  - otherwise: the bit goes into a CONFIRM for the block and, unless it is
    held off, into the repair-pending set.

- Holdoff: a PSN that was put up for repair is held for between one and two
  HOLDOFF times, counted from when the source takes the NACK. That can trail
  the NACK's arrival while the CONFIRM queue is full. A held PSN is confirmed
  again but not repaired again (REPAIR_HELD counts NACKs with held bits).
  Enabling or disabling the group clears its holdoff.
- CONFIRMs wait in a queue of four. A new CONFIRM for a (group, block) that
  is queued with the same RELEASED flag is merged into it by OR of the
  bitmaps. CONFIRMs with different flags never merge.
- An ACK of value *a* with *a* in (c, n] advances the cumulative ACK. An ACK
  beyond *n* is an error (ACK_ERROR, error interrupt) and is ignored. An older
  or equal ACK, or one exactly 2^23 from *c*, is ignored (ACK_OLD). As the cumulative ACK passes a block, the
  block's repair and holdoff state is cleared. Repairs pending below the
  cumulative ACK are never sent.
- PARTIAL: the source takes the PARTIAL flag from every root ACK whose value
  lies in [c, n], so an ACK equal to *c*, though counted as ACK_OLD, can clear
  it. Enabling the group clears it.
- The released PSN is the lesser of the cumulative ACK and the PSN of every
  REPAIR that the scheduler offers to the host DMA, that is being fetched or
  that waits in the transmit buffer. Software may
  reuse ring slots before the released PSN only. When it advances while the
  group is enabled, the release record is written and the completion
  interrupt is raised.
- LAST: a DATA carries LAST when nothing more is queued for the group (its
  PSN + 1 equals the producer PSN when its fetch is scheduled) and the group
  sent no LAST DATA and no SYNC within the last ACK_INTERVAL.
- Tail timer: it runs while no DATA can be sent (*n* equals the producer PSN,
  or the window is closed) and either *c* differs from *n* or PARTIAL is set.
  Sending DATA restarts it at TAIL_INTERVAL, so it fires TAIL_INTERVAL after
  the group's last DATA. Unless that DATA carried LAST, it fires no sooner
  than ACK_INTERVAL after the group's last LAST DATA or SYNC, and waits for
  that time if it runs out earlier.
- On expiry the source multicasts a SYNC carrying *n* of the current run, as
  it stands when the SYNC is queued, counts TAIL_PROBE, and doubles the
  interval: up to 8 x TAIL_INTERVAL while *c* differs from *n*,
  and up to 256 x TAIL_INTERVAL while *c* equals *n* and only PARTIAL keeps the
  timer running. A permanently dropped input therefore costs one probe every
  12.8 ms at the default. The interval returns to TAIL_INTERVAL when *c*
  equals *n* and PARTIAL is clear.
- A group fed one segment at a time therefore draws at most one quiet-time or
  SYNC round of ACKs per ACK_INTERVAL, plus at most one interval ACK.
- The tail timer and the LAST decision take the time at which a DATA is
  scheduled for fetch, not the time it leaves. A SYNC can therefore leave
  ahead of a DATA of its group that is still being fetched, when
  TAIL_INTERVAL is shorter than the host read. The receivers then see a gap
  that the DATA fills, and their pending ranges cancel when it arrives.
- Timing as seen on the wire. The source's timers count the 1 µs time base,
  and a frame leaves the MAC later than it was scheduled, by its host read
  and the frames queued ahead of it. An observer that judges these rules from
  the wire allows 8 µs on TAIL_INTERVAL, and 4,096 cycles (about 43 µs) on
  the source's view of a producer PSN write, an ACK, or its last LAST DATA or
  SYNC. The testbench's reference model uses these figures. A test whose
  host reads or transmit queue exceed them must widen them.
- Within a group a repair goes before new data. A group with a repair pending
  takes the next free transmit slot ahead of share order, charged to its
  share, and leaves the slots of a claim (below) as any take does.
- A group is eligible only while its segment can be placed in the transmit
  buffer, either now or once the frames whose data is already in the buffer
  have left. A group with a job still waiting on host data must also leave
  the block of every active group that has no such job, and four slots
  beyond them. A group with no such job leaves the four slots too, unless a
  slow read is in flight, the group is not slow itself, and it is fast or
  has not been active ever since the AR of a slow read in flight. Such a
  group may take the last four slots. A group active through the slowdown
  may share the slow groups' memory, while one that turned active again
  after it is taken to be fast.
- A read is slow once its age has reached three steps of a 256-cycle clock
  that counts only cycles in which a group is active or a read is in
  flight, so 513 to 770 cycles after its AR. That is past the 2 µs budget of
  host memory even with the beats of sixteen reads queued ahead of its last
  one. A group is slow while it has a slow read in flight, and from the
  return of a read that was slow until the return of one that was not. It
  is fast from the return of a read of its own that was not slow while
  another read is slow, until it holds a slow read or no read is slow.
  Each of these states, the claim below and the reserve it sets reach the
  room test a cycle after they change. A group that becomes active while others wait on slow host memory
  therefore finds a full block free, or held only by frames on their way to
  the MAC, within 770 cycles of the slow reads' issue, unless a group whose
  own reads then turned slow took it first.
- A group passed over for room keeps its share credit, up to twice the
  credited total of the last pick, and the winner's job waits only for frames
  to leave, never for a host read. A group that holds that much credit and
  has no job waiting on host data claims the transmit buffer, the lowest
  group first if several may. Until the claimant takes a job, falls below
  that credit, parks, or turns inactive, every other group may take slots
  only while its take leaves open the claimant's segment and the four slots,
  if the claimant itself must leave them. Slots that leaving frames free
  therefore gather for the claimant, so a group of large segments gets its
  share beside groups that take one slot at a time. Jobs waiting on slow
  host memory can hold the slots a claimant needs, so while a read is slow
  only a group that may take the last four slots claims, and a claim lapses
  after 2,047 cycles. Its group claims again only after it has taken a job
  or dropped below that credit.
- Shares: over any interval in which a set of groups stays eligible, their
  slots are in proportion to their SHARE values (0 counts as 1) within two
  slots per group. Ties go to the group with the fewest reads in flight, then
  to the lowest group number.
- A received ACK or NACK is checked against GROUP_ENABLE as it stands two
  cycles after the frame's last beat (DROP_GROUP).
- A group parks while PARK_LIMIT of its jobs wait for host data (0 disables
  parking) and yields its slots meanwhile. Reads are shared as the host
  memory interface describes, and the jobs of other groups issue their reads
  past a group's waiting jobs.
- A group's DATA and REPAIR frames leave in the order the scheduler fetched
  them, whatever order their host reads complete in. Frames of different
  groups may overtake one another.

Receiver
~~~~~~~~

- Per group the tracker holds the window base *b* (the oldest PSN not yet
  complete), the highest PSN seen *h* and one bit per PSN of the window.
- DATA or REPAIR *p* goes through these checks in order:

  #. *p* before *b*, or already received: duplicate, counted (DUPLICATE)
     and discarded.
  #. *p* beyond the window (p - floor64(b) >= 512): the source can only have
     sent *p* after floor64(cumulative ACK) passed p - 512, so every PSN
     before S = floor64(p) - 448 is released. Every PSN before the lesser of
     S and *L* that was not received is completed as LOST, one record each.
     *b* and *h* move up past them, and received PSNs there whose placement
     is still in flight keep it but no longer hold *b* back. OUT_OF_WINDOW
     is counted once for the segment, and *p* goes on to the next check.
     The sweep writes one LOST record per PSN at the rate host memory takes
     them. Until it ends, the segment or SYNC behind it waits and its gap is
     not open yet. A range of a block the sweep has not reached can still
     fire and NACK PSNs that the segment released. Segments and control
     frames of every group queue behind the sweep and can be dropped
     (DROP_NO_BUFFER).
  #. *p* at or beyond *L*: refused, left missing and counted (RING_FULL).
  #. Otherwise *p* is accepted and placed, and *h* moves up to *p*.

  A node whose consumer is behind therefore completes PSNs as LOST only up
  to *L*, and sweeps again on later segments as software consumes.

- A PSN beyond *h* + 1 opens a gap. Every block that gains missing PSNs arms
  its pending range with a delay drawn uniformly from [0, SUPP_INTERVAL x
  level) microseconds. The timer fires after 1 + delay microsecond ticks.
  Timers keep time however long the tracker takes no expiry, for example
  while the MAC holds ``tready`` low and the NACK path is full. A range whose
  timer comes due meanwhile fires once when expiries are taken again, never
  before 1 + delay ticks. A cancel or a new arm of the range before that ends
  it.
- A range is IDLE, ARMED or WAIT. When it fires, it builds a NACK from the
  block's PSNs that are missing now (at or above *b*, at or below *h*, and
  not received). If none are missing it goes IDLE and sends nothing. Otherwise the NACK goes to the
  aggregator and the range goes WAIT, firing again after RETRY_DELAY.
- A CONFIRM without RELEASED that covers every missing PSN of a block moves
  its range to WAIT with the retry delay. A new gap in a WAIT block re-arms
  it with a fresh draw.
- A CONFIRM with RELEASED completes each listed PSN that is missing and
  before *L* as LOST, with one completion record each. Listed PSNs that were
  received are unaffected, and listed PSNs at or beyond *L* stay missing.
- When a block has no missing PSN left, its range goes IDLE and its timer is
  canceled.
- The base advances over PSNs whose placement is complete (record written)
  or that were completed as LOST.
- The node's own ACK value is the lesser of *b* and *L* - 512.
- Software may read a completion record, and move the consumer PSN past it,
  before the block has the record's B response. A consumer PSN ahead of *b*
  or of a received PSN therefore never limits either rule.
- Every event is checked against *L* as it stands when the tracker takes the
  event, which can include a consumer PSN written after the frame arrived.
- SYNC *s*: a joining group without a base takes *s* as its base. Otherwise
  the SYNC first goes through check 2 above as a segment at *s* - 1, so it
  may complete released PSNs as LOST, but it is never accepted and never
  counts OUT_OF_WINDOW. Then, if *h* is before *s* - 1, every PSN up to the
  first of *s* - 1, floor64(b) + 511 and *L* - 1 counts as seen, which opens
  a gap as above. PSNs beyond that bound are left for later SYNCs. Every node
  that gets a SYNC repeats its ACK upstream.
- Join mode: a group enabled with its JOIN bit set takes the first DATA PSN
  or SYNC PSN as its base. A REPAIR never sets the base. The first DATA sets
  the base even when the ring limit refuses it, so software reads STATUS_A
  and then writes the consumer PSN. Frames before the
  base is set are counted as duplicates. Earlier PSNs never count as lost.
  This is how a node that was reset rejoins at the current PSN.
- Without join mode the base and the next expected PSN are START_PSN.

Aggregator
~~~~~~~~~~

- Per group the aggregator keeps, for each of its eight children, the last
  ACK taken, an alive bit (not dropped), a reported bit (an ACK taken since
  the enable), a waiting bit, the PARTIAL flag of its last ACK, a
  missed-interval count and a heard bit. The node's own tracker is a ninth
  input that is always alive.
- The reported value *r* is the value of the last ACK sent upstream. An
  enable sets it to START_PSN, and in join mode the own tracker's first ACK
  then sets it to that ACK's value.
- A child's ACK or NACK must come from the IP address configured for its
  child index, with the index enabled in CHILD_MASK. Anything else is counted
  (CHILD_BAD_IP) and dropped.
- A child ACK *a* is ignored (ACK_IGNORED) when any of these holds:

  - *a* is not at or before the node's own *h* + 1, or the group is in join
    mode and has no base yet;
  - the child's stored ACK is known and *a* is before it;
  - *a* is the child's first report since the enable and lies more than 512
    PSNs before *r*;
  - *a* reaches the aggregator after the group's disable.

  An ignored ACK does not count as hearing the child and changes nothing
  else.
- A child ACK that is not at or before *h* + 1 when it arrives, or that
  finds a joining group without a base, is judged only after the tracker
  has taken every DATA, REPAIR, CONFIRM and SYNC frame the node queued
  before it. If one of those frames set the group's base, the group's first
  own ACK must also have reached the aggregator. Until then the ACK waits,
  the child ACKs and NACKs behind it wait in arrival order, and the node's
  own ACKs and NACKs are still taken. At most 24 frames can be queued ahead
  of it (16 segments and 8 control frames), so the wait is nil while
  placement keeps up and otherwise lasts until host memory has taken those
  segments' writes. Child frames that arrive while the control
  queue is full are dropped (DROP_NO_BUFFER).
- A child's first report since the enable may be up to 512 PSNs before *r*
  and counts as it is, so the first ACK after a restart may be before
  START_PSN. Every other value that counts is at or after *r*.
- The subtree minimum *m* is taken over the own value and every counted
  child, that is every alive child that has reported and is not waiting.
- Restart gate: after reset or group enable every child in CHILD_MASK is
  alive with its ACK unknown, and the node sends no ACK upstream until every
  such child has reported or MISSED_LIMIT ACK intervals have passed since the
  enable. The silent ones are then dropped, one CHILD_DROP each. With
  MISSED_LIMIT 0 nothing is dropped, and the gate waits for every child.
- An ACK carrying *m* goes to the parent, once the gate is open, when *m*
  differs from *r* and one of these holds:

  - *m* and *r* lie in different 64-PSN blocks;
  - ACK_INTERVAL has passed since the last ACK;
  - a DATA with LAST was seen and no DATA of the group arrived for ACK_QUIET
    since.

  When the gate opens by time, an ACK goes at once if *m* differs from *r*.
  Also, while *m* is before *h* + 1, an ACK goes every ACK_INTERVAL as a
  keepalive even when unchanged, and a SYNC makes the node send *m* once
  even when unchanged.
- An ACK's value and flag are taken from the state in which the gate is
  open, so the report that opens the gate is in the first ACK. An upstream
  ACK is never before the previous ACK of the group since the enable.
- NACK filter: every NACK, from a child or from the own tracker, is forwarded
  upstream carrying only the PSNs not forwarded within the HOLDOFF (each PSN
  stays held for one to two holdoff times). A NACK with nothing left is
  absorbed (NACK_ABSORBED). NACK_SENT counts NACK frames taken by the frame
  transmitter, so a NACK withdrawn by its group's disable is not counted.
- Liveness: a child is heard when an ACK of it is taken, or a NACK of it
  passes the address check. At every ACK interval, for each group with PSNs
  outstanding, an alive child that has reported, was not heard in the
  interval and whose ACK is before *h* + 1 counts a miss. At MISSED_LIMIT
  misses the child is dropped (CHILD_DROP, child-drop interrupt). It leaves
  the minimum and its stored ACK becomes unknown. A silent child is
  therefore dropped between MISSED_LIMIT and MISSED_LIMIT + 1 intervals
  after it was last heard.
- Readmission: the next ACK of a dropped child admits it again whatever its
  value, still subject to the *h* + 1 bound (CHILD_READMIT). If that ACK is
  before *r* the child waits, and it counts in the minimum only once an ACK
  of it reaches *r*.
- PARTIAL: the node's ACKs carry PARTIAL while a child in CHILD_MASK is
  dropped, while a child waits, or while an alive child's last ACK carried
  PARTIAL. A change of PARTIAL alone does not send an ACK, and the next ACK
  of any rule carries it.

Ports
-----

Both builds have this port list. Unused outputs are driven low.

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Port
     - Dir
     - Bits
     - Meaning
   * - ``clk``
     - in
     - 1
     - 96 MHz clock for the whole block and the MAC client
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside. It is
       also the reset (ARESETn) of the AXI4 and AXI4-Stream interfaces, so
       the host-memory interconnect and the MAC are reset with it
   * - ``sal_mac_tdata``, ``sal_mac_tkeep``, ``sal_mac_tvalid``, ``sal_mac_tlast``
     - out
     - 128, 16, 1, 1
     - frames to the MAC. ``tvalid`` stays high from the first beat to
       ``tlast``. ``tkeep`` is all ones except on the last beat. ``tlast``
       is low while ``tvalid`` is low
   * - ``mac_sal_tready``
     - in
     - 1
     - MAC ready
   * - ``mac_sal_tdata``, ``mac_sal_tkeep``, ``mac_sal_tvalid``, ``mac_sal_tlast``
     - in
     - 128, 16, 1, 1
     - frames from the MAC, with no ready. Every beat is taken
   * - ``mac_sal_tuser``
     - in
     - 1
     - bad frame (FCS or PHY error), sampled with ``tlast``
   * - ``sal_mem_aw*``, ``sal_mem_w*``, ``sal_mem_bready``
     - out
     - AXI4
     - write address and data: ``awid`` 4, ``awaddr`` 48, ``awlen`` 8,
       ``awsize`` 3, ``awburst`` 2, ``wdata`` 128, ``wstrb`` 16. ``wlast``
       is low while ``wvalid`` is low
   * - ``mem_sal_awready``, ``mem_sal_wready``, ``mem_sal_b*``
     - in
     - AXI4
     - ``bid`` 4, ``bresp`` 2
   * - ``sal_mem_ar*``, ``sal_mem_rready``
     - out
     - AXI4
     - read address: ``arid`` 4, ``araddr`` 48, ``arlen`` 8, ``arsize`` 3,
       ``arburst`` 2
   * - ``mem_sal_arready``, ``mem_sal_r*``
     - in
     - AXI4
     - ``rid`` 4, ``rdata`` 128, ``rresp`` 2, ``rlast``
   * - ``apb_sal_psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``
     - in
     - 1, 1, 1, 16, 32, 4
     - APB4 register slave
   * - ``sal_apb_prdata``, ``sal_apb_pready``, ``sal_apb_pslverr``
     - out
     - 32, 1, 1
     - APB read data, ready and error
   * - ``sal_host_irq``
     - out
     - 1
     - level interrupt, the OR of the enabled causes

AXI bursts are INCR with 16-byte beats (``awsize`` and ``arsize`` 4) and never
cross a 4 KiB boundary. Reads use ARID = group, so each group's data returns
in order and groups overtake one another. Writes use AWID 0, so B responses
return in order. The W beats of a burst follow its AW in issue order. At most
16 reads and 16 writes are in flight. A group is active while it is
enabled, not stopped by an error, and has data or a repair to send or a job
in the host DMA. A group with no read in flight starts one whenever a read
is free. A group with reads in flight issues another only while it has fewer
than ceil(12 / n) of them, where n is the number of groups with a job in the
host DMA that still has reads to issue (12 for one group), and while more
reads are free than four plus the groups holding none that have reads to
issue or are active with room for a segment (Protocol rules, Source).
A group may take those last four as well while it is fast (Protocol rules,
Source). One group therefore has at most 12 reads (3 KiB) in flight. A group
whose reads wait on slow host memory never takes the last four, so a group
that stays active finds a read while others wait on slow host memory, and
so do up to four groups that become active while every other read waits on
it. Active groups with no room for a segment hold back no read.

Host memory
-----------

.. list-table::
   :header-rows: 1

   * - Structure
     - Build
     - Address of PSN *p*
     - Content
   * - ring slot
     - both
     - RING_BASE + (p mod 2^RING_LOG2) x 4,096
     - segment payload, read by the source, written by a receiver
   * - completion record
     - receiver
     - RECORD_BASE + (p mod 2^RING_LOG2) x 16
     - one record per PSN, written after every B response of its payload. A
       PSN whose payload or record write is answered in error gets no OK
       record
   * - release record
     - source
     - RECORD_BASE
     - rewritten whenever the released PSN advances

Payload writes strobe exactly the segment's bytes. Records are 16 bytes,
written as one beat with all strobes, little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Completion record
     - Release record
   * - 0-2
     - PSN
     - released PSN
   * - 3
     - status: 1 OK, 2 LOST
     - 3
   * - 4-5
     - payload length (0 for LOST)
     - 0
   * - 6
     - opcode of the placed frame (1 DATA, 2 REPAIR, 0 for LOST)
     - 0
   * - 7
     - group
     - group
   * - 8-15
     - 0
     - 0

Software finds new completion records by their PSN field. Every PSN gets
exactly one record, except that a group disabled or stopped by an AXI error
leaves the PSNs whose records were not yet queued without one. Records of one group are written in the order the
placements finish, which need not be PSN order.

Registers
---------

The APB slave decodes ``paddr[15:0]``. Accesses are 32-bit; ``pstrb`` selects
the bytes written. Registers in flops answer with ``pready`` in the access
phase. Child addresses, which sit in the aggregator's RAM, hold ``pready`` low
until the access is done. ``pready`` is low until initialisation is done. An
address that no register decodes in the build, an address with
``paddr[1:0]`` not zero, a write to a read-only register, or a write to a
child address with ``pstrb`` other than 0xF completes with ``pslverr`` and
has no effect. RING_LOG2 is clamped to 9 to 24 and SEG_LEN to 4,096 on
write, after the strobed bytes are merged and the bits outside the field are
dropped. A write takes effect
for frames that the transmitter accepts after its ``pready``.

A register whose Build column names one build, and a field marked "source
only" or "receiver only", belong to that build alone. The other build holds no
storage for them. There they read 0, also after reset, and a write to them has
no effect and completes without ``pslverr``. A write to any statistics counter
completes with ``pslverr``. Only an address that the build does not decode at
all, such as a child address in the source, answers with ``pslverr``.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 20 8 12 10 40

   * - Offset
     - Name
     - Access
     - Reset
     - Build
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x5341_01xx
     - both
     - [7:0] build (1 source, 2 receiver), [15:8] version 1, [31:16] 0x5341
   * - 0x004
     - STATUS
     - RO
     - 0
     - both
     - [0] INIT_DONE
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - both
     - [0] COMPLETION, [1] ERROR, [2] CHILD_DROP (receiver only)
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - both
     - same bits
   * - 0x010
     - NODE_MAC_LO
     - RW
     - 0
     - both
     - node MAC bits 31:0
   * - 0x014
     - NODE_MAC_HI
     - RW
     - 0
     - both
     - [15:0] node MAC bits 47:32
   * - 0x018
     - NODE_IP
     - RW
     - 0
     - both
     - node IPv4 address
   * - 0x01C
     - UDP_PORT
     - RW
     - 0xD5A0
     - both
     - [15:0] UDP port sent and accepted
   * - 0x020
     - IP_TTL
     - RW
     - 64
     - both
     - [7:0]
   * - 0x024
     - PRESCALE
     - RW
     - 95
     - both
     - [6:0] clock cycles per microsecond minus one
   * - 0x028
     - SUPP_INTERVAL
     - RW
     - 16
     - receiver
     - [7:0] suppression interval per level, µs
   * - 0x02C
     - RETRY_DELAY
     - RW
     - 80
     - receiver
     - [7:0] µs
   * - 0x030
     - HOLDOFF
     - RW
     - 24
     - both
     - [7:0] repair holdoff (source) or NACK holdoff (receiver), µs
   * - 0x034
     - ACK_INTERVAL
     - RW
     - 256
     - both
     - [11:0] µs
   * - 0x038
     - ACK_QUIET
     - RW
     - 8
     - receiver
     - [7:0] µs
   * - 0x03C
     - MISSED_LIMIT
     - RW
     - 4
     - receiver
     - [3:0] ACK intervals
   * - 0x040
     - TAIL_INTERVAL
     - RW
     - 50
     - source
     - [11:0] µs
   * - 0x044
     - PACE_RATE
     - RW
     - 0x0CDD
     - source
     - [15:0] wire bytes per clock cycle, 8.8 fixed point
   * - 0x048
     - PARK_LIMIT
     - RW
     - 2
     - source
     - [2:0] jobs
   * - 0x04C
     - GROUP_ENABLE
     - RW
     - 0
     - both
     - [15:0] one bit per group
   * - 0x050
     - GROUP_JOIN
     - RW
     - 0
     - receiver
     - [15:0] join mode, sampled when the group is enabled
   * - 0x054
     - GROUP_DISABLE_DONE
     - RO
     - 0xFFFF
     - both
     - [15:0] group disabled with nothing in flight
   * - 0x058
     - GROUP_ERROR
     - RO
     - 0
     - both
     - [15:0] group stopped by an AXI error, cleared when it is enabled
   * - 0x05C
     - STATS_CLEAR
     - WO
     - 
     - both
     - writing bit 0 as 1 clears every statistics counter

Per-group registers sit at 0x400 + group x 0x40. Fields other than
GROUP_ENABLE should only be changed while the group is disabled, except
DOORBELL and SHARE. A change to an enabled group applies to frames that the
transmitter accepts after it and has no other defined effect.

.. list-table:: Group registers
   :header-rows: 1
   :widths: 10 20 8 10 52

   * - Offset
     - Name
     - Access
     - Build
     - Fields (reset 0, RING_LOG2 resets to 9)
   * - 0x00
     - GROUP_IP
     - RW
     - both
     - group IPv4 address
   * - 0x04
     - PARENT_IP
     - RW
     - receiver
     - parent IPv4 address
   * - 0x08
     - PARENT_MAC_LO
     - RW
     - receiver
     - parent MAC bits 31:0
   * - 0x0C
     - PARENT_MAC_HI
     - RW
     - receiver
     - [15:0] parent MAC bits 47:32
   * - 0x10
     - TREE
     - RW
     - both
     - [2:0] own child index, [11:8] own level, [23:16] CHILD_MASK
       (receiver only), [27:24] SHARE (source only)
   * - 0x14
     - RING_BASE_LO
     - RW
     - both
     - [31:12] ring base address bits 31:12; bits 11:0 read 0
   * - 0x18
     - RING_BASE_HI
     - RW
     - both
     - [15:0] ring base address bits 47:32
   * - 0x1C
     - RING_LOG2
     - RW
     - both
     - [4:0] log2 of the ring entries, 9 to 24; a write outside that range is
       clamped to it
   * - 0x20
     - RECORD_BASE_LO
     - RW
     - both
     - [31:4] record base bits 31:4; bits 3:0 read 0
   * - 0x24
     - RECORD_BASE_HI
     - RW
     - both
     - [15:0] record base bits 47:32
   * - 0x28
     - SEG_LEN
     - RW
     - source
     - [12:0] payload bytes per segment, 0 to 4,096
   * - 0x2C
     - START_PSN
     - RW
     - both
     - [23:0] first PSN, sampled when the group is enabled
   * - 0x30
     - DOORBELL
     - RW
     - both
     - [23:0] producer PSN (source) or consumer PSN (receiver). Kept across
       a disable and enable, so software writes it before it enables the
       group
   * - 0x34
     - STATUS_A
     - RO
     - both
     - [23:0] cumulative ACK (source) or window base (receiver)
   * - 0x38
     - STATUS_B
     - RO
     - both
     - [23:0] next PSN (source) or highest PSN seen (receiver)
   * - 0x3C
     - STATUS_C
     - RO
     - both
     - [23:0] released PSN (source) or last reported ACK (receiver). An
       enable sets it to START_PSN, and in join mode the node's own first
       ACK then sets it to that ACK's value

Child addresses (receiver only) are at 0xC00 + (group x 8 + child) x 4, one
32-bit IPv4 address each, reset 0 by the initialisation. An access to a child
address holds ``pready`` low for at most four cycles.

The status registers read 0 after reset and follow the group while it is
enabled. An enable shows in the group's status registers and in GROUP_ERROR
within 8 cycles of its ``pready``. A disabled group's status registers hold no
defined value, so software reads them only while the group is enabled. A read
of the write-only STATS_CLEAR returns no defined value.

Statistics counters are read-only, 32 bits, wrap at 2^32, and are cleared by
STATS_CLEAR and by reset. Counter *n* is at 0x800 + 4 *n*. A counter that a
build never moves reads 0.

.. list-table:: Statistics counters
   :header-rows: 1
   :widths: 8 8 24 60

   * - n
     - Offset
     - Name
     - Counts
   * - 0-5
     - 0x800
     - TX_DATA .. TX_SYNC
     - frames sent, by opcode 1 to 6
   * - 6-11
     - 0x818
     - RX_DATA .. RX_SYNC
     - frames that passed validation, by opcode 1 to 6, including those that
       a unit later drops (UNALIGNED, CHILD_BAD_IP)
   * - 12
     - 0x830
     - DROP_MAC_STATUS
     - frames with ``tuser`` at ``tlast``
   * - 13
     - 0x834
     - DROP_RUNT
     - frames under 64 bytes
   * - 14
     - 0x838
     - DROP_OVERSIZE
     - frames over 4,160 bytes
   * - 15
     - 0x83C
     - DROP_ETHERTYPE
     - EtherType not 0x0800
   * - 16
     - 0x840
     - DROP_IP_VERSION
     - version not 4 or IHL not 5
   * - 17
     - 0x844
     - DROP_FRAGMENT
     - MF set or fragment offset not 0
   * - 18
     - 0x848
     - DROP_IP_CHECKSUM
     - bad IPv4 header checksum
   * - 19
     - 0x84C
     - DROP_PROTOCOL
     - protocol not UDP
   * - 20
     - 0x850
     - DROP_LENGTH
     - frame, IP, UDP and transport lengths disagree, or a beat before
       ``tlast`` without full ``tkeep``
   * - 21
     - 0x854
     - DROP_UDP_PORT
     - wrong UDP destination port
   * - 22
     - 0x858
     - DROP_DST_MAC
     - destination MAC neither own nor the group's
   * - 23
     - 0x85C
     - DROP_DST_IP
     - destination IP neither own nor the group's
   * - 24
     - 0x860
     - DROP_GROUP
     - group disabled
   * - 25
     - 0x864
     - DROP_OPCODE
     - opcode the build does not take
   * - 26
     - 0x868
     - DROP_BAD_LEN
     - payload over 4,096 bytes, or a control frame with payload
   * - 27
     - 0x86C
     - DROP_NO_BUFFER
     - no receive-buffer slot, a full control queue, or a NACK that meets a
       full CONFIRM queue at the source
   * - 28
     - 0x870
     - DUPLICATE
     - segments discarded as duplicates
   * - 29
     - 0x874
     - OUT_OF_WINDOW
     - segments beyond the window
   * - 30
     - 0x878
     - RING_FULL
     - segments refused at the consumer limit
   * - 31
     - 0x87C
     - LOST
     - PSNs completed as LOST
   * - 32
     - 0x880
     - NACK_SENT
     - NACK frames taken by the frame transmitter
   * - 33
     - 0x884
     - NACK_FORWARDED
     - child NACKs with at least one PSN forwarded
   * - 34
     - 0x888
     - NACK_ABSORBED
     - NACKs with nothing left to forward
   * - 35
     - 0x88C
     - CHILD_DROP
     - children dropped from the minimum
   * - 36
     - 0x890
     - CHILD_READMIT
     - dropped children admitted again
   * - 37
     - 0x894
     - CHILD_BAD_IP
     - child frames from an unexpected address or index
   * - 38
     - 0x898
     - ACK_IGNORED
     - child ACKs ignored
   * - 39
     - 0x89C
     - REPAIR_HELD
     - NACKs with held PSNs (source)
   * - 40
     - 0x8A0
     - RELEASED_ERROR
     - NACKs for released PSNs (source)
   * - 41
     - 0x8A4
     - BEYOND_NEXT_ERROR
     - NACKs for PSNs not yet sent (source)
   * - 42
     - 0x8A8
     - UNALIGNED
     - NACKs and CONFIRMs with an unaligned base
   * - 43
     - 0x8AC
     - ACK_ERROR
     - ACKs beyond the next PSN (source)
   * - 44
     - 0x8B0
     - ACK_OLD
     - ACKs at or before the cumulative ACK, or exactly 2^23 from it
       (source)
   * - 45
     - 0x8B4
     - TAIL_PROBE
     - SYNCs queued on tail-timer expiry (source). A SYNC withdrawn at a
       disable or stop is counted but not sent
   * - 46
     - 0x8B8
     - AXI_ERROR
     - AXI transactions answered in error, once per burst or write

Interrupts
~~~~~~~~~~

``sal_host_irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set.

- COMPLETION: a completion record was written (receiver) or the released
  PSN advanced (source).
- ERROR: an AXI error response, a NACK for a released PSN, or an ACK beyond
  the next PSN.
- CHILD_DROP: a child left the minimum.

Reset, initialisation and group disable
---------------------------------------

The block has one clock domain and one reset. While ``rst_n`` is low, and
after it until the post-reset initialisation has cleared every control RAM
table, ``sal_mac_tvalid``, ``sal_apb_pready`` and every AXI valid and ready
output are low, and received frames are dropped whole without being counted.
A frame whose first beat arrived before initialisation ended is dropped
whole. STATUS.INIT_DONE then sets, and every register holds its reset value.
The initialisation takes at most 300 cycles after ``rst_n`` rises.

Clearing a group's enable bit is that group's reset. Its state is cleared,
its queued jobs are discarded, and data already requested from host memory
is drained and never sent or placed. A receiver discards every DATA,
REPAIR, CONFIRM or SYNC frame whose header arrived before the enable bit was
cleared, and every child ACK or NACK that did, even when the group is enabled
again, any number of times, before the frame is tracked or aggregated. Such a
frame counts only in its receive counter. A
source never sends a job of an old run in a later one, even when software
enables the group again before GROUP_DISABLE_DONE sets, and takes no ACK or
NACK of the group whose last beat arrived before the enable bit was cleared,
even when the group is enabled again while the frame still waits in the
source. Such a frame also counts only in its receive counter, or only in
DROP_GROUP when the enable bit already reads clear at its check two cycles
after the last beat. A frame that
arrives while the disable is still completing may be discarded as well, so
software waits for GROUP_DISABLE_DONE before it enables the group again.
The wire format carries no run number, so a receiver cannot tell a frame
of the group's old run from one of its new run. To restart a group from a
new START_PSN, software disables it at the source first, waits for the
source's GROUP_DISABLE_DONE and for the network to deliver or drop the
frames already sent, and only then enables it again at the receivers. A
frame of the old run that arrives later is taken as a segment of the new
run, and one far beyond the window completes the PSNs up to the ring limit
as LOST. A frame already started on the MAC completes. A
frame has started once its first beat is offered with ``sal_mac_tvalid``,
and a frame whose beats still wait behind another frame is withdrawn. No
frame of the group starts after the cycle of the disable write's ``pready``.
A CONFIRM or SYNC of the group that is queued or waits for the MAC at the
source, or an ACK or NACK of the group that waits anywhere in a receiver, is
withdrawn at the disable and never sent, also when the group is enabled
again before the MAC would have taken it. A
receiver starts no payload or completion-record write of the group once the
enable bit is cleared. No read or write of the group starts later than the
cycle after the ``pready`` of the write that clears its enable bit, or than
the cycle after a read error takes effect. Writes already on the AXI bus
complete.
GROUP_DISABLE_DONE sets when the group has no read or write in
flight and its queued jobs have left the host DMA. A job that the scheduler
offered before the disable and the host DMA has not taken is withdrawn. At the source the writes
include the group's release record. A record that the DMA took no later than
the cycle of the disable's ``pready`` is written, and GROUP_DISABLE_DONE
stays clear until two cycles after its B response. A record not yet taken is
withdrawn at the disable and never written, and a disabled group writes no
release record, so no record of the old run is written once
GROUP_DISABLE_DONE is set. Enabling the group again
starts it from START_PSN (or in join mode) with every counter of its state
cleared.

An AXI error response stops only the affected group. It sets GROUP_ERROR,
raises the error interrupt, and drops that group's work as a disable would.
A stopped group still takes ACKs and writes its release records until it is
disabled. Its queued or waiting CONFIRMs and SYNCs are withdrawn, and it
sends no CONFIRM or SYNC until it is disabled and enabled again.
Software clears the condition by disabling and enabling the group.

Errors and their outcome
------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - received frame fails validation
     - dropped whole, one counter, in the order of the counter table
   * - DATA or REPAIR that finds fewer free receive-buffer slots than its
       payload needs
     - dropped, DROP_NO_BUFFER
   * - duplicate or old segment
     - discarded, DUPLICATE
   * - segment beyond the window
     - missing PSNs released by it and before the ring limit completed LOST,
       then checked against the ring limit
   * - segment at the consumer limit
     - refused, left missing, RING_FULL
   * - NACK or CONFIRM with an unaligned base
     - dropped, UNALIGNED
   * - NACK for a released PSN (source)
     - RELEASED_ERROR, error interrupt, CONFIRM with RELEASED; the group runs
       on
   * - NACK for a PSN not yet sent (source)
     - BEYOND_NEXT_ERROR, ignored
   * - ACK beyond the next PSN (source)
     - ACK_ERROR, error interrupt, ignored
   * - older ACK (source)
     - ACK_OLD, ignored
   * - NACK reaching the source while its CONFIRM queue is full (MAC
       stalled, or NACKs for many blocks at the wire rate)
     - dropped, DROP_NO_BUFFER. The receiver's range retries after
       RETRY_DELAY
   * - child ACK behind its stored ACK or beyond *h* + 1
     - ACK_IGNORED
   * - child frame from the wrong address
     - CHILD_BAD_IP, dropped
   * - AXI error response
     - AXI_ERROR (once per burst or write answered in error), GROUP_ERROR,
       error interrupt, that group stops. For a read, all of this takes
       effect two cycles after the first beat answered in error is taken,
       however long the job's other bursts take, and a frame of the group
       whose first beat has not been offered by then is never sent. For a
       write, the stop takes effect one cycle after the B response answered
       in error is taken. From then on no payload or completion-record write
       of the group is queued, so only write addresses queued before it can
       still start (at most two, waiting for ``awready``). The PSN whose
       write failed gets no completion record, nor does any PSN of the group
       whose record was not queued by then. The error interrupt follows two
       cycles after the response, and GROUP_ERROR sets once the tracker has
       stopped the group
   * - APB access to an unmapped address or a write to a read-only register
     - ``pslverr``, no effect

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - CONFIRM and REPAIR for the same block
     - the CONFIRM takes the next frame boundary ahead of data, so it
       normally leaves first. Their order is otherwise free
   * - timer cancel and expiry of one range in the same cycle
     - the cancel wins: no NACK
   * - REPAIR arriving in the cycle its range expires
     - the NACK is built from the bits missing after the repair. If none,
       no NACK
   * - CONFIRM and a new gap in the same block
     - both apply in arrival order; a new gap in a WAIT block re-arms it
   * - NACK and ACK of one group at the source
     - handled in arrival order. A NACK that follows an ACK is classified
       against the advanced cumulative ACK
   * - DOORBELL write and a scheduler pick
     - new data is eligible from the cycle after ``pready``
   * - APB write to an enabled group's configuration with frames in flight
     - frames that the transmitter accepted before the write's ``pready``
       keep the old values; later frames take the new ones. SEG_LEN is the
       exception: a segment's length and slots are fixed when the host DMA
       takes its job, so jobs taken before the write and up to two cycles
       after it keep the old length or are cut to their slots
   * - group disable with jobs queued or reads in flight
     - jobs discarded, reads drained, nothing of the old run sent
   * - disable or AXI error stop with a CONFIRM or SYNC of the group waiting
       for the MAC
     - withdrawn, never sent
   * - disable with a release record of the group not yet taken by the DMA
     - withdrawn, never written. One already taken is written, and
       GROUP_DISABLE_DONE waits for its B response
   * - placement done and a RELEASED CONFIRM for the same PSN
     - a received PSN is never made LOST; the PSN completes once
   * - APB read of a statistics counter in the cycle it counts
     - the read returns the value before or after the count; the order is
       free
   * - two events of one group in the tracker or aggregator
     - handled in arrival order; the second sees the result of the first
   * - segment and control frame in the tracker, of any groups
     - taken in the order the frame receiver queued them. A segment or SYNC
       that waits for a sweep holds every frame queued behind it, of every
       group, until it is taken. Expiries are ordered against frames only as
       the REPAIR row states

Budgets and default timing
--------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - clock
     - 96 MHz, 10.42 ns
   * - MAC bus
     - 128 bits at 96 MHz, 12.29 Gb/s against the 10 Gb/s line
   * - full segment on the wire
     - 4,096 + 64 + 24 = 4,184 bytes, 3.35 µs
   * - full segment on the bus
     - 260 beats, 2.71 µs; full segments arrive at most every 321 cycles
   * - line payload rate
     - 97.9 % of 10 Gb/s for full segments
   * - host reads
     - 16 x 256 B in flight covers 2 µs at 1.25 GB/s. One group holds at
       most 12 (3 KiB, 2.4 µs), and each of n groups with reads to issue at
       most ceil(12 / n)
   * - transmit buffer
     - 16 KiB in 16 slots of 1 KiB. A segment takes as many slots as its
       length needs (one to four, one for a length of 0), any free ones, so
       up to 16 segments of 1 KiB or less are fetched or wait ahead of the
       MAC
   * - segments sent
     - with every host read answered after 2 µs and parking off (PARK_LIMIT
       0), segments of 256 payload bytes or more leave at the line rate,
       from one group or from any number of groups of one segment length
   * - control frames received
     - at most one every 6.76 cycles (88 wire bytes at 13.02 bytes per
       cycle). The tracker and aggregator take one event every two cycles
   * - receive buffer
     - 16 KiB in 16 slots of 1 KiB. A DATA or REPAIR takes as many slots as
       the payload of its IP total length needs (one to four), any free
       ones, when its fourth beat arrives, and is dropped (DROP_NO_BUFFER) if
       fewer are free then. No beat is written past its slots
   * - segments received
     - with host memory that answers at once, segments of one length of 64
       payload bytes or more, and segments of 256 bytes or more in any mix
       of lengths, are taken back to back at the line rate. Shorter ones are
       partly dropped (DROP_NO_BUFFER), and so are segments of 64 to 255
       bytes that arrive while a full segment's placement holds its slots
   * - MAC stalled
     - while the MAC holds ``tready`` low, control frames that need an
       upstream frame queue and can be dropped (DROP_NO_BUFFER)
   * - out-of-window sweep
     - at most one LOST record every two cycles
   * - timer expiries
     - up to 128 in one slot at one every two cycles, so a drain may span
       three ticks. Later slots are read on time during a drain
   * - window
     - 512 PSNs, 1.71 ms at line rate, at least 449 PSNs after alignment
   * - idle
     - under 1 % of flop enables per cycle and at most one RAM access per µs

.. list-table:: Default timing parameters
   :header-rows: 1

   * - Register
     - Default
     - Rule
   * - SUPP_INTERVAL
     - 16 µs
     - SUPP_INTERVAL x deepest level at most 254 µs
   * - RETRY_DELAY
     - 80 µs
     - more than two holdoffs plus the repair round trip, at most 254 µs
   * - HOLDOFF
     - 24 µs
     - longer than the spread of NACKs that a CONFIRM can still stop
   * - ACK_INTERVAL
     - 256 µs
     - keeps keepalive ACKs within the control budget
   * - ACK_QUIET
     - 8 µs
     - the final ACK of a burst reaches the source well inside TAIL_INTERVAL
   * - MISSED_LIMIT
     - 4
     - a silent child is dropped well inside the window time
   * - TAIL_INTERVAL
     - 50 µs
     - doubles to 400 µs, or to 12.8 ms while only PARTIAL holds; runs only
       when no DATA can be sent
   * - PACE_RATE
     - 98.8 %
     - see below
   * - PARK_LIMIT
     - 2
     - one fetch overlaps one send

Pacer rule. The source's multicast stream and the ACKs and NACKs of an
aggregator's children share that aggregator's port, so the source must leave
room for them. An ACK costs 88 wire bytes. Each child sends about one ACK per
block of 64 segments. A group fed one segment at a time draws at most one
quiet-time or SYNC round of ACKs per ACK_INTERVAL and at most one interval
ACK, so a child sends at most two more ACKs per group per ACK_INTERVAL. NACKs
take under 0.5 % of the line at 1 % loss. With fan-out *F* and *G* active
groups, the fraction of the line for the source is

   P = 1 - F x (88 / (64 x 4,184) + 2 G x 88 / (ACK_INTERVAL x 1,250)) - 0.005

with ACK_INTERVAL in µs and 1,250 the line's bytes per µs. PACE_RATE is
P x (1,250 / 96) x 256, rounded to the nearest integer. For *F* = 8 and
*G* = 1 this gives 98.8 % (0x0CDD), the default. For *F* = 8 and *G* = 16 it
gives 92.2 % (0x0C01).
