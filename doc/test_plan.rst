Olivares-LPM test plan
======================

The top-level tests run two ports, A and B, joined back to back through a
Python model of the PHY and the channel. Each port has a link-layer model on
its flit streams and an APB master on its registers. Expected values come
from a transaction-level model of the pair, written from the interface
specification, and from a flit scoreboard per direction. The tests are
cocotb modules under ``dv/tests`` and the runs are listed in
``dv/tests.list``, which ``make test`` reads.

Testbench
---------

The wrapper ``olv_lpm_pair_tb`` holds the two instances with their ports
exposed under ``a_`` and ``b_`` prefixes, so a pair can mix builds. The clock
and both resets are driven from Python. Every run starts from a random
initial state of the design's flops.

.. list-table:: Models
   :header-rows: 1

   * - Model
     - What it does
   * - PHY and channel
     - One lane bus per direction. Each lane's latency is drawn at every lock
       from a window of three cycle counts (4 to 6 cycles). A lane locks
       10 to 40 cycles after its receiver reports P0 while the far
       transmitter drives it, and relocks in 2 to 5 cycles after a short
       electrical idle such as L0s. Power-state requests are acknowledged
       after a latency, with a P0s exit latency drawn once per test between
       4 and 16 cycles. Electrical idle is reported while the far end does
       not drive a lane. Faults: a lane that never locks, a lane whose PHY
       never acknowledges a power request, loss of lock for a number of
       cycles (optionally followed by a relock in the short relock time at
       a chosen latency), and a bit flipped in the low 40 bits of chosen
       control blocks on chosen lanes. A test can also set a lane's next
       short relock, as the cycles from the first cycle with
       ``phy_rx_eidle`` low to the first with ``phy_rx_lock`` high and the
       latency it relocks at, and can hold a lane at one latency for every
       other lock.
   * - Link layer
     - A source presents flits that carry a sequence number and a hash of it
       in every other bit, so a partial or spliced flit never passes. It
       keeps valid/ready and can run at full rate, at a random rate, or
       present one flit in a chosen cycle. A sink holds ``m_rx_ready`` low
       when a test asks. The quiesce agent acknowledges only when its port
       holds no flit and every flit sent has reached the far end, and can
       instead never acknowledge, withdraw after some cycles, or wait a
       fixed delay.
   * - Scoreboard
     - Every flit is delivered once, in order and whole. A missing flit is
       either matched by one ``ll_rx_drop`` pulse, in order with the
       deliveries, or was sent in a fault window. A fault window opens when
       the receiving port's ``ll_link_up`` falls while the test has declared
       a fault on that direction, and it covers every flit not yet delivered
       then and every flit the transmitter takes until its own
       ``ll_link_up`` falls, together with the first flit it takes after
       that fall (the flit in progress, which it may complete by the
       interface specification, Ports). Any other missing flit fails the
       run. A report must match a missing flit of which a chunk was
       received, that is, whose data word reached the receiver on a locked
       lane, so a report for a flit sent while no receive lane was locked
       fails. Drop reports are accepted only while a test allows them (a
       fault or a receive hold).
       Across a reset of one port, flits in flight at the reset may be lost
       without a report, but never duplicated or reordered.
   * - Reference model
     - Predicts each port's link state, both widths and the last
       width-change result from the build options, the lane faults, the
       lanes on which CFG blocks are corrupted and the software writes. It
       also gives the range of drop reports the scoreboard accepts for
       flits lost together. It is compared with ``STATUS`` and ``ll_link_up``
       at every check point of a test, and a match must still hold 200
       cycles later.

The bench also checks on every cycle that the link-layer outputs, the
transmit electrical idle and the power requests are quiet in reset and in
the cycle after it, that no lane leaves electrical idle while its PHY does
not report P0, that no receive request carries P0s, that no port requests
P1 on every lane for L1 before its link layer acknowledged the quiesce, and
that a held receive flit stays unchanged. A cycle watchdog fails a test
after 20,000 cycles without any change at the ports.

A held receive flit counts as delivered from its first cycle on
``m_rx_data``, so the drops of a hold follow it in order.

The tests of a hold over an ``ENABLE`` clear and the soak also run a receive
hold model of each port. A slot enters the receive assembly a fixed number
of cycles after the sender put it on lane 0, as long as the receiver keeps
its alignment, and the model takes that latency from the flits the port
presents, separately for each training, width and L0s exit of the sender.
From it and ``m_rx_ready`` the model predicts ``m_rx_valid`` and
``m_rx_data`` in every cycle, and each drop with the cycle it happens in.
Each ``ll_rx_drop`` pulse must come no earlier than its drop and at most 4
cycles later. After a clear the model takes the slot of the cycle after
the access phase as the last one (interface specification, Registers). A
flit that slot completes is presented in the next cycle, or dropped and
reported when a slot of it entered during a hold. A flit with a slot taken
but not complete by then is dropped and reported, and a flit with none is
lost without a report, as is every flit the sender sends before ``ENABLE``
is set again. Where no flit of a training was presented, the model tries
every latency within 4 cycles of those it has seen, and the directed
tests fail when that leaves a drop undecided. Such a flit that can
complete only at the end of the window or later gets no verdict from the
model, and only the scoreboard checks it. A drop report may come up to 8
cycles after the delivery of the next flit, since the specification does
not order the two. Every test in the table below, other
than those of ``test_cov_l1`` and ``test_cov_cfg``, ends by reading
``CNT_DROP`` at both ports, and each must equal the ``ll_rx_drop`` pulses
that port gave since its reset.

The fault tests (``test_faults``, ``test_lane_loss``, the MARKER fault of
``corrupted_width_blocks``, the flits out of a reset or disabled port in
``test_reset``) and the receive holds also require the count to be exact,
so every missing flit with a received chunk must be reported. The
specification makes the count exact while one lane of the width stays
locked and receives every flit that any lane does, which holds in all of
them. Elsewhere a count that falls short is accepted inside a fault window.

A lane that locks in the PHY model takes its new latency from its first
locked word, so no word is repeated or skipped while a lane is locked.

