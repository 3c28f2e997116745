Design review
=============

The plan was reviewed before design work by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets
in mid-operation, and the budgets recomputed. A second review of the plan
added cases S1 to S6. Rows T1 and T2 were found later by the top-level
memory error tests, and T3 by the top-level overload tests. A review of
three proposed changes after the feature-complete build (a work-conserving
age close, a share of the retransmit buffer per endpoint, and a fix of the
stalled drain under RNR) gave rows L1 to L5. Rows T4 to T9 were found by
reasoning, by unit tests or by the protocol model while those changes were
built, T10 by a probe of the stopped overload drain, and T11 by a proof of the
retransmit slot states. Each row gives the
failing case as found, its severity, the fix now in the design or the reason
for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The retransmit RAM takes one two-flit row every other cycle. Written
       copy by copy, the copies of one event to two endpoints land in two
       slots and the assembler carries 0.5 to 1.0 events per cycle.
     - missed goodput
     - Each open packet stages its current row of up to three events in
       flops, and only whole rows or the last partial row are written,
       through a four-row write queue.
     - dv/tests/assembler: row_port_rate, link_rate_two_streams (1.753 copies per cycle), link_rate_six_streams, link_rate_ten_streams (1.845), link_rate_many_streams (expected failure, limit of 1.2 copies per cycle at 24 streams in the specification); dv/tests/top: test_r1_multicast_full_rate (1.127 copies per cycle on the merged design, 14ccaaf; the test checks only the link, 0.922 flits per cycle, and passes; the miss is in the README known issues)
   * - R2
     - The tick marker leaves the assembler while closes still wait for
       their sequences, a tick-close reads a stream before its close, and
       the receiver releases a tick before the packet arrives.
     - data loss
     - The marker travels through the close queue and the send-context
       pipeline behind the closes it caused; tick-close reads start only
       after it.
     - dv/tests/assembler: marker_with_all_open; dv/tests/send: marker_order; dv/tests/top: test_r2_tick_with_64_open_packets; make model (cycle-level model)
   * - R3
     - Receive-side control messages queue into a FIFO; when it is full the
       receive pipeline stalls and two instances stall on each other's
       control inputs.
     - hang
     - Everything the receive side asks the transmit side to send is state
       (due bits per context, flags per peer), scanned by the control
       generator.
     - dv/tests/rx: rx_sack_coalescing, rx_nak_once_per_gap (due bits built by the scanner); dv/tests/top: test_throughput (full load both ways under the cycle watchdog), test_minimum_credits
   * - R4
     - A NAK waits behind tick-close work in the control input, and control
       packets pass a waiting retransmission at every boundary, so recovery
       takes up to 341 cycles.
     - missed NAK recovery
     - The control input drains one flit per cycle and tick-closes go to a
       pending record per peer; while a retransmission waits, at most one
       one-flit control packet goes first and tick-closes wait.
     - dv/tests/top: test_nak_recovery_control and test_nak_recovery_new_data (worst 27 cycles); dv/tests/tx: ctrl_priority, retx_worst_case; dv/tests/send: nak_latency
   * - R5
     - A reserve that admits only packets with an event for the next bin
       refuses for ever the packet that gates the release when it carries
       only later events.
     - hang, false peer failure
     - Reserve admission by the packet's emit tick, carried in the data
       header.
     - dv/tests/reorder: reserve_rule, full_while_arriving; dv/tests/rxpath: full_reorder_retransmission
   * - R6
     - Tick-close work read every context on both sides each tick, forcing
       long tick periods and low goodput.
     - missed goodput
     - Tick-closes list only the cores changed since the newest
       acknowledged tick-close; one-read one-write context RAMs; repeated
       piggybacked acknowledgments filtered.
     - dv/tests/tx: tclose_masks, tclose_hazard
   * - R7
     - An old tick-close arriving after a newer one lowers the requirements,
       and a tick releases early.
     - data loss
     - Newest-tick register per peer; only strictly newer tick-closes are
       applied.
     - dv/tests/rx: rx_tick_close; dv/tests/rxpath: old_tick_close; make model (message-level model)
   * - R8
     - Epoch resync with crossing requests, equal reset epochs or a lost
       acknowledgment leaves the pair on different epochs or restarts it
       twice.
     - data loss, dead pair
     - Three-way handshake; the side that kept state picks the new epoch;
       the reset side sends and accepts no data until done; repeats are
       answered without a restart.
     - make model (resync model: resync_flush passes, resync accepts a stale data packet, see the protocol model chapter); dv/tests/top: test_resync_one_side, test_resync_lost_ack and test_resync_late_request (repeated requests, a late copy from before the last reset), test_resync_lost_conf, test_resync_both_reset and test_resync_software_crossing (crossing requests), test_resync_two_resets_half_up, test_resync_stale_data and test_resync_stale_data_new_epoch (old data dropped by the pair epoch), test_resync_epoch_wrap (old data after 15 and 16 restarts), test_resync_own_traffic (the loopback pair while the peer is reset, expected failure)
   * - R9
     - A failed stream is never reported to its receiver, so every later
       tick waits for the tick timeout and healthy cores are failed too.
     - hang
     - Stream-skip packet on failure and on software clear, re-sent until
       acknowledged.
     - dv/tests/top: test_stream_failure, test_stream_clear_under_traffic (cleared while its core offers), test_ecc_double_bit_retx_data, test_ecc_double_bit_retx_desc, test_ecc_double_bit_send_ctx and test_ecc_double_bit_rx_ctx (failures by uncorrectable memory words); test_peer_timeout for the tick timeout that the stream-skip avoids
   * - R10
     - A packet refused because an event lies beyond the window raises no
       RNR, so its refusals count as retries and a healthy stream fails.
     - false stream failure
     - Every refused packet raises RNR to its sender; expiries while paused
       do not count.
     - dv/tests/rx: rx_rnr_long_pause (every refusal raises RNR, also during a long hold); dv/tests/send: pause_holds_and_resends, paused_expiries_do_not_count; dv/tests/top: test_rob_overload_rnr, test_rob_full_retransmissions and test_goodput_backpressure (expected failures: the drain stalls after the refusals, see the README known issues). In the window of test_goodput_backpressure, at TREADY 0.6, b refused 5,924 packets and sent 131 RNRs, no stream failed and none of the 27 retries of a fell inside a pause or its BASE_TIMEOUT tail
   * - R11
     - A concentrator check at its own boundary with fresh offers matches
       the binomial figure by construction.
     - check that cannot fail
     - Holdback is measured at the event ports with real holding and the
       queue drained at two per cycle, at four loads.
     - dv/tests/ingress: holdback_against_binomial, which counts at the
       ports since the count at the concentrator was found to be the one
       this finding rules out; it misses the figure at all four loads and
       is an expected failure (README, Known issues). dv/tests/top:
       test_holdback_at_ports and test_holdback_at_ports_high at the pins
       of the block (expected failures)
   * - R12
     - The descriptor needed 82 bits for a 64-bit ECC word.
     - lesser
     - Stream and sequence stay in the directory.
     - dv/tests/send: every test checks the descriptor read back
   * - R13
     - Flop arrays above the 4,096-bit rule.
     - lesser
     - Block links in a one-read one-write RAM; the two staging arrays stay
       flops because they take two writes per cycle to different entries.
     - make lint, make elab; the reasons are written in thr_reorder and thr_assembler
   * - S1
     - A second reset of a peer sends a resync request that cannot be told
       from a late copy of the first, so the pair is not restarted and new
       packets are dropped as duplicates.
     - data loss
     - Every resync request carries a reset id that software sets afresh
       with the epoch after each reset; a request with a new reset id
       restarts the pair.
     - dv/tests/top: test_resync_second_reset, test_resync_late_request; make model (resync model, a second reset with a new reset id)
   * - S2
     - A slot acknowledged while it waits in the retransmit queue is freed
       and reopened for another stream; the old queue entry then sends the
       old events under the new stream's header.
     - data loss
     - An acknowledged slot that is queued or being read is only marked; it
       is freed when its transmission ends or is discarded.
     - dv/tests/send: ack_while_queued
   * - S3
     - A reset in mid-traffic loses or duplicates link credits, and the
       resync handshake cannot repair it.
     - hang, overflow
     - Link restart: link_down_o holds the router off during reset and the
       init sweep, the router discards the partial packet, and both sides
       advertise their whole buffers afresh.
     - dv/tests/tx: reset_mid_traffic; dv/tests/rxpath: reset_in_traffic; dv/tests/top: test_reset_mid_traffic
   * - S4
     - With requirements kept only for two ticks, a tick can wait for a
       packet that the reorder window refuses, which waits for that tick.
     - hang, false peer failure
     - A core has reached tick t when the packet at its expected sequence
       was refused with an emit tick after t.
     - dv/tests/rx: rx_tick_close (refused-head rule)
   * - S5
     - A reserve of one round trip cannot hold all the data that the oldest
       tick still needs when another peer has filled the buffer with later
       ticks.
     - false peer failure
     - The reserve is a register, which software sizes for all the events
       one emission tick can send to the endpoint under the policer
       settings and tick period.
     - dv/tests/reorder: reserve_rule (the reserve is the ROB_RESERVE register)
   * - S6
     - A late stream-skip moves the receiver back over packets it has
       already accepted.
     - data loss, duplicates
     - New data on the stream waits until the stream-skip is acknowledged,
       and a receiver applies a stream-skip only if it moves the expected
       sequence forward.
     - dv/tests/top: test_late_skip (the first SKIP is held back until the cleared stream's new packets have arrived), test_stream_failure (re-sent SKIPs), test_stream_clear_under_traffic (new packets leave only after the SKIP of the clear is acknowledged)
   * - T1
     - One read of a retransmit descriptor with an uncorrectable error is
       logged twice as RETX_ECC with the same stream and tick, while
       ``STAT[25]`` counts one. The send chapter has the retransmit buffer
       log the error and the transmit chapter has the framer log it too.
     - lesser
     - The framer's report is removed, and the retransmit buffer alone logs
       the error.
     - dv/tests/top: test_ecc_double_bit_retx_desc
   * - T2
     - An uncorrectable timer wheel word is logged as CTX_ECC with id 0 and
       tick 0, which reads as a context error of stream (core 0, endpoint 0).
       The specification logs every double-bit error but gives no cause or id
       for the wheel.
     - lesser
     - The specification gives the cause WHEEL_ECC, with the slot of a head
       word or 0x8000 plus the stream of a link word as id, and the send
       side logs it so.
     - dv/tests/top: test_ecc_double_bit_wheel_head, test_ecc_double_bit_wheel_link
   * - T3
     - After an overload the receiver holds most of its blocks for ticks
       after its release tick R and stays below ``RNR_THRESHOLD``, so every
       packet from the sender draws an RNR. The chained pauses hold back
       the packets emitted before R and the packet at the expected sequence
       of each context, which are the ones the release waits for, and R
       moved about one tick per 6,000 cycles.
     - hang
     - The RNR carries R. Packets emitted before it, and the packet at U of
       every stream, pass the pause, and every RNR resends them.
     - dv/tests/top: test_rob_overload_rnr, test_goodput_backpressure;
       test_rob_full_retransmissions (expected failure with loss, see the
       README known issues); dv/tests/send unit cases; ``make model`` runs
       rnr, rnr_chain and rnr_cause
   * - L1
     - The age close is gated by a global backlog mark. An RNR from B takes
       B's packets out of the count, so B's packets close at 64 cycles with
       about four events and are then held, using up slots at about 0.6
       events per cycle.
     - missed goodput
     - A packet past its age closes only when its endpoint is not paused,
       its stream is inside its window and the sendable new data is below
       ``LOW_MARK``. The hold at low free slots stays. The send side exports
       the gate and answers a window query per candidate.
     - dv/tests/assembler: age_close_paused_endpoint,
       age_close_window_closed, age_close_above_mark, eviction_while_held,
       age_close_back_to_back; dv/tests/send: close_gate_and_window_query;
       dv/tests/top: test_r1_multicast_full_rate, the goodput runs
   * - L2
     - With age closes no longer stopping lane 1, lane 1 appends to the
       entry that an age close frees in the same cycle, so an event is lost
       from the packet's count and CRC. During a marker sweep a copy of tick
       t+1 can join a packet of tick t.
     - silent loss, failed stream
     - Lane 1 waits when the age close takes its own packet, and neither
       lane moves beside a marker. Assertions check that every packet leaves
       with the next copies of its stream and that no append reaches a
       packet opened before the last marker.
     - dv/tests/assembler: age_close_lane_b_collision,
       marker_then_same_stream, age_closes_beside_two_lanes, and the
       assembler's assertions in every test
   * - L3
     - A share of the retransmit buffer per endpoint cannot isolate
       endpoints, because the front end is one in-order queue. A copy for an
       endpoint at its share stops every port, the marker and the
       tick-closes. An endpoint that stops acknowledging therefore holds its
       slots until its streams fail, and the block can fail itself or its
       peers by ``TICK_TIMEOUT``.
     - hang of all traffic, false peer failure
     - No share. The send side fails every stream to an endpoint that makes
       no acknowledgment progress for ``SILENCE_TIMEOUT`` cycles
       (EP_SILENT, ``STAT[44]``). A paused endpoint can hold the front end
       for its pause only, as the specification states.
     - dv/tests/send: silence_fails_endpoint, silence_fails_streams,
       silence_off_and_reset_by_acks, silence_waits_for_pause,
       silent_endpoint_fails_busy_streams; dv/tests/top:
       test_silent_endpoint_subscribed, test_silent_endpoint_peer,
       test_resync_own_traffic
   * - L4
     - A silent peer keeps its slots until the eighth expiry (up to 261,120
       cycles), and the receive-side tick timeout never fires for an
       endpoint that is only in ``SUB_MASK``. An endpoint that never
       completes its handshake keeps its held packets for good.
     - stall of all traffic, false failure of the healthy instance
     - The silence count of L3. It also runs while the pair is down and
       counts held packets, so an endpoint that never comes up is failed
       too.
     - dv/tests/top: test_silent_endpoint_never_up, and the tests of L3
   * - L5
     - A tick-close sequence read may return N after closes of the next
       tick, so the tick-close for t requires packets emitted in t+1. The
       RNR exemption (emit tick before T) does not let them through, and
       the drain after an overload with loss stops.
     - hang
     - Each context keeps the emit tick of its last close, the first
       sequence closed with it and the number of packets closed in the tick
       before. The tick-close builder sends the tick of
       its build with the reads, and a read answers as of the marker of
       that tick, exactly while the stream has closed packets in at most
       two later ticks. A marker waits while reads for a tick before the
       last marker are pending, which keeps that condition. Reads go
       behind acknowledgments only and keep at least every other issue
       slot of the context pipeline.
     - dv/tests/send: read_answers_for_the_marker, read_answers_for_its_tick,
       read_keeps_its_share, read_exact_across_two_markers,
       assertions read_lists_no_later_tick and
       read_lists_every_earlier_tick; dv/tests/top:
       test_tick_close_as_of_marker, test_rob_full_retransmissions,
       test_rob_overload_drops_1, test_rob_overload_drops_10;
       the model run drain_l5 (``dv/murphi/run.sh``, finds the fault on the old read)
   * - T4
     - A held packet that an acknowledgment makes the packet at U waits for
       the next RNR or the end of the pause, and a resend walk processed
       after its pause ended sends packets a second time.
     - hang in the drain, wasted link
     - The packet leaves at once. A walk cut short by the end of its pause
       is stopped and its queued entries dropped, because the end starts a
       full walk. An RNR that leaves its endpoint unpaused marks nothing.
     - dv/tests/send: held_packet_at_u_leaves_at_ack,
       chained_pauses_rotate_the_resend, unpaused_rnr_marks_nothing;
       the model run drain_walk (``LATE_WALK=1``, double send on the old walk)
   * - T5
     - An operation that takes its context word from the forwarding path
       while the stored word holds an uncorrectable error logs CTX_ECC but
       fails nothing.
     - specified outcome missing
     - The stream fails once. A flag carried with the word keeps a second
       operation from failing it again.
     - dv/tests/send: ctx_error_behind_a_write_fails_once
   * - T6
     - The SKIP after a send-context error carries N read from the damaged
       word, which can lie behind the receiver's expected sequence or more
       than 32,767 ahead of it.
     - stream stuck or lost
     - U and N become a value derived from the majority of N and four kept
       copies of its top bits, always 8,193 to 24,576 ahead of N, so the
       receiver applies the SKIP and passes every packet sent.
     - dv/tests/send: ctx_error_skip_moves_past_every_packet; dv/tests/top:
       test_ecc_double_bit_send_ctx
   * - T7
     - Two error reports lost in one cycle in the send side count once in
       ``LOG_STATUS.OVERFLOW``.
     - wrong count
     - The send side passes a count of lost reports per cycle.
     - ``make formal`` (err_log tasks); dv/tests/regs error log cases
   * - T8
     - A second list cut in the reorder buffer waits for the first one's
       sweep, so its blocks return up to about 2,560 cycles after the error,
       above the 2,048 of the specification.
     - lesser
     - The blocks of a cut list are marked as orphans the cycle after the
       cut, and every cut restarts the sweep's count of 513 steps, so any
       number of cut lists share one sweep and each returns within 1,606
       cycles of its cut. The drain no longer waits for a cut or a
       rebuild of the free list.
     - dv/tests/reorder: two_lists_in_one_sweep, three_lists_in_one_sweep,
       four_lists_in_one_sweep, delivery_during_rebuild
   * - T9
     - Tick-close rebuilds to a peer that never acknowledges delay the
       first tick-closes to the other peers (107 cycles).
     - latency
     - First builds to peers that acknowledged go first, then other first
       builds, then rebuilds. A rebuild still reading when a first build of
       its own endpoint becomes due is cut and dropped unsent.
     - dv/tests/tx: tclose_silent_peer (75 cycles at worst)
   * - T10
     - Under a sustained overload the reorder buffer fills with events for
       bins after R. Packets emitted at or before R - 1 are admitted from
       the reserve, but their events stay until their own bins are
       released, so the gating packets of successive ticks use the reserve
       up. A packet of tick R - 1 is then refused for room, and tick R - 1
       can close only after a release. Sizing the reserve for one emission
       tick (row S5) does not prevent it.
     - hang until ``TICK_TIMEOUT`` fails the peer
     - No admission rule can hold such traffic: with leads spread over 1 to
       63 ticks the events that the next release needs are about 32 ticks
       of emission, twice the buffer. The specification now gives the
       sizing rule (the events alive between emission and release, over
       all peers, below 7,168 - 16 x ``ROB_RESERVE``) and the outcome
       beyond it, a peer failure by ``TICK_TIMEOUT`` with flagged ticks and
       late events counted, after which the pair recovers.
     - dv/tests/top: test_rob_overload_short_leads (inside the rule),
       test_rob_overload_tick_timeout (beyond it), test_rob_overload_rnr
       (beyond it with the reset value of ``TICK_TIMEOUT``, expected
       failure)
   * - T11
     - In the first cycle after a pair goes down the peer control shows the
       pair down but not yet the block. A range at the head of the new-data
       queue then advances without room and loads its slot over an entry
       still waiting in the ``newq_*`` register. The overwritten slot stays
       queued with nothing pointing at it, so it is never sent, resent or
       freed, and one retransmit slot is lost until reset.
     - slot leak, packet loss
     - The new-data queue counts a pair that is down as paused.
     - make formal: retx_slot pairdown (bounded, depth 12; failed at step 8
       before the fix)
