Test plan
=========

Cover points
------------

Line and branch coverage shows that every statement of the RTL ran, but not
that the cases which are easy to miss happened: two requests meeting in one
cycle, a queue or pipeline holding an event back, a limit reached, and each
outcome of the specification's error table. The cover points below name those
cases. Each unit has a cover module in ``dv/checkers``, bound to the unit's
module beside its checker, that reads the unit's ports and internal signals.
Every point is a ``cover property`` named ``c_<case>`` and is disabled while
the unit is in reset.

The points are counted in the Verilator runs of the unit and top-level
tests. The simulator runs the same tests with the same cover modules bound,
but its runs are not counted.

Counting and checking
---------------------

Every Verilator bench is built with user coverage, so each run counts the hits
of every point. The configuration that keeps line and branch coverage to the
RTL turns coverage off for ``dv/*``. We checked that Verilator 5.052 still
counts the cover properties of those files, so line and branch figures are
taken over ``rtl/`` only while the cover points are counted as well.

``make coverage`` merges the runs of the passing unit tests, and the coverage
report lists every point of the table with its hit count, summed over the
instances of the unit (the DMA and frame benches hold both builds). The report
reads the table from this document, so a point is added to the plan by adding
its row here:

- A point of the table that is missing from the coverage data fails the report
  in every mode, because the check could not run.
- With ``--enforce`` (``make coverage-check`` in CI), a point of the table that
  was never hit fails the report, as a line or branch figure under the target
  does.
- A point that the unit tests cannot reach is marked "not reached" in the
  table, with its reason, and has a row ``cover | unit.c_case | reason`` in
  the coverage waiver list. A waived point that is hit fails the report, so
  the waiver is removed once a test reaches it.

The target for lines and branches is 90 % each, and every point of the table
must be hit or waived.

Results
-------

The figures below come from ``make ci`` on a clean clone, over the 49 unit
tests and the 76 top-level tests that ran in Verilator and passed.
``top_repair`` and ``top_repair_full`` run in the simulator only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - RTL lines
     - 1,967 of 2,040 (96.4 %)
     - 90 %
   * - RTL branches
     - 7,463 of 7,807 (95.6 %)
     - 90 %
   * - Cover points
     - 121 of 122 hit, 1 waived
     - every point hit or waived

One point is waived:

- ``repair.c_release_held_by_pop`` cannot occur. An ACK of a group waits
  while that group's pop is in stage 3 or 4, so the popped PSN is never
  behind the cumulative ACK that the release compares it with. The assertion
  ``a_pop_not_behind_cumack`` in the repair checker holds this, and a
  directed case of ``repair_directed`` sends the ACK at every offset around
  a pop.

Points
------

The rule column names a row of the design review, or a case of the
specification's sections Errors and their outcome and Requests that meet.
The test column names the unit tests that hit the point in the last run.

.. list-table::
   :header-rows: 1
   :widths: 22 8 38 17 15

   * - Point
     - Unit
     - Case
     - Row or rule
     - Test
   * - ``c_same_group_stall``
     - tracker
     - A segment waits at its queue head while an event of its own group is in the pipeline
     - R8; Requests that meet (two events of one group)
     - ``tracker``, ``tracker_pipeline_gaps``
   * - ``c_slipped_issue``
     - tracker
     - An issue meets the state RAM write back and slips by one cycle
     - R8
     - ``tracker``, ``tracker_pipeline_gaps``
   * - ``c_back_to_back_issue``
     - tracker
     - Events issue in consecutive cycles, which only events of different groups can do
     - R8
     - ``tracker``, ``tracker_pipeline_gaps``
   * - ``c_segment_meets_expiry``
     - tracker
     - A segment and an expiry arrive in the same cycle, and the segment goes first
     - Requests that meet (REPAIR arriving as its range expires)
     - ``tracker``
   * - ``c_segment_waits_sweep``
     - tracker
     - A segment beyond the window starts the out-of-window sweep and waits at its queue head
     - S4, P1
     - ``tracker``
   * - ``c_control_waits_sweep``
     - tracker
     - A SYNC beyond the window waits for its sweep
     - P3
     - ``tracker``
   * - ``c_sweep_step``
     - tracker
     - The sweep issues one of its block events
     - S4, P1
     - ``tracker``
   * - ``c_sweep_marks_lost``
     - tracker
     - A sweep event completes missing PSNs as LOST
     - S4; Errors (segment beyond the window)
     - ``tracker``
   * - ``c_segment_resumed``
     - tracker
     - A segment that waited for a sweep is classified again and retires
     - S4
     - ``tracker``
   * - ``c_ring_limit_refusal``
     - tracker
     - A segment at or beyond the ring limit is refused and counted RING_FULL
     - S3, P1; Errors (segment at the consumer limit)
     - ``tracker``
   * - ``c_released_confirm_lost``
     - tracker
     - A CONFIRM with RELEASED completes missing PSNs as LOST
     - P3; Requests that meet (placement done and a RELEASED CONFIRM)
     - ``tracker``, ``tracker_pipeline_gaps``
   * - ``c_expiry_nack``
     - tracker
     - An expiry of a WAIT range sends a NACK
     - R5
     - ``tracker``, ``tracker_pipeline_gaps``
   * - ``c_duplicate_segment``
     - tracker
     - A segment for a PSN already received is discarded as DUPLICATE
     - Errors and their outcome (duplicate or old segment)
     - ``tracker``
   * - ``c_stale_segment``
     - tracker
     - A segment marked stale by an epoch step is taken with no effect
     - E4
     - ``tracker``
   * - ``c_stale_control``
     - tracker
     - A control event marked stale by an epoch step is taken with no effect
     - E4
     - ``tracker_epoch_wrap``, ``tracker_stale_control``
   * - ``c_stale_done``
     - tracker
     - A placement done marked stale is taken with no effect
     - E4
     - ``tracker``
   * - ``c_place_drop_marked``
     - tracker
     - A placement job whose epoch has come round to its group's again is dropped by its mark
     - E4
     - ``tracker_place_wrap``
   * - ``c_lost_retire_marked``
     - tracker
     - A LOST job whose epoch has come round to its group's again is retired by its mark
     - E4
     - ``tracker_lost_wrap``
   * - ``c_tick_during_drain``
     - wheel
     - A tick arrives while a slot is still being drained
     - R5
     - ``wheel``, ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_drain_across_ticks``
     - wheel
     - A tick is counted while ranges are due and the tracker holds an expiry back
     - R5, D14
     - ``wheel``, ``wheel_lag``, ``wheel_lag_busy``, ``wheel_stall``
   * - ``c_advance_starved``
     - wheel
     - A command holds the pointer back, and the pointer then goes ahead of the next command
     - R5
     - ``wheel``, ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_arm_next_slot``
     - wheel
     - A zero delay draw arms slot now + 1
     - R5
     - ``wheel``, ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_arm_shared_slot``
     - wheel
     - An arm writes into a slot that already holds other ranges
     - R5
     - ``wheel``, ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_cancel_meets_drain``
     - wheel
     - A cancel names a range of the slot being drained
     - Requests that meet (timer cancel and expiry)
     - ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_cancel_meets_expiry``
     - wheel
     - A cancel names the range whose expiry is being offered
     - Requests that meet (timer cancel and expiry)
     - ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_expiry_held``
     - wheel
     - An expiry is offered and the tracker does not take it
     - R8
     - ``wheel``, ``wheel_lag``, ``wheel_lag_busy``
   * - ``c_gate_held_child_ack``
     - aggr
     - A child ACK arrives while the restart gate of its group is held
     - R4
     - ``aggr_directed``, ``aggr_random``
   * - ``c_gate_held_own_ack``
     - aggr
     - The node's own ACK arrives while the restart gate is held
     - R4
     - ``aggr_directed``, ``aggr_random``
   * - ``c_gate_expired``
     - aggr
     - The restart gate times out and drops the children that never reported
     - R4
     - ``aggr_directed``, ``aggr_random``
   * - ``c_child_drop``
     - aggr
     - A silent child is dropped
     - R4, P2
     - ``aggr_directed``, ``aggr_random``
   * - ``c_readmit_partial``
     - aggr
     - A dropped child is readmitted by an ACK that carries PARTIAL
     - P2, P4
     - ``aggr_directed``
   * - ``c_readmit_behind_reported``
     - aggr
     - A child is readmitted behind the reported minimum
     - R4, P2
     - ``aggr_directed``, ``aggr_random``
   * - ``c_ack_up_partial``
     - aggr
     - An upstream ACK carries PARTIAL
     - P2, P4
     - ``aggr_directed``, ``aggr_random``
   * - ``c_nack_absorbed``
     - aggr
     - A NACK is absorbed by the NACK filter
     - R9
     - ``aggr_directed``, ``aggr_random``
   * - ``c_nack_forward_held``
     - aggr
     - A forwarded NACK waits for the transmitter
     - R6
     - ``aggr_directed``, ``aggr_random``
   * - ``c_child_ack_waits``
     - aggr
     - A child ACK beyond *h* + 1 waits for the frames queued for the tracker before it
     - D11, E3; Requests that meet (two events of one group)
     - ``aggr_directed``
   * - ``c_close_withdraws_frame``
     - aggr
     - A close withdraws the group's ACK or NACK from the output register
     - D10
     - ``aggr_directed``
   * - ``c_close_drops_queued_nack``
     - aggr
     - A close drops a NACK of the group queued behind the filter
     - D10
     - ``aggr_directed``
   * - ``c_child_ack_waits_for_base``
     - aggr
     - A child ACK that finds a joining group without a base waits for the frames queued before it
     - E3
     - ``aggr_directed``
   * - ``c_old_child_report_dropped``
     - aggr
     - A child ACK or NACK queued before an epoch step of its group is dropped at the address stage
     - E4; Reset, initialisation and group disable
     - ``aggr_directed``
   * - ``c_confirm_merge``
     - repair
     - A CONFIRM merges into a queued CONFIRM with the same RELEASED flag
     - R11; Requests that meet (CONFIRM and REPAIR for the same block)
     - ``repair_directed``, ``repair_random``
   * - ``c_released_confirm``
     - repair
     - A CONFIRM with RELEASED is queued
     - R11; Errors (NACK for a released PSN)
     - ``repair_directed``, ``repair_random``
   * - ``c_nack_released_and_live``
     - repair
     - One NACK names both released and live PSNs
     - R11
     - ``repair_directed``, ``repair_random``
   * - ``c_repair_holdoff``
     - repair
     - The holdoff keeps a repeated NACK from sending a second REPAIR
     - R9
     - ``repair_directed``, ``repair_random``
   * - ``c_release_held_by_fetch``
     - repair
     - The released PSN is held back by a REPAIR being fetched or buffered
     - S2
     - ``repair_directed``, ``repair_random``
   * - ``c_release_held_by_pop``
     - repair
     - The released PSN is held back by a REPAIR just popped for the scheduler
     - S2
     - Cannot occur (waived, see above).
   * - ``c_release_record_stalled``
     - repair
     - A release record waits for the DMA
     - S2
     - ``repair_directed``, ``repair_random``
   * - ``c_tail_probe``
     - repair
     - The tail timer sends a SYNC probe
     - R1, S1
     - ``repair_directed``, ``repair_random``
   * - ``c_tail_backoff_max``
     - repair
     - The tail timer expires with its back-off already at its maximum
     - R1, P4
     - ``repair_directed``
   * - ``c_ack_beyond_next``
     - repair
     - An ACK beyond the next PSN is counted ACK_ERROR
     - Errors and their outcome (ACK beyond the next PSN)
     - ``repair_directed``, ``repair_random``
   * - ``c_unaligned_nack``
     - repair
     - A NACK with an unaligned base is counted UNALIGNED
     - Errors and their outcome (NACK or CONFIRM with an unaligned base)
     - ``repair_directed``, ``repair_random``
   * - ``c_repair_ahead_of_data``
     - sched
     - A group with a repair pending wins while data groups are eligible
     - R7
     - ``sched_directed``, ``sched_random``
   * - ``c_pick_aborted``
     - sched
     - A group event between the snapshot and the decision throws the pick away
     - Requests that meet (group disable with jobs queued)
     - ``sched_directed``, ``sched_random``
   * - ``c_repair_pop_dropped``
     - sched
     - A repair pop is dropped because its group was closed or stopped, or nothing was found
     - R3
     - ``sched_random``
   * - ``c_job_offer_held``
     - sched
     - A job is offered and the DMA is not ready
     - R6
     - ``sched_directed``, ``sched_random``, ``sched_shares``
   * - ``c_job_last``
     - sched
     - A job leaves with LAST
     - S6, P5
     - ``sched_directed``, ``sched_random``
   * - ``c_group_parked``
     - sched
     - An enabled group is parked at its limit of jobs in flight
     - R7
     - ``sched_directed``, ``sched_random``
   * - ``c_parked_beside_eligible``
     - sched
     - A parked group waits while another group is eligible
     - R7
     - ``sched_directed``, ``sched_random``
   * - ``c_error_stops_group``
     - sched
     - An AXI error stops one group
     - R3; Errors (AXI error response)
     - ``sched_directed``, ``sched_random``
   * - ``c_stopped_beside_running``
     - sched
     - A group stopped by an error waits while another group runs on
     - R3; Errors (AXI error response)
     - ``sched_random``
   * - ``c_passed_over_for_room``
     - sched
     - A group with work is passed over because its segment has no room
     - E1
     - ``sched_room``, ``sched_random``
   * - ``c_room_credit_capped``
     - sched
     - A group passed over for room stops gaining credit at twice the last pick's total
     - E1
     - ``sched_room``, ``sched_random``
   * - ``c_owed_without_room``
     - sched
     - A group passed over for room holds credit at its cap and is reported owed
     - E1
     - ``sched_room``, ``sched_random``
   * - ``c_offer_withdrawn``
     - sched
     - An offered DATA job is withdrawn at its group's close or error
     - E1, B7
     - ``sched_withdraw``, ``sched_random``, ``sched_directed``
   * - ``c_repair_offer_withdrawn``
     - sched
     - An offered REPAIR job is withdrawn at its group's close or error
     - E1, B7
     - ``sched_withdraw``, ``sched_random``
   * - ``c_found_pop_dropped``
     - sched
     - A repair pop that found a PSN is dropped because its group was closed or stopped
     - E4
     - ``sched_withdraw``, ``sched_random``
   * - ``c_stale_job_cut``
     - dma
     - A job of an old epoch stops reading after some of its bursts were issued
     - R3
     - ``dma_source``
   * - ``c_stale_job_retired``
     - dma
     - A canceled job holds its slot until its reads return and then retires
     - R3; Requests that meet (group disable with reads in flight)
     - ``dma_source``
   * - ``c_stale_segment_dropped``
     - dma
     - A segment of an old epoch is dropped at the queue head and never sent
     - R3
     - ``dma_source``
   * - ``c_error_beat``
     - dma
     - A read beat returns an error response
     - R3; Errors (AXI error response)
     - ``dma_source``
   * - ``c_error_job_cut``
     - dma
     - A job with a failed burst stops reading
     - R3; Errors (AXI error response)
     - ``dma_source``
   * - ``c_error_reported``
     - dma
     - The read error is reported for its group
     - Errors and their outcome (AXI error response)
     - ``dma_source``
   * - ``c_tags_exhausted``
     - dma
     - A burst waits because every read tag is in flight
     - R3
     - ``dma_source``
   * - ``c_job_held``
     - dma
     - The scheduler offers a job that the DMA cannot take yet
     - R6
     - ``dma_source``
   * - ``c_job_waits_for_room``
     - dma
     - The offered job waits for its count of slots
     - Budgets (transmit buffer)
     - ``dma_source``, ``dma_source_share``
   * - ``c_block_scattered``
     - dma
     - A block's slots are not neighbours
     - Budgets (transmit buffer)
     - ``dma_source``, ``dma_source_scatter``
   * - ``c_four_slots_among_slow_singles``
     - dma
     - A four-slot job is taken while one-slot jobs waiting on host memory sit in every run of four slots
     - E1
     - ``dma_source``, ``dma_source_scatter``
   * - ``c_block_left_by_waiting_jobs``
     - dma
     - A four-slot job takes the block that jobs waiting on host memory left free
     - E10
     - ``dma_source``, ``dma_source_late``
   * - ``c_room_clear_with_slots_free``
     - dma
     - A group's room bit is clear while slots are free, because jobs waiting on host memory hold the rest
     - E1
     - ``dma_source``, ``dma_source_share``
   * - ``c_waiting_group_reads_beside_many``
     - dma
     - An active group that holds no read takes one while another group holds many
     - E2
     - ``dma_source``, ``dma_source_share``
   * - ``c_claim_refuses_room``
     - dma
     - A group that would fit has no room because the claimant's block and reserve must stay open
     - E1
     - ``dma_source``, ``dma_source_claim``
   * - ``c_last_four_slots_beside_slow``
     - dma
     - A group that is not slow takes from the last four open slots while a read is slow
     - E10
     - ``dma_source``, ``dma_source_late``
   * - ``c_holder_takes_last_four_reads``
     - dma
     - A group that holds reads and is not slow takes one of the four reads left while a read is slow
     - E2
     - ``dma_source``, ``dma_source_late``
   * - ``c_stale_epoch_matches_again``
     - dma
     - A stale job's epoch matches its group's again and the held flag keeps it stale
     - E4
     - ``dma_source``, ``dma_source_epoch_wrap``
   * - ``c_sixteen_segments``
     - dma
     - Sixteen jobs hold the transmit buffer
     - Budgets (transmit buffer)
     - ``dma_source``
   * - ``c_drop_mac_status``
     - frame_rx
     - A frame is dropped for DROP_MAC_STATUS
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_runt``
     - frame_rx
     - A frame is dropped for DROP_RUNT
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_oversize``
     - frame_rx
     - A frame is dropped for DROP_OVERSIZE
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_ethertype``
     - frame_rx
     - A frame is dropped for DROP_ETHERTYPE
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_ip_version``
     - frame_rx
     - A frame is dropped for DROP_IP_VERSION
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_fragment``
     - frame_rx
     - A frame is dropped for DROP_FRAGMENT
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_ip_checksum``
     - frame_rx
     - A frame is dropped for DROP_IP_CHECKSUM
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_protocol``
     - frame_rx
     - A frame is dropped for DROP_PROTOCOL
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_length``
     - frame_rx
     - A frame is dropped for DROP_LENGTH
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_udp_port``
     - frame_rx
     - A frame is dropped for DROP_UDP_PORT
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_dst_mac``
     - frame_rx
     - A frame is dropped for DROP_DST_MAC
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_dst_ip``
     - frame_rx
     - A frame is dropped for DROP_DST_IP
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_group``
     - frame_rx
     - A frame is dropped for DROP_GROUP
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_opcode``
     - frame_rx
     - A frame is dropped for DROP_OPCODE
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_bad_len``
     - frame_rx
     - A frame is dropped for DROP_BAD_LEN
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_no_buffer``
     - frame_rx
     - A frame is dropped for DROP_NO_BUFFER
     - Errors and their outcome (DATA or REPAIR that finds fewer free receive-buffer slots than its payload needs)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_drop_two_reasons``
     - frame_rx
     - A frame fails two checks at once
     - Errors and their outcome (received frame fails validation)
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_up_queue_full``
     - frame_rx
     - The upstream control queue is full
     - R8
     - ``frame_rx_receiver``, ``frame_rx_source``
   * - ``c_down_queue_full``
     - frame_rx
     - The downstream control queue is full
     - R8
     - ``frame_rx_receiver``
   * - ``c_refused_with_slots_free``
     - frame_rx
     - A segment is refused while fewer slots than it needs, but some, are free
     - Errors and their outcome (fewer free receive-buffer slots)
     - ``frame_rx_receiver``
   * - ``c_take_fills_buffer``
     - frame_rx
     - A take fills the last free slots of the receive buffer
     - Budgets (receive buffer)
     - ``frame_rx_receiver``
   * - ``c_pacer_holds_data``
     - frame_tx
     - The pacer holds a ready segment
     - R6
     - ``frame_loop``, ``frame_tx_source``
   * - ``c_control_beside_data``
     - frame_tx
     - A control frame and a segment are offered in the same cycle
     - Requests that meet (CONFIRM and REPAIR for the same block)
     - ``frame_loop``, ``frame_tx_source``
   * - ``c_last_spacing_held``
     - frame_tx
     - A segment is offered while the LAST spacing of a group runs
     - P5
     - ``frame_tx_source``
   * - ``c_stopped_segment_dropped``
     - frame_tx
     - A prepared segment of a stopped group is dropped
     - R3
     - ``frame_tx_source``
   * - ``c_group_stopped``
     - frame_tx
     - A group stop reaches the transmitter
     - R3
     - ``frame_tx_source``
   * - ``c_mac_backpressure``
     - frame_tx
     - The MAC holds tready low during a frame
     - R6
     - ``frame_loop``, ``frame_tx_receiver``, ``frame_tx_source``
   * - ``c_read_meets_count``
     - regs
     - An APB read meets a counter update
     - Requests that meet (APB read of a statistics counter)
     - ``regs_receiver``, ``regs_source``
   * - ``c_clear_meets_count``
     - regs
     - A statistics clear meets a counter update
     - Requests that meet (APB read of a statistics counter)
     - ``regs_receiver``, ``regs_source``
   * - ``c_count_carry``
     - regs
     - A count carries into the upper half of a counter
     - Registers
     - ``regs_receiver``, ``regs_source``
   * - ``c_read_meets_carry``
     - regs
     - An APB read is in its access phase in the cycle of a counter's carry
     - Requests that meet (APB read of a statistics counter)
     - ``regs_receiver``, ``regs_source``
   * - ``c_access_wait``
     - regs
     - An APB access waits for pready
     - Registers
     - ``regs_receiver``, ``regs_source``
   * - ``c_access_refused``
     - regs
     - An APB access is refused with pslverr
     - Errors and their outcome (APB access to an unmapped address)
     - ``regs_receiver``, ``regs_source``
   * - ``c_unit_request``
     - regs
     - A register access is passed to a unit
     - Registers
     - ``regs_receiver``
   * - ``c_group_open``
     - regs
     - A group enable opens the group
     - Reset, initialisation and group disable
     - ``regs_receiver``, ``regs_source``
   * - ``c_group_close``
     - regs
     - A group disable closes the group
     - Reset, initialisation and group disable
     - ``regs_receiver``, ``regs_source``
   * - ``c_interrupt``
     - regs
     - The host interrupt is asserted
     - Interrupts
     - ``regs_receiver``, ``regs_source``

Directed slow-read tests
------------------------

These tests hold the read path to a rule of the interface in one fixed
case, in which some groups wait on host reads of 30,000 cycles while
others stream, with figures that the test prints and checks.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Check
   * - ``top_late_again``
     - group 5 (256-byte segments) sends 64 segments alone and goes idle,
       groups 1 and 2 post two full segments each whose reads are slow, and
       1,500 cycles after their first read group 5 streams again
     - group 5's first DATA within 324 cycles of its DOORBELL write, and at
       least half the rate it had alone over the next 20,000 cycles, before
       a slow read returns
   * - ``top_claim_room``
     - groups 1 and 2 post two full segments each and their reads take
       30,000 cycles, so their jobs hold 12 of the 16 transmit-buffer slots.
       Groups 5 and 6 (256 bytes) and group 7 (full segments) then stream
       for 20,000 cycles with the other reads answered in 8 to 16 cycles
     - group 7's first DATA within the bound of the room claim (about 1,160
       cycles), and a third of the DATA of groups 5, 6 and 7 within 5, while
       groups 1 and 2 still wait

Randomized top-level tests
--------------------------

These tests draw their stimulus from the seed, so a run with another
``SEED`` covers other cases.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Check
   * - ``top_late_random``
     - 24 rounds, each with a random PARK_LIMIT, one to eight groups whose
       reads and repairs turn slow (30,000 cycles), then one to four idle
       groups that turn active on a DOORBELL or a NACK
     - each late group's first frame and every later gap stay within a
       bound of buffer drain, share order and fast fetches, well before the
       first slow read returns

Read depth with several groups
------------------------------

The budget row "segments sent" holds for any number of groups of one
segment length, and ``top_read_depth`` shows it only for one group. The
``top_read_groups`` rows run 4,096-byte segments in one to sixteen groups,
picked by ``+READ_GROUPS``, with PARK_LIMIT 0, PACE_RATE 0xFFFF and a MAC
that takes every beat at once. Every host read is answered 192 cycles (2 µs)
after its AR. The groups are every 16/n-th group up to group 15, with
RING_LOG2 10 and a START_PSN of their own. They share 240 segments, and each
keeps 16 posted beyond its last DATA sent.

The testbench sends the ACKs of the receiver, 12 cycles after the receiver
holds a PSN, and drops the receiver's own ACKs. An ACK sooner than that would
let the source release a PSN that the receiver is still placing. The bound is
95 % of the line rate, as in ``top_read_depth``, to allow for the rounding of
the MAC credit. With 4,096-byte segments a DATA of 260 beats takes 321 cycles
of the line, so the line rate needs 80.9 % of the bus cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Check
   * - ``top_read_groups_2``
     - groups 7 and 15, 120 segments each
     - DATA fill at least 95 % of the line rate's share of the MAC bus
       between the points where a fifth and four fifths of the segments have
       left. Peak and mean reads in flight are printed
   * - ``top_read_groups_4``
     - groups 3, 7, 11 and 15, 60 segments each
     - as for two groups
   * - ``top_read_groups_8``
     - the odd groups 1 to 15, 30 segments each
     - as for two groups
   * - ``top_read_groups_16``
     - all sixteen groups, 15 segments each
     - as for two groups

Repair latency with full segments
---------------------------------

``top_repair_full`` measures the requirement that 99 % of single losses are
repaired at every receiver within 100 µs, in the reference tree (21
receivers, the root at level 1, four aggregators and sixteen leaves) at the
default timing, with 4,096-byte segments at line rate. ``top_repair``
measures the same figure with 64-byte segments, where a repair never waits
behind a full frame.

Four groups share the line with equal shares, and the pacer at its default
(98.8 %) is the only limit on the source. The hop delay is 1 µs. Each group
has one loss outstanding at a time, alternately upstream of the group
(dropped on the source's link, so all 21 receivers miss it) and at one leaf
(dropped on that leaf's link, the leaf drawn at random). A trial starts at
the cycle the lost DATA would have ended at the receiver's port, as in
``top_repair``, and ends when the last receiver that missed the PSN writes
its completion record. It is in time at 100 µs or less.

The test fails when the one-sided 95 % Clopper-Pearson lower bound of the
trials in time is under 99 %. It also fails on a wrong or LOST placement at
any receiver (the reference model checks every placed byte), on a NACK at
the source for a PSN that was not dropped, on a planned loss that was never
dropped, on a trial whose frames are missing from the links, and on every
check of the environment, among them queue overflow in the network model.

Sizing
~~~~~~

Showing 99 % takes 299 trials without a miss. The test runs 304, 152 of
each kind, and both kinds count together towards the bound. Each kind is
also reported with its own bound, median and 99th percentile.

The cost of the test is its simulated time, about 3 CPU-minutes per
simulated millisecond in the simulator with 21 receivers at line rate.
Trials of different groups run at once, so the time falls with the number
of groups *G*. A group gets a segment only every *G* x 3.39 µs, though, and
a receiver sees a loss only when the next segment of its group arrives, so
the gap eats into the 100 µs as *G* grows. A leaf loss with the longest
suppression draw at level 3 (49 µs) and the median of every other stage in
the table below takes about 78 µs before its gap is counted. That leaves
about 22 µs, which 5 groups use up when a repair takes one of the group's
slots. With 8 groups the gap is 27 µs, and a run of 96 trials at 8 groups
(``+GROUPS=8 +TRIALS=96``) placed 5 of its 48 leaf losses late, the
longest after 105.6 µs. We chose 4 groups, which find a gap in 13.6 µs, or
17 µs when a repair takes one of the group's slots.

A fixed spacing of 100 µs between two losses of a group keeps every trial
that is in time isolated, but most trials end well before it. The test
therefore plans a group's next loss on the next PSN to leave the source as
soon as every receiver holds the record of the previous one. Each group is
fed a few PSNs ahead of the source until the last trial of all is over, so
the line stays shared alike to the end. With a fixed spacing of 8 PSNs
(107 µs) the run took 9.6 ms simulated and 23 CPU-minutes, and with the
planned spacing 6.0 ms and 19 CPU-minutes.

Results
~~~~~~~

One run in the simulator with the test's seed gave 304 of 304 trials in
time, a lower bound of 99.02 %, with the line at 98.4 % while losses ran.
The stages are cut at the frames seen on the links: the next DATA of the
group at the receiver that sent the first NACK, that NACK leaving, the first
NACK listing the PSN at the source, the REPAIR's first beat offered to the
source's MAC and its last beat, the REPAIR at the slowest receiver's port,
and that receiver's completion record.

.. list-table::
   :header-rows: 1

   * - Stage, median and 99th percentile (µs)
     - Upstream
     - At one leaf
   * - gap found
     - 13.6, 20.4
     - 13.6, 20.5
   * - suppression and NACK out
     - 5.1, 16.3
     - 26.4, 47.3
   * - NACK climb to the source
     - 1.0, 8.8
     - 7.6, 9.2
   * - source queue and fetch
     - 11.9, 19.5
     - 11.4, 18.2
   * - REPAIR on the source's line
     - 3.3, 3.3
     - 3.3, 3.3
   * - downstream
     - 3.9, 4.7
     - 3.7, 3.7
   * - placement
     - 3.3, 3.3
     - 3.1, 3.3
   * - loss to record
     - 45.1, 58.3 (longest 64.6)
     - 71.0, 94.9 (longest 95.0)

A leaf loss spends most of its time in the suppression draw. The source
stage matches the repair waiting behind the DATA already fetched into the
transmit buffer, and a leaf's NACK waits behind full frames at
the ports of its aggregator and of the root. The longest leaf trial took
95.0 µs, so the margin at 4 groups is about 5 µs. ``make ci`` runs the test in the
simulator only, as it does ``top_repair``.