Register timeouts are scaled to the bench: ``LOCK_TIMEOUT`` and
``CFG_TIMEOUT`` 400, ``RESP_TIMEOUT`` 96 with 3 retries, ``UPSHIFT_TIMEOUT``
400, ``L1_HS_TIMEOUT`` 160, ``L0S_IDLE`` 64, ``L1_IDLE`` 2,000,
``FTS_COUNT`` 16 and ``EXIT_TIMEOUT`` 96. ``MARKER_DEADLINE`` is the
smallest value that the specification's relation allows, 2,144, so that a
WACK lost on an upshift is recovered by the initiator's retry. With a
shorter deadline the responder disarms first, and the MARKER that follows
the resent WACK is a receive fault. Every other relation of the
specification's Timeouts section holds for the PHY model's times, except
where a test breaks one on purpose (``fts_count_too_small``,
``training_during_l1_guard``, ``late_lane_in_fts_run`` and
``lane_locks_after_fts_run``).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Test
     - Checks
   * - ``test_x8_traffic``
     - ``x8_full_rate``
     - ``ID`` and ``CAP`` per build, training to x8 in both directions, and
       a flit taken in every cycle at x8 in both directions with nothing
       lost.
   * - ``test_registers``
     - ``register_map``, ``status_counters_and_interrupts``
     - Reset values, writable fields and reserved bits, read-only
       registers, ``CMD`` reading zero, unmapped addresses with
       ``s_apb_pslverr``, ``LANE_STATUS`` in L0, W1C interrupt status and
       ``irq``, counters cleared by a write, residency counters by build.
   * - ``test_training``
     - ``clean_training``, ``dead_lane_training``,
       ``power_never_acknowledged``
     - Training with random lock times and latencies. Every lane in turn
       never locks, in one direction or in both, and the link must reach the
       widest working width (x4 for lanes 4 to 7, x2 for lanes 2 and 3) or
       LINK_DOWN (lanes 0 and 1, or lanes 2 and 3 without x2) within the
       training bound, followed by the failed upshift toward x8. The same
       with a lane whose PHY never acknowledges a transmit or receive power
       request.
   * -
     - ``skew_beyond_window``
     - Lane 4 or lane 7 from A to B arrives 3 cycles after the others, so
       the PHY breaks its window on purpose. B's x8 try finds the lanes
       locked and trained but not fitting the deskew buffers and fails at
       once, the x4 try succeeds, and A transmits at x4 with its upshift
       refused. Traffic in both directions follows.
   * -
     - ``cfg_majority``
     - CFG blocks with a bad CRC on some lanes for the whole configuration.
       With lane 0 or another single lane bad in each direction, 7 of 8
       lanes still carry the CFG, so training reaches x8 as usual and
       ``CNT_REJECT`` stays 0. The same holds at x4 (lane 6 from B to A
       dead) with 3 of 4. With exactly half of B's lanes bad, at x8 or x4,
       no CFG of B ever counts, both ends go to LINK_DOWN on
       ``CFG_TIMEOUT`` within the training bound without ``IRQ_STATUS``
       bit 0, ``CNT_REJECT`` counts the slots, and ``CMD.RETRAIN`` on clean
       lanes brings the link up. With only B's first 50 CFG blocks bad on
       half of the lanes, training completes on the later ones.
   * -
     - ``cfg_lane_lost``
     - A receive lane of port A loses lock for 6 cycles after A's second
       CFG. Configuration completes on the other lanes, A's first slots in
       L0 are a receive fault (within 16 cycles of ``ll_link_up`` rising),
       and both ends train again to x8 with ``CNT_RETRAIN`` at 2.
   * -
     - ``cfg_half_lanes_lost``
     - Four receive lanes of port A lose lock for 6 cycles after A's second
       CFG. No slot then has a majority of lanes with a control block, so
       A's receiver stops, A never reaches L0 and both ends end in LINK_DOWN
       (``IRQ_STATUS`` bit 1) within twice the training bound.
       ``CMD.RETRAIN`` then brings the link up at x8.
   * - ``test_retrain``
     - ``requested_retrain_zero_loss``, ``receive_ready_holds``
     - Retraining by ``ll_retrain_req`` and ``CMD.RETRAIN`` under traffic
       with nothing lost. Receive holds of 1 to 5 cycles at x8, x4 and x2
       with the drops accounted for.
   * - ``test_reset``
     - ``reset_in_mid_traffic``, ``disable_in_mid_traffic``
     - Reset of A or B alone under traffic. The access in the first cycle
       out of reset (a read of ``ID`` or a write of ``L0S_IDLE``) completes
       without wait states, the presented flit is not taken before L0, and
       the link comes back with nothing duplicated. Flits from the reset
       port must arrive or be reported by the peer. Clearing ``ENABLE``
       under traffic gives DISABLED at once, the presented flit stays
       presented and untaken, and the link comes back after ``ENABLE``.
   * - ``test_width``
     - ``random_width_changes``
     - Use case 1: 40 width changes per seed under random traffic, in one or
       both directions at once, with the downshift and upshift targets
       measured on the first 16.
   * -
     - ``upshift_lock_and_skew``
     - Use case 2: upshifts from x2 and x4 whose new lanes lock at random
       times and at the opposite end of the latency window from the old
       lanes, then a new lane that never locks, ending in WNAK at the old
       width with ``CNT_WIDTH_FAIL`` and ``IRQ_STATUS`` bit 4.
   * -
     - ``corrupted_width_blocks``, ``marker_corrupted_on_fewer_than_half``
     - WREQ, WACK and WNAK corrupted on fewer than half and on exactly half
       of the lanes at x8, x4 and x2, and MARKER on fewer than half. Fewer
       than half changes nothing. Exactly half costs one retry, and
       ``CNT_REJECT`` counts the slot.
   * -
     - ``retrain_around_wack``, ``last_wack_lost``,
       ``tag_repeated_after_reset``
     - A requested training at eight points around the WACK, from either
       end, with nothing lost. Every WACK lost, ending in "timed out" and
       the responder's marker deadline. A width change with tag 0 after
       port A was reset.
   * - ``test_faults``
     - ``loss_of_lock_under_traffic``, ``marker_corrupted_on_half``,
       ``loss_of_lock_during_marker``, ``fts_count_too_small``
     - Trainings caused by faults under traffic, where flits in flight are
       dropped whole, reported when a chunk of them had arrived and
       otherwise lost inside the fault window: lock lost on a random lane, a
       MARKER corrupted on exactly half of the lanes at x8, x4 and x2 (a
       receive fault at the armed receiver, counted in ``CNT_REJECT``), lock
       lost one cycle before, in and after the MARKER slot, and receivers
       that relock after the last FTS. Each ends back in L0 at the
       predicted widths.
   * - ``test_l1``
     - ``l1_entry_and_wake``
     - L1 at both ends after the idle timer, with every lane in P1, then a
       wake by a flit or ``CMD.WAKE`` at either end or by ``CMD.RETRAIN``.
   * -
     - ``l1_never_with_link_layer_busy``, ``l1_withdrawal``
     - A link layer that never acknowledges, as requester and as answerer
       (L1NAK reason 3), and one that withdraws. L1 is not entered and
       ``IRQ_STATUS`` bit 8 is set.
   * -
     - ``crossed_l1_requests``
     - Both idle timers expire together, the requests cross, and each
       tie-break pair gives L1 or, for equal values, L1NAK reason 4 at both
       ends.
   * -
     - ``l1_request_crossing_upshift``, ``flit_in_l1_idle_expiry_cycle``
     - An L1 request crossing the peer's upshift (where the requests did
       cross, the upshift must complete and the requester abandon L1), and
       a flit presented around the L1 timer's expiry cycle.
   * -
     - ``retrain_in_l1_entry``
     - Port A requests L1 and port B answers, with both link layers
       acknowledging 20 cycles after the request. A 2-cycle pulse on
       ``ll_retrain_req``, or a ``CMD.RETRAIN`` write, reaches one port at a
       point of its entry: 3 and 15 cycles after its ``ll_quiesce_req``
       rose or just after A's L1REQ left (before the commit point), 1 and 2
       cycles after B's L1ACK reached A (either side of A's commit point),
       and after the port's own L1ACK or EIDLE left (after it). A write
       counts from its access phase. Before the commit point the port must
       reach TRAINING within 2 cycles, set ``IRQ_STATUS`` bit 8, and neither
       end reaches L1. After it the port reaches L1 first and reaches
       TRAINING within ``L1_HS_TIMEOUT`` + 16 cycles. The entry is seen on
       ``irq`` with only ``IRQ_STATUS`` bit 2 enabled, less the delay from
       entry to ``irq`` that a request in L0 gives, where ``ll_link_up``
       falls in the entry cycle. That request must reach TRAINING within 2
       cycles too. Both ends must be in L0 within the training bound of
       their own entry, with ``CNT_RETRAIN`` one higher at each port and
       every flit of the bursts before and after delivered.
   * - ``test_l1_bound``
     - ``answerer_wake_after_both_timeouts``
     - Port A requests L1 and port B answers, with ``L1_HS_TIMEOUT`` at the
       smallest value that the specification's relations allow for the
       bench (46 cycles with *L* of 6 and a quiesce time of 2). B's transmit
       lanes report P1 only after its wait from its own EIDLE has expired.
       A flit, a ``CMD.WAKE`` write or a pulse on ``ll_retrain_req`` reaches
       B two cycles after its L1ACK is on the lanes. B must send its EIDLE
       after the wake, enter TRAINING no earlier than ``L1_HS_TIMEOUT``
       after that EIDLE, so that the wake waited for both timeouts, and
       within 2 × ``L1_HS_TIMEOUT`` + 16 cycles of the wake. It must not
       reach L1. The entry is seen on ``irq`` as in ``retrain_in_l1_entry``.
       ``make test`` measured 63 cycles for the flit and 64 for the other
       two, against the bound of 108 and past the 62 of one timeout. Both
       ends must then be in L0 with ``CNT_RETRAIN`` one higher and every
       flit delivered.
   * - ``test_l1_crossing``
     - ``l1_request_spacing``
     - Both L1 idle timers expire in one cycle, because ``L1_IDLE`` is
       written to 300 at both ports in one cycle after both have been idle
       for longer, and ``L1_HS_TIMEOUT`` is 200. Port A's link layer
       acknowledges 20 cycles after the quiesce request and port B's after
       each of 0 to 40 cycles, so from one point to the next B's L1REQ goes
       out one cycle later while A's L1REQ stays put. The sweep runs for
       the four tie-break pairs at x8, x4 and x2, with the lane latencies of
       the first training held at every later lock. The specification gives
       no decode latency, so each sweep first measures two delays: the
       answer delay from an L1REQ on ``phy_rx_data`` to the L1NAK (reason
       1) of a port with ``L1_EN`` clear on ``phy_tx_data``, and the launch
       delay from ``ll_quiesce_ack`` to the port's own L1REQ. A peer's
       L1REQ counts as taken the answer delay less the launch delay after
       it reaches ``phy_rx_data``, and that cycle is compared with the cycle
       the end's own L1REQ is on the lanes (or would be, one launch delay
       after its acknowledgement). An end that takes the peer's L1REQ two or
       more cycles before must answer it with L1ACK and send no L1REQ, and
       one that takes it after its own went out must have sent L1REQ. One
       cycle before and in the cycle of its own L1REQ both answers are
       accepted, and the end is judged by whether it sent L1REQ, because the
       estimate of the cycle a block is taken may be one cycle early.
       ``make test`` measured answer delays of 3 to 5 cycles, by the
       lane latencies drawn, and a launch delay of 1. An end with
       ``TIE_BREAK`` 1 never sends L1ACK after its L1REQ, and an end that
       sent L1REQ sends L1ACK only as the crossed ``TIE_BREAK`` 0 end
       against 1. Unless both ends sent L1REQ with equal tie-breaks, L1 must
       be reached on this entry within the bound of the L1 flows, with
       ``ll_quiesce_req`` high throughout, ``STATUS`` in L1, every lane in
       P1, exactly one end sending L1ACK, the requester's EIDLE first and the
       answerer's only after the requester's has reached it, no L1NAK, and
       ``IRQ_STATUS`` bit 6 set and bit 8 clear. ``CMD.WAKE`` then brings the
       pair back. With equal tie-breaks and both L1REQs sent, each end must
       send L1NAK reason 4, no L1ACK and no EIDLE, and return to L0 before
       its handshake timeout with bit 8 set. A failed point is logged with
       its cause, the pair is brought back to L0 (by a training where
       needed), and the sweep goes on. Every sweep must place each end in
       each of the four cases at least once.
   * - ``test_l1_wreq_edge``
     - ``wreq_around_own_grant``
     - Port A requests L1 after 200 idle cycles while B's idle time is long,
       and a WREQ reaches one port in each cycle from 16 before to 7 after
       the cycle its own block is on the lanes in an undisturbed entry. The
       WREQ counts from the cycle by which it is on every active receive
       lane. In the requester case a ``TARGET_WIDTH`` write at B times its
       WREQ to A's L1REQ, and A's link layer acknowledges after 40 cycles.
       In the answering-end case A takes a new ``TARGET_WIDTH`` after its
       L1REQ and withdraws by ``CMD.WAKE``, so that its WREQ reaches B
       around B's L1ACK, and B's link layer acknowledges after 40 cycles.
       Each case runs a downshift from x8, an upshift from x4 and, with
       x2 in both builds, a downshift from x4. Every lane keeps the latency
       of the first training, so each point meets the same alignment, and
       a write that lands off its spacing is placed again. The first
       spacing at which the port's own block still goes out is the grant
       cycle, and the sweep must have four spacings on each side of it.
       At every point the port must return to L0, with ``ll_quiesce_req``
       falling and ``ll_link_up`` rising as many cycles after the WREQ as
       at the four spacings at each end of the window, since the
       specification gives no figure for it. The width change must
       complete on the one WREQ at the model's widths, neither end may
       train, send EIDLE or set ``IRQ_STATUS`` bit 6, and bit 8 must be set
       at A and, before the grant, at the answering end. An L1REQ that went
       out must get L1NAK reason 2.
   * - ``test_l1_width_start``
     - ``width_start_meets_l1``
     - Port A requests L1 after 300 idle cycles, with B's idle time longer,
       ``L1_HS_TIMEOUT`` 200 and both link layers acknowledging 12 cycles
       after the request. A ``TARGET_WIDTH`` write toward x4 is placed cycle
       by cycle around the meeting cycle, which is the last cycle in L0 of
       an undisturbed entry of the measured port (the cycle before its
       ``ll_link_up`` falls). In the answerer case the write goes to B, whose
       negotiation starts from 6 cycles before to 6 after the cycle it takes
       A's L1REQ. In the requester case it goes to A around its own timer
       expiry. In the responder case it goes to B so that its WREQ is on
       every receive lane of A from 12 cycles before to 6 after A's expiry.
       Every lane keeps the latency of the first training. Up to the meeting
       cycle the answering end must send L1NAK reason 2, the requester must
       send no L1REQ, and the port that starts the negotiation must keep
       ``ll_link_up`` high and send no EIDLE. After it both ends must reach
       L1 within 4 × ``L1_HS_TIMEOUT``, and the negotiation must run only
       once the port is back in L0 after ``CMD.WAKE``. In the responder case
       the outcome may change once, from no entry to an entry that A
       abandons within 8 cycles of its WACK, with four spacings on each
       side, and A must never send L1REQ after the WREQ has reached it. No
       port may send WREQ while its ``ll_link_up`` is low, the width change
       must complete at the model's widths, ``IRQ_STATUS`` bits 6 and 8 must
       match the outcome, and every flit must be delivered once and in
       order.
   * - ``test_l1_reset``
     - ``reset_while_peer_in_l1``
     - A reset of port A or B while the other is in L1. The other stays in
       L1 while the reset port is disabled, and both train back to L0 once
       it is enabled.
   * -
     - ``l1_withdrawn_after_answer``, ``peer_eidle_lost_in_l1_guard``,
       ``training_during_l1_guard``
     - Two of the specification's model-checked cases. The requester
       withdraws after the peer's L1ACK has left and then sends a WREQ,
       which the answering end takes as the end of its L1 entry. The
       answering end's EIDLE is corrupted on half of the lanes, so the
       requester trains during its guard while the peer is in L1, and both
       come back through electrical-idle exit. In a third case port A's
       lanes report P1 only after its L1 wait has expired.
   * - ``test_l0s``
     - ``l0s_exit_latency``
     - L0s entry at x8 and x4 with ``STATUS`` showing L0s at the
       transmitter and the follower at the receiver, and the exit latency
       against its target with ``FTS_COUNT`` FTS slots sent.
   * -
     - ``l0s_across_width_changes``
     - Six width changes under traffic at either end, each followed by an
       L0s entry and exit of the port that changed, with the exit latency
       against its target at every width reached, x2 included. Nothing
       may train, and a build without L0s must not enter it. At ``LANE_W`` 320 with seed 3 this is also the run that
       ``make pnr`` repeats on the synthesized netlist, where every output
       of both ports must agree with the RTL run in every cycle.
   * -
     - ``p0_never_acknowledged_on_exit``, ``flit_in_idle_expiry_cycle``,
       ``l1_and_l0s_expire_together``
     - A lane that stays in P0s on exit ends in training at x4 with nothing
       lost. A flit in or before the L0s timer's expiry cycle keeps the
       transmitter in L0, and one that comes during the entry is taken
       within the exit target counted from the end of the entry. When the
       L0s and L1 timers expire together, L1 is requested.
   * -
     - ``lane_relocks_in_fts_run``
     - Four exits of port A at x8 and at x4, with B's active lanes relocking
       at one end of the latency window (4 or 6 cycles). The first lane to
       deliver an FTS then loses lock and relocks at the other end. It is
       held unlocked for 1 to 3 cycles, so it relocks inside the FTS
       blocks, or for ``FTS_COUNT`` + 2 cycles, so it relocks after the
       last one. When another lane still had no FTS as B saw the drop, the
       early relock must not train B and nothing may be dropped. The late
       relock must train B, every lost flit with a chunk received must be
       reported, and both ends must be back in L0 within the training bound
       with ``CNT_RETRAIN`` one higher at B. An early drop after every
       other lane had its FTS may train under the fault rules.
   * - ``test_l0s_exit``
     - ``late_lane_in_fts_run``
     - Port A, the only port with ``L0S_EN``, wakes from L0s at x8, x4 or
       x2 with 12 FTS and one flit (``EXIT_TIMEOUT`` 80). B's lanes relock
       3 cycles after their electrical idle ends, and the last active lane
       10 or 11 cycles after, so its first locked word is one of the last
       two FTS. In case c it also relocks one cycle earlier in the window
       than before and than the other lanes. Training holds every lane at
       the late end of the window, so B's alignment has no slack, and for
       the cases with slack a first exit moves every lane 1 or 2 cycles
       earlier. Every lane delivers an FTS while locked, so the flit must
       be delivered once, with no ``ll_rx_drop`` pulse, ``CNT_DROP`` at 0,
       ``IRQ_STATUS`` bit 9 clear, ``CNT_RETRAIN`` unchanged and
       ``ll_link_up`` high throughout.
   * -
     - ``early_chunks_with_last_fts``
     - The same checks at x8 with 11 FTS. Lanes 0, 2, 3, 5, 6 and 7 relock
       at the early end of the window, lane 1 at the late end, and lane 4
       in the middle 8 cycles after its idle ends, so the early lanes carry
       their chunks of the flit in the cycle of lane 4's last FTS.
   * -
     - ``random_relock_exits``
     - Thirty exits of port A at x8, x4 and x2 with 1 to 4 flits each.
       Every active lane of B relocks 3 to 8 cycles after its idle ends at
       a random latency of the window, and ``FTS_COUNT`` is 11, the
       smallest value the specification's relation allows for these relock
       times, in half of the exits and up to 16 in the others. Every flit
       must be delivered once and in order with nothing reported and no
       training.
   * -
     - ``lock_lost_after_exit``
     - As case b without slack at each width, with four flits, and lane 0
       losing lock for two cycles in the slot right after the last FTS,
       where the exit has just completed. That is a receive fault in L0, so
       B must train within 4 cycles, report what it drops, and be back in
       L0 with ``CNT_RETRAIN`` one higher and the flits after it delivered.
   * -
     - ``lock_lost_as_following_starts``
     - Ten L0s entries of port A at x8, with lane 1 of B losing lock for
       one cycle 1 to 10 cycles after A's EIDLE reaches lane 0. B either
       still checks and trains, or already follows and realigns the lane
       on the FTS blocks, and in both cases the four flits that wake A must
       be delivered. The trainings per offset are logged.
   * - ``test_l0s_exit_fault``
     - ``lane_locks_after_fts_run``
     - As ``late_lane_in_fts_run`` at each width, but a random active lane
       of B locks 12 cycles after its idle ends, on its chunk of the first
       of four flits, so it delivers no FTS while locked. B must train.
       Drop reports must not exceed the flits with a chunk received on a
       locked lane, every other flit must be delivered or lost in the
       fault window, and both ends must be back in L0 with
       ``CNT_RETRAIN`` one higher.
   * - ``test_l0s_exit_fault``
     - ``lock_lost_in_skipped_slots``
     - Every lane of B trained at the late end of the window. In the exit
       the last active lane locks only for the last FTS, at the early end,
       so the exit skips two slots, and lane 0 is unlocked in exactly those
       two cycles and relocks at its old latency or one cycle earlier, at
       each width. B must train within 6 cycles of the FTS, present no flit
       with a shifted chunk and come back with ``CNT_RETRAIN`` one higher.
   * - ``test_l0s_exit_bound``
     - ``receive_timer_bound``
     - The exit of ``lane_locks_after_fts_run``, with the first cycle of
       ``ll_link_up`` low at B required exactly ``EXIT_TIMEOUT`` + 2 cycles
       after the first cycle ``phy_rx_eidle[0]`` is low.
   * - ``test_mixed``
     - ``x2_refused_between_builds``, ``x2_training_is_link_down``
     - Port A built without x2 and port B with it. A target of x2 is refused
       locally at both ends, and a lane failure that makes B's receiver
       train at x2 ends in LINK_DOWN at both ends.
   * - ``test_meet``
     - ``wreq_repeated_to_responder_in_l0s``
     - Port B's transmitter is in L0s when port A starts a downshift, with
       ``RESP_TIMEOUT`` at its smallest legal value and 48 FTS blocks per
       exit, so the WACK comes late and A repeats the WREQ with the same
       tag. Exactly one MARKER goes out, both ends reach x4 with nothing
       lost, the repeated WACK does not arm B again (no marker deadline
       expiry) and later changes in both directions succeed.
   * -
     - ``cmd_retrain_during_training``, ``retrain_in_idle_expiry_cycle``,
       ``retrain_in_l1_idle_expiry_cycle``
     - ``CMD.RETRAIN`` written five times while port A trains alone, and at
       the disabled port B. A counts one training and reaches LINK_DOWN at
       the end of its first search, B stays DISABLED, and both train when B
       is enabled. A rising edge of ``ll_retrain_req`` one cycle before, in
       and up to two cycles after the L0s idle timer's expiry cycle always
       trains, counted once, with nothing lost. The same edge one cycle
       before and in the L1 idle timer's expiry cycle trains without
       ``ll_quiesce_req`` rising. The expiry cycle is taken as the last flit
       accepted plus the idle time, as in the idle-expiry tests of
       ``test_l0s`` and ``test_l1``.
   * - ``test_lane_loss``
     - ``lane_lost_at_width``
     - One direction runs at x4 (lanes 0 to 3) or x2 (lanes 0 and 1) under
       full traffic when one of its active lanes fails for good, in either
       direction. The model
       gives x2 for lanes 2 and 3 and LINK_DOWN otherwise, within the
       training bound, followed by the failed upshift toward the target.
       Lost flits must be reported as drops. From LINK_DOWN the lane is
       repaired and ``CMD.RETRAIN`` at the sender brings the link back.
   * - ``test_target_race``
     - ``target_written_during_negotiation``
     - A downshift to x4 whose first WACK is corrupted on half of the lanes,
       with ``TARGET_WIDTH`` written to x2 or x8 after the first WREQ. The
       first negotiation ends with its MARKER, and only then does a WREQ
       with the next tag go out for the new target. On seed 1 the upshift
       to x8 is requested within the guard of the downshift.
   * -
     - ``upshift_in_downshift_guard``
     - A downshift from x8 to x4, after which ``TARGET_WIDTH`` takes x8 in
       each of the 9 cycles of the dropped lanes' guard period, from port A
       and from port B. The write is placed on the cycle through the APB pins
       and its timing is corrected from one try to the next until it lands.
       The initiator holds its flits between its two WREQs, so the upshift
       WREQ is not held back by a flit. Every upshift must get WACK and
       reach x8 at both ends, with the link in L0 throughout and every flit
       delivered once and in order.
   * - ``test_stale_cfg``
     - ``stale_cfg_after_restart``
     - The specification's model-checked case of a stale CFG. Port A's
       ``ENABLE`` is cleared in configuration just after its second acked
       CFG, while B's acked CFG blocks are corrupted on half of the lanes,
       so A can't leave first. B leaves for L0 and trains again, A is
       enabled with one of the lanes 4 to 7 toward B dead, and an acked CFG
       of B's old training reaches A's new training. Both ends come up with
       the model's widths (x4 from A to B, x8 back).
   * - ``test_cov_l1``
     - ``l1req_while_quiescing``, ``wreq_while_answerer_quiesces``
     - Port A's link layer is slow to quiesce when B's L1REQ arrives, and A
       answers it with L1ACK, or with L1NAK (reason 1) once its ``L1_EN``
       has been cleared. Port A withdraws by ``CMD.WAKE`` and starts a
       downshift while B still quiesces to answer it, and B returns to L0
       without an answer and takes the WREQ.
   * -
     - ``answerer_withdraws``, ``wake_after_commit``, ``disable_in_l1``
     - The answering end's link layer drops its acknowledgement before the
       grant of its L1ACK (L1NAK reason 3, also from L0s), in the grant
       cycle (both ends train) and long after it (ignored, L1 is reached).
       ``CMD.WAKE`` after the requester's commit point waits until L1 and
       then wakes the link. ``ENABLE`` cleared in L1 gives DISABLED at once
       while the peer stays in L1.
   * - ``test_cov_cfg``
     - ``cfg_exit_on_peer_idle``
     - Every acked CFG of B reaches A corrupted on exactly half of the
       lanes, after a training requested at either end. Port A has taken an
       unacked CFG of B, so it leaves configuration on B's first IDLE or
       data slot, and both ends come up at the model's widths.
   * - ``test_disable``
     - ``enable_cleared_in_flit``, ``enable_cleared_at_width_change``,
       ``enable_cleared_in_l0s_exit``
     - A write clears ``ENABLE`` at port A with its access phase in each
       slot of a flit at x4 or x2 and then at x8 under full traffic, around
       the MARKER of a downshift from x4 to x2, and in an L0s exit at x4.
       From the next cycle ``ll_link_up`` and ``s_tx_ready`` must be low
       until A is back in L0, and the presented flit must go out first, from
       chunk 0. Every flit A took reaches B or is dropped and reported, with
       an exact count, and so is the part of a flit that B got before A took
       it.
   * -
     - ``enable_cleared_in_peer_configuration``
     - Port A retrains with ``CFG_COUNT`` 15, and port B's ``ENABLE`` is
       cleared 2, 3 and 4 cycles after B's first acked CFG, so A sees every
       lane go idle while still in configuration. Where A reaches L0, it must
       leave within 8 cycles on a receive fault, and at least one gap must
       take A to L0.
   * - ``test_retrain_l0s``
     - ``retrain_while_following``,
       ``transmit_exit_fails_while_following``,
       ``receive_fault_while_following``
     - Port A at x8 or x4 leaves L0s for four flits (``FTS_COUNT`` 12,
       ``EXIT_TIMEOUT`` 80, lock 3 cycles after ``phy_rx_eidle`` falls)
       while port B trains on ``ll_retrain_req``, ``CMD.RETRAIN`` or a
       failed exit of its own transmitter, at points from before A's flits
       are presented to after the first one. Both ends must train once and
       return, with every flit delivered and no drop at B, and at least one
       point must put a flit on the lanes while B still followed. With a lane
       of B also losing lock under the second flit, the first must be
       delivered and the rest dropped and reported exactly.
   * - ``test_soak``
     - ``random_state_changes``
     - Sixty episodes (twenty at ``LANE_W`` 320) of random traffic and
       short receive holds at both ports, each with one or two events at
       random cycles: a retraining request by either means at either end,
       an active lane losing lock for 1 to 12 cycles, ``ENABLE`` cleared
       and set again, a ``TARGET_WIDTH`` write, a longer receive hold, or
       new timer values within the specification's relations, written
       while neither transmitter is in L0s. Four in ten episodes place
       their event around an L0s exit of one port, and some take the pair
       through L1 and wake it by a flit, ``CMD.WAKE`` or a retraining
       request. Every exit relocks each lane of the follower at a random
       latency of the window, within ``FTS_COUNT`` − 3 cycles. Every flit
       must be delivered once and in order or be lost to a fault or a hold,
       with every drop report matching a flit of which a chunk arrived (and
       every such flit reported where the episode has one event). No flit
       may be taken with ``ENABLE`` clear, or with ``ll_link_up`` low unless
       it is the flit in progress when the port left L0, a flit that
       wakes a transmitter in L0s must be on the lanes within
       ``EXIT_TIMEOUT`` + ``FTS_COUNT`` + 8 cycles, and both ends must be
       back in L0 within the training bound, with ``CNT_RETRAIN`` raised by
       the trainings the events give and ``STATUS`` as the model predicts.
       Where both ends are in LINK_DOWN after ``ENABLE`` was set again, which
       the edge rule of LINK_DOWN allows, ``CMD.RETRAIN`` brings them back.
       Holds may overlap any event, and seven in ten ``ENABLE`` clears and
       retraining requests get a hold of their own around them, so a flit
       is held into DISABLED or with ``ll_link_up`` low. After each episode
       the receive hold model checks ``m_rx_valid``, ``m_rx_data`` and
       ``ll_rx_drop`` of each port in every cycle of it, unless the port's
       peer was the one disabled, lost a lane or left L0s with an event
       around the exit. Seed 209 ends an episode just after a flit
       of B that woke B's transmitter from L0s, which the hold model must
       leave undecided. ``no_x2`` seeds 1 and 5 are known.
       After a clear of port B longer than one ``LOCK_TIMEOUT`` (episode 46
       of seed 1 and episode 34 of seed 5), B comes back during A's x4 try
       and B to A settles at x4, where the model, which ignores the tries
       of the search, expects x8.
   * -
     - ``flit_in_progress_at_training_entry``
     - Twelve trainings requested at port A at x8, x4 and x2 under full
       traffic, on random slots of A's flits. A port may take a flit with
       ``ll_link_up`` low only to complete the one in progress, and every
       flit must be delivered once and in order with no drop.
   * - ``test_disable_hold``
     - ``held_flit_in_requested_training``
     - At x8, x4 and x2 under full traffic from A, port B retrains by
       ``CMD.RETRAIN`` (four cases) or ``ll_retrain_req`` (two), keeps
       delivering A's flits with ``ll_link_up`` low and holds one of them,
       and B's ``ENABLE`` is cleared while it is held. The hold starts 3, 2,
       1 or 0 cycles before the write's access phase or in the cycle after
       it, and the write lands on the cycle a flit's last slot enters B's
       assembly. The held flit must stay on ``m_rx`` unchanged until
       ``m_rx_ready`` rises and is not reported. Every later flit with a
       slot entering during the hold is reported once, and the ``CNT_DROP``
       increase must match.
   * -
     - ``held_flit_at_enable_clear``
     - The same in L0, with a 16-cycle hold that starts 3, 6 or 9 cycles
       before the access phase.
   * -
     - ``held_flit_through_training``
     - ``ENABLE`` is set again 40 or 80 cycles after the clear while the
       flit is still held, once in L0 and once in a requested training.
       The hold lasts until 40 cycles after A sends at its width again.
       The held flit must stay presented through the training and be taken
       before any later flit, and every flit of the new training that
       enters B's assembly during the hold must be dropped and reported.
   * -
     - ``hold_at_clear_edges``
     - In L0 the hold starts in the access phase or in the cycle after it,
       with the write on a flit's last slot, so that flit is presented in
       the cycle after the access phase and held. At x4 and x2 the write
       also lands on a flit's first slot with the hold from the access
       phase.
   * - ``test_disable_edge``
     - ``flit_completed_after_clear``
     - At x8, x4 and x2 a flit's last slot enters B's assembly in the cycle
       after the access phase. With no hold the flit must be presented two
       cycles after the access phase, in DISABLED, and taken there, with no
       ``ll_rx_drop`` pulse and no ``CNT_DROP`` increase. With a flit held
       from 3 cycles before the access phase, the flit completes during the
       hold and must be dropped and reported, with the ``CNT_DROP``
       increase equal to the model's drops.
   * - ``test_guard``
     - ``l0s_entry_guard``, ``l1_entry_guard``
     - The guard period of L0s and L1 entry, read from one port's transmit
       pins in every cycle, on L0s entry of port A at x8, x4 and x2, and on
       L1 entry at x8, x4 and x2 at the requester (A) and at the answering
       end (B). Every lane that leaves use must carry the EIDLE with its
       target, then exactly 8 IDLE slots, and be in electrical idle from the
       next cycle. It must be requested in P0 until then and in P1 (P0s for
       L0s) from that cycle on.
       The specification gives no cycle for the request, and we read "then
       go to electrical idle and P1" as one step. Lanes already out of use
       must stay idle, for 16 cycles after the guard. In the build without
       L0s, port A must send no EIDLE and keep its lanes out of electrical
       idle for ``L0S_IDLE`` + 122 idle cycles.
   * - ``test_downshift_guard``
     - ``downshift_guard``
     - The same reading on a downshift from x8 to x4, x8 to x2 and x4 to x2
       by A or by B under traffic. The dropped lanes must carry the MARKER
       with the new width, then exactly 9 IDLE slots, and be in electrical
       idle and requested in P1 from the 10th cycle after the MARKER. The
       MARKER must also be on the lanes that stay in use, which stay out of
       electrical idle and in P0.

