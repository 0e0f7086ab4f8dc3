Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it, recomputed
its budgets and reported only faults they could show with a failing case. A
second reading of the plan added S1 to S6, and a reading of the protocol rules
against those cases added P1 to P5. Every row below changed the plan or the
specification, except where the fix column says otherwise.

The last column names the test, assertion or run that covers the row. A name
marked "planned" does not exist yet, and the row is open until it does. For
the top-level tests of rows S1 to P5 it also gives the result on the
current RTL. Every test of the column runs in Verilator and in the
simulator in ``make test``, but for ``top_repair`` and ``top_repair_full``,
which run in the simulator only. A test that fails is listed in the known issues
with its case in the failure notes.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A group streams at line rate and its cumulative ACK moves once per
       block (214 µs). A tail timer armed on "no ACK progress for 50 µs"
       fires four times per block and sends a full segment each time.
       Goodput drops to 87.7 % and repairs per lost PSN rise to about 1.4.
       Sixteen groups need more than the line for probes alone.
     - high
     - The tail timer runs only when no DATA can be sent, is restarted by
       DATA, and doubles up to eight times. Nodes send their ACK after a
       short quiet time following the last DATA.
     - ``repair_directed`` (tail timer runs only when no DATA can be sent,
       cancel by DATA, backoff); ``top_loss`` (tail loss repaired after the
       SYNC probe); ``top_stream_probes`` (no probe during or after a
       loss-free stream through three levels)
   * - R2
     - A receiver misses PSN 20, the cumulative ACK stays at 20 and the
       source sends up to 531. Blocks 0 and 8 share slot 0 of the per-block
       state, so the receiver discards 512 to 531 or corrupts block 0, and
       the source's repair state for PSN 20 is overwritten.
     - high
     - The window is aligned to 64-PSN blocks on both sides, costing up to
       63 PSNs.
     - ``top_window_wrap``; ``sched_directed`` (window rule across wrap from
       an unaligned cumulative ACK); ``window-prove`` (``in_window`` over the
       whole PSN space)
   * - R3
     - Group 3 has 16 reads in flight when it is disabled and enabled again.
       A new job on ARID 3 takes the old bursts and sends a valid PSN with
       the wrong payload. Clearing the read count also allows 32 reads in
       flight. An AXI error that stops a group does the same.
     - high
     - Jobs carry a group epoch. A canceled job keeps its buffer slot and
       read tags until every read has returned and is never sent. Disable
       completes only when no read is in flight. Receiver placement events
       carry the epoch too.
     - ``top_disable`` (disable and re-enable with reads in flight, and an
       AXI error); ``dma_source`` (close and reopen with reads in flight);
       ``top_disable_writes`` (a receiver group disabled and enabled again
       while its B responses are held); ``top_error_repair`` (a read error
       with REPAIR jobs in flight)
   * - R4
     - Leaf L1 misses PSN 100. Its aggregator is reset, rejoins at 140 and
       reports only its own progress (192). The source releases 100 to 191
       and L1 completes 100 as LOST although it never went silent.
     - high
     - After reset or enable every configured child is alive with an unknown
       ACK, and no ACK goes upstream until each has reported or timed out. A
       readmitted child's ACK behind the reported minimum counts as that
       minimum.
     - ``aggr_directed`` (a restart while a child misses a PSN);
       ``top_aggr_reset`` (an aggregator reset under traffic while its leaf
       misses a PSN)
   * - R5
     - A zero delay draw (2 % of draws at level 3) armed into the current
       slot, which was already read at this tick, and waited a full 256 µs
       turn, so over 1 % of single losses missed 100 µs.
     - medium
     - Arm into slot now + 1 + delay. SUPP_INTERVAL x deepest level and
       RETRY_DELAY are limited to 254 µs.
     - assertion in the timer wheel's checker; ``wheel`` (zero draw);
       ``top_repair`` (single losses at level 3 repaired within 100 µs)
   * - R6
     - With every slot filled, the multicast stream takes the whole line at
       every node, and aggregator ports also carry their children's ACKs and
       NACKs. Their switch queues fill, NACKs wait about 400 µs and both the
       latency and single-NACK targets fail.
     - high
     - A token-bucket pacer holds the source below the line. The
       specification gives the rule for PACE_RATE from fan-out and active
       groups.
     - ``frame_tx_source`` (pacer); the network model fails any test whose
       port queue overflows; ``top_ack_load`` (peak queue at the root's
       port with F = 8 and G = 16)
   * - R7
     - With shares 15 to 1, a repair of the light group waits up to 15 slots
       (50 µs) for its turn, so about 16 % of its single losses exceed
       100 µs.
     - medium
     - A group with a repair pending takes the next free slot ahead of
       share order, charged to its credit.
     - ``sched_shares`` and ``sched_directed`` (repair ahead of share order,
       long-run ratio); ``top_latency_shares`` (REPAIRs of a SHARE 1 group
       beside a SHARE 15 group leave within the frames already buffered)
   * - R8
     - Read-modify-write pipelines on single-port RAMs cannot issue every
       cycle, and a child table of one word per child needs eight reads per
       ACK, slower than minimum-size control frames.
     - medium
     - The tracker and aggregator issue one event every two cycles. The
       child table is one word per group.
     - ``tracker`` (back-to-back events); ``top_control_burst``
   * - R9
     - One time stamp per (group, block) either repairs a later PSN of the
       block twice or keeps earlier PSNs held forever while new forwards move
       the stamp, which absorbs retries after a lost repair.
     - low
     - Two bitmaps per entry, for the current and the previous holdoff
       epoch, so each PSN is held one to two holdoff times. One module
       serves the source holdoff and the NACK filter. RETRY_DELAY rises to
       80 µs.
     - ``common_held`` at epoch boundaries; ``top_loss`` (a lost repair
       followed by a lost confirm); ``top_lost_confirm`` (the same at a leaf
       of a tree while a sibling's NACKs for the block pass the same filter)
   * - R10
     - In join mode an old REPAIR could set the window base and open a gap of
       up to 511 PSNs of repairs or LOST records.
     - medium
     - Only DATA (or SYNC) sets the base in join mode.
     - ``tracker`` (join by DATA and SYNC, never by REPAIR); ``top_rejoin``
       (a leaf reset under traffic whose first frame after the enable is an
       old REPAIR)
   * - R11
     - A RELEASED CONFIRM and an ordinary CONFIRM for the same block merged in
       the queue and carried one flag.
     - low
     - CONFIRMs merge only when the RELEASED flag matches.
     - ``repair_directed`` (a NACK spanning released and live PSNs gives two
       CONFIRMs that never merge); ``top_released_nack`` (the same at the
       source build, with RELEASED_ERROR and the error interrupt)
   * - R12
     - Budget figures were off: full-segment slots come every 321 cycles,
       minimum control frames every 6.76 cycles, and the latency budget left
       out the segment time before a gap shows and the repair counted at
       ``tlast``.
     - low
     - Figures corrected.
     - budget table of the interface specification
   * - S1
     - A burst ends at PSN 99 and the root's ACK 100 to the source is lost.
       No ACK rule fires again, the REPAIR probe of PSN 99 is discarded as a
       duplicate everywhere, and the ring is never released. If the lost ACK
       would have reopened a closed window, the probe never even runs.
     - high
     - The tail probe is a SYNC, and every node repeats its ACK on SYNC. The
       tail timer also runs while the window is closed.
     - ``top_lost_final_ack`` (the final ACK of a burst lost, then every ACK
       lost while the source fills its window): passes
   * - S2
     - A REPAIR job for PSN 1150 waits behind other reads when ACK 1200
       releases entry 1150. Software refills the slot with PSN 1662 and the
       frame leaves as REPAIR 1150 with the new data, undetected.
     - high
     - The released PSN waits for every REPAIR being fetched or buffered.
       Pending repairs below the cumulative ACK are discarded.
     - ``repair_directed`` and ``repair_random`` (release hold). In every
       top-level test the reference model compares each REPAIR's payload with
       the ring contents of its PSN. ``top_release_hold`` directs this case:
       passes
   * - S3
     - A leaf paused at consumer PSN 1000 with a 512-entry ring is dropped
       by its parent. DATA 1512 passes the window check and overwrites the
       unread slot of PSN 1000 and its record.
     - high
     - The tracker refuses PSNs at or beyond consumer PSN + ring entries and
       leaves them missing. LOST records obey the same limit.
     - ``tracker`` (ring limit); ``top_ring_limit`` (this case, with the source
       running on past the limit): passes. The reference model fails any
       write to a ring slot whose record software has not consumed
   * - S4
     - A leaf's link is down for 3 ms. DATA 1895 arrives beyond its window
       and is dropped, no gap opens and no RELEASED CONFIRM ever comes, so the
       leaf never recovers and, in an aggregator, holds down the minimum.
     - high
     - A segment beyond the window proves that PSNs before floor64(p) - 448
       are released. They complete as LOST and the base moves there.
     - ``tracker`` (out-of-window sweep); ``top_long_outage`` (1.5 windows
       missed with 512 and with 4,096 ring entries): passes
   * - S5
     - The only receiver, the root, is reset for 5 ms. The source's window
       closes, and the root in join mode waits for DATA that the source
       cannot send.
     - high
     - The source's SYNC carries its next PSN and a joining node takes it as
       its base.
     - ``top_root_rejoin`` (root held in reset for 500 µs, more than three
       times the time the source takes to fill its window): passes
   * - S6
     - Sixteen groups at equal shares put 53.6 µs between segments of one
       group, over the 8 µs quiet time, so every child sends an ACK per
       segment: 16.8 % of the line against a 3.5 % budget.
     - high
     - DATA carries LAST when nothing more is queued, and the quiet-time ACK
       applies only after it. The pacer rule is recomputed from the
       resulting ACK rate.
     - ``top_multi_group_ack_rate`` (ACKs per group counted on the wire):
       passes, with at most 7 ACKs per group where 18 are allowed. The
       reference model checks the LAST flag of every DATA in every top-level
       test
   * - P1
     - A leaf with 512 ring entries whose software keeps up misses more than
       a window. Every later segment lies beyond its ring limit as well as
       beyond its window, and the ring limit was checked first, so each was
       refused without a sweep and the leaf never recovered. Sweeping all the
       way to floor64(p) - 448 instead would write LOST records past the ring
       limit whenever software is behind.
     - high
     - The window sweep runs before the ring-limit check and completes LOST
       only below the lesser of floor64(p) - 448 and the ring limit. A node
       whose software is behind sweeps again on later segments. No record is
       written at or beyond the ring limit.
     - ``top_long_outage``, ``top_ring_limit``: both pass. The reference
       model fails any record at or beyond the ring limit and any LOST record
       that no received frame proved released
   * - P2
     - A restarted child that reports an ACK behind its stored one was
       ignored and never readmitted. A readmitted child counted as the
       reported minimum while it still missed PSNs before it. An ACK beyond
       anything the node itself had seen was accepted, while the bound of the
       reported minimum plus 512 could refuse a valid one.
     - high
     - A child ACK is ignored only beyond the node's own h + 1 or behind a
       stored ACK that is known. A dropped child's stored ACK becomes
       unknown. A readmitted child counts once its ACK reaches the reported
       value, and ACKs carry PARTIAL until then. An upstream ACK never moves
       back.
     - ``top_readmit_tail`` and ``top_window_ahead`` pass (the latter after
       the fix of F3). ``top_subtree_readmit`` passes its readmission and
       repair checks but failed on a first ACK at enable (F7, F8). The
       reference model fails any ACK without PARTIAL beyond what every node
       of the subtree holds, and any ACK that moves back
   * - P3
     - After an outage longer than the window, a SYNC marked every PSN up to
       s - 1 as seen, past the eight blocks the tracker holds. With software
       paused, the NACKs and RELEASED CONFIRMs that followed completed LOST
       records at or beyond the ring limit.
     - high
     - SYNC s first sweeps as a segment at s - 1 would, then marks PSNs seen
       only up to the first of s - 1, floor64(b) + 511 and the ring limit
       less one. A RELEASED CONFIRM completes only PSNs before the ring limit.
     - ``top_sync_sweep``: passes
   * - P4
     - With one input dropped for good, PARTIAL kept the tail timer running
       on a fully acknowledged group whose interval went back to
       TAIL_INTERVAL, so the source sent a SYNC every 50 µs and every node
       answered it. After a readmission, the root's ACK that cleared PARTIAL
       equalled the cumulative ACK and was ignored as old, so the probes
       never stopped.
     - high
     - PARTIAL is taken from every root ACK in [c, n]. The interval doubles
       up to eight times TAIL_INTERVAL while PSNs are unacknowledged and up
       to 256 times while only PARTIAL keeps the timer running, a probe every
       12.8 ms at the default. It returns to TAIL_INTERVAL only when c equals
       n and PARTIAL is clear.
     - ``top_probe_idle``, ``top_readmit_tail``: both pass. With one leaf
       off for good and TAIL_INTERVAL at 1 µs, the gaps between probes
       doubled up to 256 µs and stayed there
   * - P5
     - A group fed one segment at a time sent every DATA with LAST, so every
       child sent a quiet-time ACK per segment and every SYNC round added one
       more. The pacer rule allowed one keepalive per group per ACK_INTERVAL.
     - medium
     - DATA carries LAST only when nothing more is queued and no LAST DATA or
       SYNC of the group left within ACK_INTERVAL. The tail timer fires
       TAIL_INTERVAL after the last DATA and, unless that DATA carried LAST,
       no sooner than ACK_INTERVAL after the last LAST DATA or SYNC. The
       pacer rule counts two ACKs per group per ACK_INTERVAL, which gives
       98.8 % for F = 8 and G = 1 and 92.2 % for G = 16.
     - The reference model checks LAST and the probe spacing on every source
       frame of every top-level test; ``top_multi_group_ack_rate``,
       ``top_lost_final_ack``: both pass, and no source frame broke either
       rule in the runs of these tests

Review of the ready-path change
-------------------------------

Taking every FIFO's input ready from its own count moved the timing of the
whole block by a cycle here and there. The runs that followed, and a
gate-level run from unknown state, found the faults below. Each was fixed in
the RTL or the specification, and the column names its test.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A frame sent just before a group closes at the source reaches a
       receiver after the group reopened at a new PSN. The receiver takes
       it as a segment millions of PSNs ahead, sweeps to the ring limit,
       and sweeps again for the same segment whenever software consumes the
       LOST records, at the head of the queue that every group shares.
     - high
     - A segment or SYNC beyond the window sweeps once and then goes on to
       the ring check. Software restarts a group at the receivers only after
       its old run has left the network, since the wire carries no run
       number.
     - ``top_disable``: passes; ``tracker`` (case ``sweep_once``)
   * - T2
     - A segment checked while its group was enabled waits in the segment
       queue across a close and reopen, and is then taken as data of the
       new run.
     - medium
     - Every segment carries its group's epoch from the header check, and
       one of an older epoch is freed.
     - ``tracker`` (case ``stale_segment``)
   * - T3
     - With the sweep-once rule, a segment or SYNC that waited behind
       another group's sweep was sent on without a sweep of its own, so a
       segment below the ring limit was refused.
     - medium
     - The tracker marks an event as swept only when its own sweep started,
       and counts it beyond the window once.
     - ``tracker_sweep_queued``: passes
   * - T4
     - Started from unknown state, both netlists drive ``sal_mac_tlast``
       (and the receiver ``sal_mem_wlast``) unknown while their valid is low,
       because the FIFOs that hold them are not reset.
     - low
     - TLAST and WLAST are gated with their valid, and the bound checkers
       assert that each is low while its valid is low.
     - ``make gls`` reset bench: passes


Review of release 1.0
---------------------

Both builds of release 1.0 were run against the specification, and each
fault below was traced to its cause. The fix was applied wherever the cause
occurred, and each row names the test that failed before the fix and passes
after it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A segment beyond the window starts a sweep, a second DATA of the
       group queues behind it and a SYNC arrives during the sweep. The
       tracker took the SYNC first, because it ordered its queues by the
       cycle each head became eligible, and the SYNC's sweep completed the
       received second DATA as LOST.
     - high
     - Segments and control frames are taken in the order the frame
       receiver queued them, by a count of segments stamped on each control
       event. Row E3 made it a count of every frame queued for the tracker.
     - ``tracker_arrival_order``; ``top_sweep_order``
   * - D2
     - During a sweep the LOST records' done events arrived faster than the
       tracker took them, its done queue of eight overflowed and dropped the
       completion of a placed segment, and the base stopped for good.
     - high
     - A job counts as outstanding until its done event leaves the done
       queue, and the checker asserts that no push is refused.
     - ``tracker_done_flood``; ``top_sweep_order``
   * - D3
     - A CONFIRM or SYNC waiting behind a stalled MAC was sent after its
       group's disable, after its AXI error stop, or in the group's next run
       with the old run's PSN.
     - high
     - Queued entries are marked dead at an open, close or error stop, the
       output register is withdrawn, a blocked flag masks the group until it
       is opened, and a SYNC chosen in the event cycle is not loaded.
     - ``repair_directed``; ``top_stale_control``
   * - D4
     - GROUP_DISABLE_DONE set while a release record of the disabled group
       was still to be written, so the old run's record landed after the
       group was enabled again.
     - high
     - The release writer reports records in flight per group, the
       scheduler holds GROUP_DISABLE_DONE clear meanwhile, and a record not
       yet taken is withdrawn at the disable.
     - ``repair_release_writer``, ``repair_directed``;
       ``top_disable_release``
   * - D5
     - A payload write answered in error still got an OK completion record,
       and other queued writes of the group started up to 70 cycles later.
     - high
     - A write error stops the group one cycle after its response, makes
       its queued entries stale and writes no record for the failed job.
     - ``dma_receiver``; ``top_write_error``
   * - D6
     - A SYNC of a group's old run waiting in the tracker's control queue
       across a disable and enable was applied to the new run.
     - high
     - Control events carry the group's epoch, and an old one is taken with
       no effect.
     - ``tracker_stale_control``; ``top_reopen_sync``
   * - D7
     - A group whose host reads took 30,000 cycles took all 16 read tags,
       and another group sent 2 DATA in that time.
     - high
     - A group that holds a tag takes another only while more than four
       are free, and reads issue by slot age. Row E2 replaced the tag rule.
     - ``dma_source``; ``top_slow_group``
   * - D8
     - Segments under 1 KiB get at most four reads in flight, because the
       transmit buffer holds four segments, so DATA of 256 bytes reach
       about 40 % of the line rate with 2 µs of memory latency.
     - medium
     - The transmit buffer holds sixteen 1 KiB slots, and a segment takes
       one, two or four aligned slots by its length. The change had its own
       review (below). Row E1 replaced the aligned blocks with lists of any
       free slots.
     - ``dma_source``; ``top_read_depth``
   * - D9
     - Two complete slots of one group were retired lowest slot first, so
       two DATA of the group left out of PSN order.
     - medium
     - A complete slot waits while an older slot of its group is still
       fetching.
     - ``dma_source``; ``top_data_order``
   * - D10
     - The receiver's transmitter never got a stop, and the aggregator kept
       a closed group's ACK in its output register, so it was sent after the
       disable.
     - medium
     - The close pulse stops the receiver's transmitter, and the aggregator
       withdraws and drops the closed group's frames and queued NACKs.
     - ``aggr_directed``; ``top_disable_queued_ack``
   * - D11
     - A child ACK right behind a burst of DATA was judged against an *h*
       that the tracker had not yet raised, and ignored.
     - medium
     - A child ACK beyond *h* + 1 waits until the tracker has taken every
       segment queued before it. Row E3 made it wait for every frame queued
       for the tracker.
     - ``aggr_directed``, ``tracker_seg_count``; ``top_ack_after_burst``
   * - D12
     - AXI_ERROR counted once per failed placement instead of once per
       write answered in error.
     - low
     - The placement unit counts every error response.
     - ``dma_receiver``; ``top_write_error``
   * - D13
     - ``a_data_last`` compared LAST with the DOORBELL of the cycle after
       the scheduler's decision and failed on a legal DOORBELL write.
     - low
     - The checker compares with the producer PSN of the decide cycle.
     - ``sched_directed``; ``top_doorbell_last``
   * - D14
     - With the NACK path full behind a long MAC stall, the wheel held its
       pointer, its lag passed a whole turn and ``a_lag_bounded`` failed.
       Arms made during the lag would have fired early.
     - medium
     - The pointer follows the ticks, due ranges are kept in a word and
       drained when the tracker takes expiries again, and each range keeps
       the slot of its last arm.
     - ``wheel_stall``; ``top_mac_stall``
   * - D15
     - The constraints set port delays only, so ports were timed with ideal
       input transitions and no output load.
     - low
     - Every input is driven by ``sg13g2_buf_4`` and every output carries
       four of its input pins.
     - ``make synth``, ``make layout``

Review of the buffer change
---------------------------

The change of both buffers from four 4 KiB slots to sixteen 1 KiB slots was
reviewed from the requirements, the specification and the design notes
alone, before sign-off. The reviewer worked the cases below through the
plan. The plan was already built when the review came back, so the last
column also names what covers the row on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Slow groups hold one-slot jobs in every quad (PARK_LIMIT 2, four
       groups whose reads take 50 µs, picks interleaved with a fast group),
       so a 4 KiB job finds no free quad although twelve slots are free.
       It waits at the head for the slow reads, and every job behind it
       waits too, repairs included.
     - high
     - Fixed by row E1: a block is any free slots, listed in its entry, and
       a group is picked only when its segment has room that no host read
       holds.
     - ``top_slow_quads``; ``dma_source_scatter``
   * - B2
     - The frame receiver's segment queue held four entries while sixteen
       segments can hold receive blocks, so a fifth good segment behind a
       sweep would be refused and its block lost.
     - high
     - The segment queue holds 16 entries, one per slot.
     - ``a_no_push_when_full`` of the FIFO checker; ``frame_rx_receiver``;
       ``top_rx_mix``, ``top_rx_run``
   * - B3
     - A frame whose length field claims less than its payload takes a
       small block and writes the rest of its payload into the next
       blocks.
     - high
     - The block size comes from the IP total length, and no beat is
       written past the block.
     - ``a_write_in_block``; ``frame_rx_receiver`` (a 3 KiB frame that
       claims 64 bytes)
   * - B4
     - A REPAIR waiting for its block is neither fetched nor in the buffer,
       so the plan's released PSN could pass it.
     - high
     - Already held by design: the scheduler's offered REPAIR is one of the
       release terms. The specification now says so.
     - ``release-holds`` (formal); ``a_released_behind_fetch``
   * - B5
     - 64-byte segments right behind a 4 KiB segment find no receive block
       while the full segment's 256 write beats go out ahead of theirs, so
       "any mix of lengths" fails below 256 bytes.
     - medium
     - Confirmed: one full and one 64-byte group at shares 1 and 15 lost 24
       of 400 segments, 128 bytes 3, 256 bytes none. The specification now
       promises a mix from 256 bytes and a single length from 64 bytes.
     - ``top_rx_mix``; ``top_rx_run`` (runs of 256 bytes)
   * - B6
     - The line-rate figure for short segments holds only with parking
       off, since a lone group parks at PARK_LIMIT jobs waiting for data.
     - medium
     - The figure now names PARK_LIMIT 0.
     - ``top_read_depth`` (PARK_LIMIT 0)
   * - B7
     - A job of a disabled group that waits at the head for its block keeps
       GROUP_DISABLE_DONE clear behind a stalled MAC, and then takes a block
       only to be dropped as stale.
     - medium
     - Fixed by row E1: an offered job whose group is closed or stopped is
       withdrawn.
     - ``top_disable_offered``; ``sched_withdraw``
   * - B8
     - With sixteen jobs, four groups holding one read each can take the
       last four reads, so "a group with none can always start one" is false.
     - medium
     - The specification said a group with none starts one whenever a read
       is free. Row E2 replaced the rule so that every active group keeps a
       read.
     - ``top_buffer_mix``; ``top_slow_reads``
   * - B9
     - A SEG_LEN write to an enabled group cannot apply to a job already
       sitting in a smaller block, so the rule for configuration writes was
       ambiguous.
     - medium
     - The specification fixes SEG_LEN when the host DMA takes the job.
     - none; the specification's rule
   * - B10
     - Text still counted four receive slots and fewer than 16 queued
       segments.
     - low
     - Corrected.
     - none


Review of the last repairs
--------------------------

Both builds were run against the requirements and the specification after
the repairs above. The faults below came from causes that earlier rows had
mended only in the case shown, and each was mended wherever its cause
occurred. Each row names the test that failed before the fix and passes
after it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Four slow groups each hold a one-slot job in a different quad. A
       4 KiB job of another group finds no aligned quad although twelve
       slots are free, waits at the head, and the DATA and REPAIR behind it
       wait 3,400 to 4,000 cycles for the slow reads. A job offered before
       its group's disable waits the same way and holds
       GROUP_DISABLE_DONE clear.
     - high
     - A block is any free slots, listed in the entry of its first slot,
       and both buffers map block addresses through the list. A group is
       eligible only while its segment fits in slots that are free or held
       by jobs whose reads have all returned, so a job waits only for
       frames on their way to the MAC. An offered job is withdrawn when its
       group is closed or stopped.
     - ``top_slow_quads``, ``top_disable_offered``; ``dma_source_scatter``,
       ``sched_room``, ``sched_withdraw``
   * - E2
     - Group 4 holds 12 reads and groups 7 to 10 one each, all waiting 30,000
       cycles on host memory, so group 11 sends 0 to 4 DATA in 29,000
       cycles.
     - high
     - Every active group keeps a read: a holder takes another only below
       ceil(12 / n) for n groups with reads to issue and while more reads
       are free than active groups hold none. A group with a job waiting
       on host data leaves the transmit-buffer block of every active group
       without one. Both reserves grew for groups that turn active later
       (E10).
     - ``top_slow_reads``; ``top_slow_reads_half``; ``dma_source_share``;
       ``a_holder_leaves_waiting_tags``
   * - E3
     - A child ACK right behind a SYNC is judged against the *h* of before
       the SYNC and ignored (ACK_IGNORED), 3 to 13 times in 24 rounds.
     - high
     - Control events carry the count of every frame queued for the
       tracker, CONFIRMs and SYNCs included, and a child ACK waits for all
       of them. A joining group's ACK also waits for the group's base.
     - ``top_sync_ack``; ``tracker_sync_count``, ``aggr_directed``
   * - E4
     - An old run's SYNC queued behind another group's sweep is applied after
       16 restarts, because the 4-bit epoch wraps, and sweeps the new run.
       A source job that waits through 16 restarts is sent in the new run.
     - high
     - Every place that holds an item with a group's epoch keeps a stale
       mark set at the first epoch step, in both builds.
     - ``top_epoch_wrap``, ``top_epoch_acks``, ``top_epoch_wrap_source``;
       ``tracker_epoch_wrap``, ``tracker_lost_wrap``, ``tracker_place_wrap``,
       ``dma_source_epoch_wrap``, ``dma_receiver``, ``aggr_directed``
   * - E5
     - ``top_backpressure`` accepted and counted receiver drops for want of
       a receive block, where release 1.0 expected none.
     - medium
     - The original check is back. With lists the receiver drops nothing
       in that test.
     - ``top_backpressure``
   * - E6
     - A receiver's own NACK that waits in the tracker's NACK queue while
       the upstream NACK queue is full leaves upstream in the group's next
       run when the group is disabled and enabled again meanwhile.
     - medium
     - The tracker's NACK queue marks its entries stale, drops a stale head
       without offering it and withdraws an offered one when it goes stale.
     - ``tracker_nack_wrap``; ``top_reopen_own_nack`` (passed before the
       fix, as its NACK waited elsewhere)
   * - E7
     - The receiver's stale marks followed the tracker epoch, which steps
       when the close is handled in the tracker pipeline, five or more
       cycles after the enable falls. A group enabled again within that
       time took an old child ACK and an old placement job as live.
     - medium
     - A run count per group steps in the cycle after the enable falls, and
       every stale mark compares against it. The tracker's epoch takes the
       run count when it handles the close, and no own ACK leaves while a
       close waits.
     - ``tracker_reopen``; ``top_reopen_quick`` (passed before the fix)
   * - E8
     - At the source an ACK or NACK waiting in the up queue or the repair
       engine's first stage across a disable acted in the group's next run.
       An old ACK moved the new run's cumulative ACK beyond what the
       receivers had.
     - high
     - The source's up queue and the repair engine's first stage mark an
       event stale once its group reads disabled, and a stale event counts
       only in its receive counter.
     - ``top_reopen_source_ack``; ``frame_rx_source``, ``repair_directed``
   * - E9
     - A child report of an old run from a wrong address counted
       CHILD_BAD_IP.
     - low
     - An old-run report counts nothing at the aggregator.
     - ``aggr_directed``
   * - E10
     - Group 4 takes 12 reads and groups 7 to 10 one each just before host
       memory slows down to 30,000 cycles for all five, and group 11, idle
       until then, issues no read for 27,000 cycles after its DOORBELL.
       Groups 1 and 2 hold all 16 transmit-buffer slots in four jobs whose
       reads take 4,800 cycles, and a REPAIR and another group's DATA wait
       9,600 cycles for them.
     - high
     - Groups with reads in flight leave four free reads beyond the groups
       holding none that could use one. Every take of transmit-buffer slots
       leaves one full block, beyond the blocks of active groups without a
       job waiting for a group with one, until a host read has waited 513 to
       770 cycles (which groups may then take the last block is row E11).
     - ``top_late_reads``, ``top_late_slots``, ``top_slow_reads``;
       ``dma_source_late``; ``a_holder_leaves_waiting_tags``,
       ``a_room_follows_slots``, ``a_slow_after_budget``,
       ``a_slow_when_late``
   * - E11
     - The reserves of row E10 kept a group of 4 KiB segments out for good
       beside groups of 256-byte segments that took the open slots one at a
       time, kept a group that had streamed just before the slowdown from
       the last block until the slow reads returned, and left nine of
       sixteen reads unused with eight groups of 4 KiB segments at 2 µs of
       memory latency (53.5 % of the bus against 80.9 % for the line).
     - high
     - A group at its credit cap with no room and no job waiting claims the
       buffer, and every other take leaves the claimant's block and reserve
       open. While a read is slow, the last block goes to groups that are
       not slow and either had a read back within the budget since the
       slowdown or were not active ever since a slow read's AR, and only
       such groups claim. A claim lapses after 2,047 cycles. Holders leave
       four reads beyond the groups with reads to issue or active with
       room, and fast groups may take those four too.
     - ``top_claim_room``, ``top_late_again``, ``top_read_groups_8``,
       ``top_read_groups_16``, ``top_late_random``; ``dma_source_claim``,
       ``dma_source_late``, ``sched_random``; ``a_room_follows_slots``,
       ``a_holder_leaves_waiting_tags``, ``a_owed``