Most runs use ``LANE_W`` 40. Every shipped build also runs
``test_x8_traffic`` at ``LANE_W`` 320.

Targets
-------

The tests measure the targets of the requirements at the pins, as the
interface specification defines them, with ``s_tx_valid`` held high, and
fail when one is missed.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured as
   * - Downshift stall
     - 8 cycles
     - Cycles in which lane 0 carries IDLE, WREQ or MARKER, from the WREQ
       slot to the MARKER slot of the initiator.
   * - Upshift
     - 16 cycles
     - From the cycle by which the WACK has reached every active receive
       lane of the initiator to the first data slot after the MARKER.
   * - L0s exit
     - P0s exit latency + ``FTS_COUNT`` + 8
     - From the cycle a flit is presented to a transmitter in L0s to the
       cycle its first word is on ``phy_tx_data``. The PHY model gives every
       lane the same P0s exit latency, drawn once per test.

The figures below were measured by ``make test`` on the design of this
revision, in the runs of ``test_width`` (default and no_x2 builds, seeds 1
and 2) and ``test_l0s`` (default build, seed 1), all at ``LANE_W`` 40.

.. list-table::
   :header-rows: 1

   * - Target
     - Worst measured
     - Limit
   * - Downshift stall
     - 2 cycles (the WREQ and MARKER slots)
     - 8 cycles
   * - Upshift
     - 8 cycles
     - 16 cycles
   * - L0s exit
     - 27 cycles with a P0s exit latency of 9
     - 33 cycles

Training must end within the bound *T*\ :sub:`train` of the interface
specification from the entry of each port, and a width negotiation within
its negotiation bound. A state read over APB may be up to 24 cycles late,
which is added to a bound only where the end is seen through ``STATUS``
rather than at a pin.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Training falls back to x4, to x2 and to LINK_DOWN
     - ``dead_lane_training``
   * - Every change between x8, x4 and x2 in each direction, and changes in
       both directions at once
     - ``random_width_changes``
   * - WREQ retried, WACK and WNAK sent again for a stored tag
     - ``corrupted_width_blocks``
   * - Control block corrupted on exactly half of the lanes, per type and
       width
     - ``corrupted_width_blocks``, ``marker_corrupted_on_half``
   * - Marker deadline expiry
     - ``last_wack_lost``
   * - Negotiation aborted by a requested training before, on and after
       the WACK
     - ``retrain_around_wack``
   * - L0s entry and exit at x8 and x4, failed transmit exit, a lane
       relocking at another latency during the FTS blocks
     - ``test_l0s``
   * - Failed receive L0s exit, lock lost in a MARKER slot
     - ``test_faults``
   * - L1 entered as requester and as answerer, crossed requests per
       tie-break, withdrawal, no acknowledgement, wake by each source
     - ``test_l1``
   * - Receive hold with flits dropped at each width
     - ``receive_ready_holds``
   * - Reset of each port under traffic and in L1
     - ``reset_in_mid_traffic``, ``reset_while_peer_in_l1``
   * - Flits lost to a fault both reported and unreported (sent while no
       receive lane was locked) in one run
     - ``fts_count_too_small``
   * - Upshift WREQ in each cycle of the downshift guard, from each end
     - ``upshift_in_downshift_guard``
   * - CFG taken on 7 of 8 and 3 of 4 lanes, refused on 4 of 8 and 2 of 4,
       and a lane lost in configuration
     - ``cfg_majority``, ``cfg_lane_lost``, ``cfg_half_lanes_lost``
   * - Retraining request before, around and after each end's L1 commit
       point, by ``ll_retrain_req`` and by ``CMD.RETRAIN``
     - ``retrain_in_l1_entry``
   * - WREQ before, in and after the grant cycle of the requester's L1REQ
       and of the answering end's L1ACK
     - ``wreq_around_own_grant``
   * - Peer's L1REQ taken two or more cycles before, one cycle before, in
       the cycle of and after the own L1REQ, with equal and unequal
       tie-breaks
     - ``l1_request_spacing``
   * - L1REQ received in the cycle that the port's own L1REQ is granted
       (``c_l1req_in_own_grant``)
     - ``l1_request_spacing``

Coverage
--------

``make coverage`` runs every run of the test lists, the unit benches
included, on Verilator with line and branch coverage and the checkers'
assertions, and merges the results. The target is 90 % of the lines and
90 % of the branches of ``rtl/olv_lpm*.v`` in total. A line or branch counts
as reached when any run reaches it in any build, and each file below 90 %
is listed with the lines not reached. Only the dead arm of a build option
may be excluded from the count, with its reason in
``dv/coverage_exclusions.txt``.

Every ``cover property`` of the checkers and every ``bench.cover`` name of
the testbench must be hit by at least one run. A ``bench.cover`` call that
formats its name counts the hits of every name it makes, and the report
lists each of them with its count.

On the design of this revision ``make coverage`` measured 98.9 % of the
lines (730 of 738) and 98.6 % of the branches (420 of 426), with every cover
point hit and nothing excluded. The lowest files are ``olv_lpm_width.v``
with 94.5 % of its lines and ``olv_lpm_power_l1.v`` with 93.5 % of its
branches. The lines of the L1 unit not reached are an L1REQ that is refused
after the quiesce acknowledgement but before the own L1REQ is granted, a
WREQ at the answering end between its quiesce acknowledgement and the grant
of its L1ACK (the one in the grant cycle is reached), and a repeated L1REQ
while the committed answering end waits for EIDLE. Those of the width
engine are a WREQ with a width the responder's build does not support and
the default arm of the lane decode.

Formal
------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` in parallel and
prints one line per proof with its result, engine, depth and time, then a
total. It fails on any proof that does not pass, on a proof missing from
its list in ``dv/formal/run.py``, and on a missing tool. Each harness wraps
one unit, or a unit with the units it talks to, at ``LANE_W`` 40. The
environment is written as assumptions, each with its reason in the
harness, and the register values are fixed for a run at small values that
the solver chooses. Every proof has a cover task next to it that shows the
harness reaches the cases it checks (a flit at x2 and x4, a drop while
held, a WREQ retry, a marker, a deadline, a wake from L1 and so on).
``make formal`` takes a few minutes on 8 cores, most of it in the proofs
of ``power_lanes``.

Every property below is also checked on every cycle of ``make test`` by a
concurrent assertion in the checker bound into the same unit:
``olv_lpm_rx_flit_checker``, ``olv_lpm_rx_lane_checker``,
``olv_lpm_rx_vote_checker``, ``olv_lpm_tx_flow_checker``,
``olv_lpm_width_flow_checker``, ``olv_lpm_progress_checker`` and
``olv_lpm_meet_checker`` (both bound into ``olv_lpm``). The request table of the power proof runs as the existing
assertions of ``olv_lpm_power_checker``, and the answer rules as its
assertions ``l1_tie1_keeps_request``, ``l1_ack_after_request_to_winner``,
``l1_early_request_answered``, ``l1_equal_ties_leave`` and
``l1_equal_ties_nak4``, which take ``TIE_BREAK`` and the received blocks from
the ports of the power controller. The checker judges the tie-break rules
only in an entry that keeps the ``TIE_BREAK`` it started with, as the proof
assumes. The main assumptions of the harnesses are assertions there too,
so the simulation checks what the proofs rest on: the receive widths change only between flits, a data slot
counts at the receive width. The register and retraining assumptions (a target changes only with
its write, training results only in TRAINING) are not checked that way.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Engine, depth
     - Left out
   * - ``rx_assembly``
     - ``olv_lpm_rx_flit``
     - A presented flit holds, in chunk order at the receive width, the
       data slots of one flit. The solver picks the flit, the chunk, the
       bit and its value. A held flit stays unchanged. Every flit that
       completes is presented once or dropped with one ``ll_rx_drop``
       pulse, and no other pulse is given.
     - k-induction, unbounded (induction over 12 steps)
     - The slot decode and deskew, which are assumed to give a data slot
       only with a receive width, to change widths only between flits and
       to give no slot in DISABLED. The clock gates are modelled with a
       clock that toggles on every solver step.
   * - ``rx_lock``
     - ``olv_lpm_rx_decode``, ``olv_lpm_rx_lane``
     - A data slot needs every active lane locked and out of electrical
       idle, and the vote counts only lanes that were usable in their
       control slot. A lane's slot word, block type, lock and idle all come
       from the one PHY cycle that its delay picks.
     - PDR, unbounded (decode). k-induction, unbounded (lane)
     - The receive power state, which the receive path does not read. A
       lane word is used on lock alone, so the rule that no word of a lane
       out of P0 is used rests on the PHY reporting lock only in P0.
   * - ``tx_steering``
     - ``olv_lpm_tx``
     - Every accepted flit leaves once on the active lanes as its chunks in
       order, in consecutive slots. ``s_tx_ready`` is high exactly with the
       last chunk, and a flit abandoned because ``ENABLE`` was cleared or an
       active lane left P0 is not accepted and starts again from chunk 0. No grant falls inside a flit or in a data slot, grants
       are one-hot and requested, and a lane carries a word only when it is
       on and reports P0.
     - PDR, unbounded
     - The content of control blocks, which the existing checker compares.
   * - ``width_engine``
     - ``olv_lpm_width``
     - The next WREQ goes out only after an answer with its tag, its
       response timeout (``UPSHIFT_TIMEOUT`` + ``RESP_TIMEOUT`` on an
       upshift) or the end of the negotiation. The MARKER follows a
       WACK of the tag of the WREQ sent, once per negotiation. The receiver
       is armed exactly by the first WACK grant of a new tag, with that
       tag, and disarmed only by a new-tag WREQ, the marker deadline or the
       link going down.
     - PDR, unbounded
     - The receive path is a model (armed from ``rx_arm`` until the marker,
       a TRAIN, ``rx_disarm`` or DISABLED), and deskew results are free.
   * - ``power_lanes`` (states)
     - ``olv_lpm_power`` with ``olv_lpm_activity``, ``olv_lpm_tx`` and
       ``olv_lpm_width``
     - PHY requests by link state: off in DISABLED only, receive P0 and
       transmit P0 or P1 in TRAINING, P1 in L1 and LINK_DOWN, P0s only in
       L0s and on active lanes, never P0s on receive. A lane out of
       electrical idle is requested and reported in P0. A receiver that
       follows the peer in L0s at the entry of a requested training keeps
       following, follows in TRAINING only while it still delivers, stops
       only on the exit or a receive fault, and has its checks on after an
       exit aligned in training (and a cover reaches that case). The first
       cycle of L1_ENTRY has no WREQ or width response requested and no
       receive lane woken, so no negotiation started in the entry cycle
       (``a_no_entry_at_width_start`` in simulation).
     - PDR, unbounded
     - The retraining unit (results and width loads only in TRAINING) and
       the receive path (messages free). ``L1_HS_TIMEOUT`` 1 to 4,
       ``EXIT_TIMEOUT`` 1 to 6, ``FTS_COUNT`` 0 to 2, idle timers 1 to 3.
   * - ``power_lanes`` (progress, withdraw, committed)
     - as above
     - A wake in L1 or LINK_DOWN, and a retraining request in L0, L1,
       LINK_DOWN and L1_ENTRY before the commit point, reach TRAINING
       within 2 cycles. A withdrawal before the commit point reaches L0
       within 8. A wake or retraining request after the commit point
       reaches TRAINING or L0 within ``L1_HS_TIMEOUT`` + 16. A flit
       presented to a transmitter in L0s has it out of the exit within
       ``EXIT_TIMEOUT`` + ``FTS_COUNT`` + 8, or the port trains.
     - PDR, unbounded (each bound is a count in the harness)
     - As above. The end of the L0s exit is taken as the transmitter
       leaving the exit, not the first word of the flit. The training
       itself is not in the proof, so its bound *T*\ :sub:`train` is left
       to ``test_training``. The committed task runs with ``L1_HS_TIMEOUT``
       1 or 2, ``FTS_COUNT`` 0 and the idle and exit timers at 1, because
       with the full ranges its PDR run took from 5 to over 10 minutes.
       At these sizes it can't tell ``L1_HS_TIMEOUT`` + 16 from the
       specification's 2 × ``L1_HS_TIMEOUT`` + 16. The committed task also
       proves helper invariants. After the commit point the count is at
       most the L1 handshake timer until our EIDLE is granted, and at most
       the timer plus ``L1_HS_TIMEOUT`` + 4 on the way down to P1 and in
       L1. The timer stays within ``L1_HS_TIMEOUT`` in the wait for the
       peer's EIDLE and on the way down, and within ``L1_HS_TIMEOUT`` + 3
       while our EIDLE waits for its grant. A late cause stays pending
       until L1, no flit is in progress, and the activity timers stay at
       zero. Without these PDR has to find the relations itself, which
       took several minutes.
   * - ``power_lanes`` (answer)
     - as above
     - The answer rules of one L1_ENTRY (interface specification, L1,
       Answer), stated on the blocks the port receives and on the grants
       of its PREQ and PRESP messages. Once its own L1REQ is granted, a port
       with ``TIE_BREAK`` 1 has no L1ACK granted before it leaves L1_ENTRY.
       After its own L1REQ a port has L1ACK granted only with
       ``TIE_BREAK`` 0 and after an L1REQ with tie-break 1 that arrived in
       the grant cycle or later. A port that received L1REQ before its own
       was granted, in L1_ENTRY or in the L0 cycle that started the entry,
       never has its own granted in that entry. With equal tie-breaks, the
       first L1REQ that arrives in the grant cycle or later, before any
       L1ACK, takes the port out of L1_ENTRY in the next cycle, and the
       next response granted is L1NAK reason 4. It goes to L0, unless a
       retraining request or receive fault before the commit point, or
       ``ENABLE`` cleared, takes it to TRAINING or DISABLED in that cycle,
       which the specification puts first. No width block or flit can be
       pending in L1_ENTRY, so our own L1REQ is granted in the cycle it is
       requested, and no L1REQ of the peer arrives while it waits. The cover
       task reaches an L1REQ that arrives in the grant cycle with
       ``TIE_BREAK`` 1, answered with L1ACK at ``TIE_BREAK`` 0, and answered
       with L1NAK reason 4 in L0 for equal values.
     - PDR, unbounded
     - As above. ``TIE_BREAK`` is held from the last cycle before the entry
       to its end, because the specification does not say when a write
       during the entry takes effect. No bound is proved for the grant of
       the L1NAK, which waits for the injector, so only the cover shows it
       is sent. After the first crossed L1REQ, later ones of a peer whose
       tie-break changes are not judged. ``make formal`` ran the task in
       4 s and its cover task in 12 s.

The proofs have found two faults so far, both since fixed in the design.
A ``CMD.WAKE`` written in the cycle that the L1REQ was granted, or that a
crossed L1REQ arrived, was lost before the commit point, and the withdraw
proof failed. A WREQ that reached a port whose EIDLE for L1 was due was
still answered by the width responder, although the interface
specification says it is ignored, and a stream of them kept the EIDLE off
the lanes past the committed bound.
