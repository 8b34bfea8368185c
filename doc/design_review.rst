Olivares-LPM design review
==========================

The architecture was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported the
faults below, each with the case that fails. A second pass worked through
the protocol rules once they were drafted, and its cases that held against
the plan are listed after the first twelve. Rows 19 to 24 are faults found
later by simulation and formal checks of the RTL, each fixed in the RTL and
its rule written into the specification. The fixes are part of the
Olivares-LPM interface specification and design description.

The last column names the run or test that covers each case. The Murphi
models are run by ``make model``. Where a model run is named, a copy of the
model with the fix taken out was also run and failed. Top-level tests are named
by module and case.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - At x2 one lane corrupts the MARKER. The vote fails, the slot is
       dropped as an ordinary bad control slot, and the receiver goes on at
       the old width while the transmitter has switched, so it assembles
       flits from words of two widths.
     - high
     - An armed receiver treats a control slot that fails the vote as a
       lost MARKER: it stops delivering from that slot, reports the drop and
       trains.
     - Width model (dropped MARKER while armed). ``test_faults``
       (marker_corrupted_on_half) and ``test_width``
       (corrupted_width_blocks).
   * - 2
     - The link layer asks for a retraining just after this end sent WACK.
       The retraining disarms the receiver, the peer's MARKER then arrives
       unarmed, and flits at the new width are read at the old one.
     - high
     - A local retraining leaves the receiver armed. Only the MARKER, the
       peer's TRAIN, a new-tag WREQ or the marker deadline disarm it.
     - Width model (requested retraining in every state). ``test_width``
       (retrain_around_wack).
   * - 3
     - With two cycles of lane skew, a lane leaving service shows idle or
       loss of lock before the EIDLE or MARKER that announced it has been
       decoded, so L0s, L1 and downshifts turn into fault retraining.
     - high
     - A guard of IDLE slots before electrical idle on every lane taken out
       of use (8 after an EIDLE, 9 after a MARKER and 10 after the last CFG
       of a training), and lane status delayed by the lane's deskew delay.
     - ``test_l0s``, ``test_l1`` and ``test_width`` with lane latencies
       drawn across the whole window at every lock.
   * - 4
     - The slower end of configuration receives a CFG that already carries
       the ack and leaves at once without ever sending an acked CFG, so the
       faster end times out to LINK_DOWN while the slower end is in L0.
     - high
     - An end leaves only after it has received an acked CFG and has sent
       ``CFG_COUNT`` acked CFGs itself. The peer's first IDLE or data slot
       also counts as the ack.
     - Training model. ``test_training`` (clean_training with random lock
       times per lane and port).
   * - 5
     - After a downshift and an upshift, a relocked lane arrives two cycles
       earlier than the kept lanes. The alignment may only move later, so
       the responder sends WNAK for lanes that did lock.
     - high
     - The PHY interface fixes one latency window of three cycles for every
       lane and every lock, inside which moving later always fits.
     - ``test_width`` (upshift_lock_and_skew, relocks at the opposite
       end of the window).
   * - 6
     - At x4 or x2 a single cycle of receive backpressure leaves the next
       flit with a chunk that could not be written, and it is delivered
       partly from the previous flit.
     - medium
     - Receive ready is an overflow check. A flit with a chunk arriving
       during a hold is dropped whole and reported.
     - ``test_retrain`` (receive_ready_holds, 1 to 5 cycles at each
       width).
   * - 7
     - The initiator gives up after its last WACK was lost. The responder
       stays armed for ever, keeps its new lanes awake and blocks L0s and
       L1.
     - medium
     - A marker deadline at the responder, longer than the initiator's
       whole retry window and the marker's trip, with the relation between
       the timeout registers given in the specification.
     - Width model (dropped responses, deadline expiry). ``test_width``
       (last_wack_lost).
   * - 8
     - A WREQ repeated after a timeout gets a second WACK after the switch,
       which arms the receiver again for a MARKER that never comes.
     - medium
     - The responder keeps the last tag and its response, repeats the
       response for a repeated tag, and arms only on the first WACK of a
       tag.
     - Width model (invariant: no arming after the MARKER of the same
       tag). ``test_width`` (corrupted_width_blocks, lost responses
       repeat the request).
   * - 9
     - The receiver also went to P0s and woke only on seeing the
       transmitter's exit, so an L0s exit paid the P0s exit time twice and
       the first flit hit a receiver still in P0s.
     - high
     - P0s is a transmit state only. The receiver stays in P0 with idle
       detection and relocks on the FTS blocks.
     - ``test_l0s`` (l0s_exit_latency, full lane width, against the
       target).
   * - 10
     - Counted from the responder sending WACK, the link latency alone
       pushes the first flit at the new width past 16 cycles.
     - medium
     - The count starts when the WACK is on the initiator's receive lanes
       and ends when the first new-width word is on its transmit lanes.
     - ``test_width`` (upshift latency measured at every width, full
       lane width).
   * - 11
     - The receive path is nearer 16,000 to 19,700 cells than the planned
       14,000, which puts the default build at 25,000 to 30,300 cells.
     - medium
     - Wide data flops are not reset, the injector touches only the 41
       control bits of a lane, and the receive path is synthesized alone in
       its first landing.
     - ``make synth`` (figures in the README).
   * - 12
     - Two instances with full-width buses simulate at about 2,000 cycles a
       second, so full-width random seeds in every build push CI past ten
       minutes.
     - medium
     - Most seeds run on narrow lanes with scaled PHY times, each shipped
       build also runs full-width seeds, and the timer end values are
       tested in the activity unit's own bench.
     - Narrow lanes in most runs of ``dv/tests.list``, a full-width run
       per shipped build, the timer end values in the activity bench.
   * - 13
     - A retraining caused by a receive fault keeps assembling at the old
       width until the peer's TRAIN, as a requested one does, and delivers
       flits built from the words after the fault.
     - high
     - After a receive fault the receiver delivers nothing from the faulty
       slot until training has aligned it again. Only a retraining
       requested by software or the link layer keeps assembling until the
       peer's TRAIN.
     - Width model (data checked for its width, drops allowed only after a
       fault). ``test_faults`` (loss_of_lock_under_traffic,
       loss_of_lock_during_marker).
   * - 14
     - A port is reset and starts again from tag 0. Its first WREQ after
       training carries the tag the responder stored before, so it gets the
       old response and the receiver is not armed for the MARKER that
       follows.
     - medium
     - The responder discards its stored tag and response whenever it
       enters training, so the first WREQ after a training is always new.
     - Width model (reset of one port). ``test_width``
       (tag_repeated_after_reset).
   * - 15
     - A port built without x2 receives a CFG that reports receive width x2.
       It acks and comes up transmitting at a width it does not have.
     - medium
     - Such a port never sets its ack flag and goes to LINK_DOWN with an
       interrupt. The peer then times out to LINK_DOWN too.
     - Training model (port 0 built without x2). ``test_mixed``
       (x2_training_is_link_down).
   * - 16
     - The two ports run from clocks with a lasting frequency offset. With
       one word per cycle and no skip mechanism, the lane latency drifts out
       of its three-cycle window.
     - medium
     - None in the block, which can't detect it. The specification makes a
       shared frequency reference an interface condition of the system.
     - None possible in simulation. Stated as a condition.
   * - 17
     - An end whose search succeeds at once switches from TRAIN to CFG. The
       peer, still searching, receives no more TRAIN, never locks, and the
       training ends in LINK_DOWN although every lane works.
     - high
     - An end keeps sending TRAIN, with its found width in the status
       field, until the peer reports a found width or its CFG arrives, for
       at most three lock timeouts. Only then does it send CFG and start
       the configuration timeout.
     - Training model. ``test_training`` (dead_lane_training, a lane
       failed in one direction only).
   * - 18
     - A transmitter leaving L0s waits for the PHY to report P0 with no
       timer, so a lane that never reaches P0 holds the link in L0s exit
       for ever.
     - medium
     - The transmitter times the P0 report with its own 12-bit L0s timer,
       which is free during the exit, and trains on expiry.
     - ``test_l0s`` (p0_never_acknowledged_on_exit).
   * - 19
     - A receiver following the peer out of L0s misses every FTS block and
       relocks its lanes at new latencies. The flits that then arrive were
       counted on the lowest locked lane alone, so a flit sent while no lane
       was locked went unreported, and a switch to a lane at another latency
       could count flits twice or not at all.
     - medium
     - The count follows a rule: exactly the flits of which at least one
       chunk was received, plus those dropped for a receive hold. Each lane
       counts the flits it receives on its own, and a flit is reported when
       one lane is ahead of the reports. A flit with no chunk received is
       signalled only by the fault training.
     - ``test_faults`` (fts_count_too_small), the receive unit bench
       (test_l0s_exit_abandoned).
   * - 20
     - An upshift is requested while the lanes of the downshift just before
       it are in their guard period. The responder counts the TRAIN that
       such a lane delivered before it relocked on its way through P1 and
       checks the alignment before the relocked lane has reported, so it
       refuses with WNAK (reason 5) although every lane lies in the window.
     - medium
     - A new lane's TRAIN counts only while the lane stays locked, so a
       relocked lane is trained afresh. The initiator keeps its guard lanes
       awake and sends TRAIN on them at once.
     - ``test_target_race`` (target_written_during_negotiation,
       upshift_in_downshift_guard at each cycle of the guard, from either
       end).
   * - 21
     - A lane loses lock or goes idle during configuration. The receiver
       stopped at that slot as after a fault, so a CFG on seven of eight
       lanes was never taken and the training ended in LINK_DOWN.
     - medium
     - In training with the checks off, a slot is voted on the usable lanes
       carrying a control block when they are more than half of the active
       lanes. The lost lane is not used again until the next training
       alignment, so reaching L0 with it gives a receive fault.
     - ``test_training`` (cfg_majority, cfg_lane_lost).
   * - 22
     - The link layer raises ``ll_retrain_req`` in L1_ENTRY. The request was
       taken only in L0, so it was lost and the link went to L1.
     - high
     - A retraining request acts in every link state. Before the L1 commit
       point it abandons the entry and trains at once, after it the request
       is kept until L1 is reached. The same holds for ``CMD.RETRAIN``.
     - ``test_l1`` (retrain_in_l1_entry, every point and both sources). L1
       model (retraining request before, in and after the commit point).
   * - 23
     - Software writes ``CMD.WAKE`` in L1_ENTRY in the cycle the L1REQ is
       granted, or the cycle a crossed L1REQ arrives. The state takes the
       other branch, the one-cycle wake is lost, and the port can go on to
       commit and reach L1.
     - medium
     - Before the commit point a ``CMD.WAKE`` is kept until the entry is
       abandoned, and the commit transitions already require that nothing
       withdraws.
     - Formal proof of the L1 withdrawal (``make formal``, power_lanes,
       task withdraw). L1 model (wake before the commit point).
   * - 24
     - A WREQ reaches a port in L1_ENTRY after its commit point. The width
       responder answered it, and its WACK or WNAK, which go ahead of EIDLE,
       could hold off the port's EIDLE for as long as WREQs kept coming, and
       a new-tag WACK would arm the receiver of a port going to L1.
     - low
     - Once a port's own EIDLE with target L1 is due, its responder ignores
       a WREQ. An answering end still waiting for the requester's EIDLE
       handles one as in L0, as before.
     - Formal proof of the bounds after the L1 commit point (``make
       formal``, power_lanes, task committed). L1 model (WREQ after the
       commit point).
   * - 25
     - On an L0s exit a receive lane delivers its FTS, loses lock and
       relocks at another latency before the exit aligns. Its FTS still
       counted, so the alignment used the old offset and the lane's words
       could be placed in the wrong slot.
     - high
     - An FTS counts for the exit only while its lane stays locked, so a
       relocked lane must deliver a new FTS, or the receive L0s timer
       expires and the port trains.
     - ``test_l0s`` (lane_relocks_in_fts_run, early and late relock at x8
       and x4). With the fix taken out, three of its four default-build
       runs fail.
   * - 26
     - An answering end commits to L1, and the requester's EIDLE reaches it
       late in its wait, after which a lane is slow to report P1. A wake or
       retraining request after the commit point then takes up to two
       handshake timeouts, past the stated bound of ``L1_HS_TIMEOUT`` + 16.
     - low
     - The bound after the commit point is 2 × ``L1_HS_TIMEOUT`` + 16. The
       block is unchanged.
     - ``test_l1_bound`` (answerer_wake_after_both_timeouts, by a flit,
       ``CMD.WAKE`` and ``ll_retrain_req``) reaches the two-timeout case.
       ``test_l1`` (retrain_in_l1_entry) and the formal proof power_lanes
       (task committed, timeouts of 1 or 2) check the tighter figure in the
       usual case.

Olivares-RPL design review
==========================

The Olivares-RPL architecture was reviewed before design work by a reviewer
who had no part in it, with the requirements, the plan and the link-layer
side of the Olivares-LPM interface specification. Rows R1 to R7 are those
findings, each fixed in the plan before the units were designed. The
specification then took decisions of its own (INIT flits without common
fields, an ACK flit below new DATA in the transmit priority, the ACK
schedule, the NAK rules, replay merging and the retry count), so it was
reviewed again by a second reviewer with no part in it, working from the
requirements, the plan and the specification alone. Rows R8 to R16 are that
review's findings, fixed in the specification and the RTL.
Row R17 was found later by a formal proof and fixed in release 1.1, whose
receive rule was reviewed with the Olivares-MTL plan (section Olivares-MTL
below).

The Murphi model of the protocol is run by ``make model``. Top-level tests
run on the pair bench (two layers joined through a flit-channel model), and
unit benches are named by their folder.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - INIT exchange: one end goes running on the peer's INIT without ever
       sending one that says so. The peer keeps sending INITs, and the
       running end takes each as a peer reset and flushes, possibly for
       ever. Also when INITs cross.
     - high
     - ``SEEN`` flag in INIT. An end goes running on an INIT with
       ``SEEN`` or on any ACK or DATA flit, then sends an ACK. A running
       end answers an INIT with ``SEEN`` by an ACK, and only an INIT
       without ``SEEN`` is a peer reset.
     - Murphi model (lost, crossed and repeated INITs, one-sided reset).
       ``test_rpl_review`` (r1_start_order, r1_crossed_short_interval,
       r1_lost_inits), ``test_rpl_init`` (start_order,
       short_init_interval, lost_inits).
   * - R2
     - Receive VC switching: VC 1 stalled, VC 0 ready only in odd cycles.
       The layer swaps its presented flit every cycle and VC 0 never
       transfers.
     - high
     - Keep the presented flit and switch only to a VC whose head is valid
       and whose ready is high. The second review (R9) found this still
       livelocks and added a hold.
     - ``test_rpl_review`` (r2_stalled_and_odd), ``test_rpl_switch``,
       ``test_rpl_review_pairs``, unit bench rpl_rxbuf
       (test_stalled_vc_does_not_block, test_ready_patterns).
   * - R3
     - The last DATA flit of a burst fails its CRC. No later flit opens a
       gap and ACK flits carry no sequence number, so it waits for the
       replay timeout, past the stated bound.
     - medium
     - NAK from the next unseen number on a CRC failure or a drop report.
       ACK flits carry the sender's next sequence number, and an idle
       sender with unacknowledged flits sends one ACK flit.
     - ``test_rpl_review`` (r3_last_flit at three latencies, and with
       ``ACK_DELAY`` 0 and 255),
       ``test_rpl_perf`` (single corrupt flit, dropped flit, lost tail,
       each against its bound).
   * - R4
     - Retry limit: retraining, then the link-up replay counts as another
       retry and requests the next retraining at once, in a loop while the
       peer can't acknowledge.
     - medium
     - The link-up replay is not a retry. Retry counts clear on the request
       and on link-up. At most one retraining request until the
       acknowledgement advances.
     - Murphi model (retry limit). ``test_rpl_review`` (r4_retry_limit),
       ``test_rpl_init`` (retry_limit), ``test_rpl_limits``
       (retry_limit_edges, one request after exactly ``RETRY_LIMIT`` + 1
       runs at 0 and 15).
   * - R5
     - Replay start: reading the replay RAM a cycle ahead can fall in a
       cycle that writes a new DATA flit, so the one-port RAM would be read
       and written at once.
     - medium
     - The read-ahead takes a cycle that loads no new DATA flit (one dead
       cycle per run, counted in the bounds).
     - RAM checker (one access per cycle) in every run.
       ``test_rpl_review`` (r5_replay_under_saturation), unit bench
       rpl_txr.
   * - R6
     - Quiesce: the acknowledgement ignored undelivered flits in the local
       receive buffer, so the peer's quiesce could never complete and every
       L1 attempt failed after its timeout.
     - medium
     - The acknowledgement also needs the receive buffer empty and every
       freed slot returned.
     - ``test_rpl_review`` (r6_quiesce_drain, with a stalled consumer and
       with lost credit returns), ``test_rpl_quiesce`` (a monitor of the
       idle conditions that show at the ports, under random requests). The stack bench with a real LPM is not
       part of this table yet.
   * - R7
     - Budget: two CRC trees of about 40,400 XOR gates each, the output
       register and its source mux leave no margin under 100,000 cells.
     - medium
     - Budget set at 110,000 cells. Output register clock-gated. The two
       paths synthesized alone first.
     - ``make synth-rpl-tx``, ``make synth-rpl-rx``, ``make synth-rpl``.
   * - R8
     - An INIT with ``SEEN`` waits in the output register (the LPM is not
       taking flits) when its end goes running, and the peer's port is
       reset. After the link returns the stale INIT reaches the reset peer,
       which goes running on it and takes old-run DATA flits as new.
     - high
     - An end never goes running while an own INIT is in the output
       register or enters it. The cause is kept until the INIT has gone,
       and flits arriving meanwhile are discarded.
     - Unit bench rpl_link (test_init_held, and the random test, which must
       see kept causes). ``test_rpl_init`` with short INIT intervals.
       ``test_rpl_rules`` (kept_cause, with the link kept up and with the
       link falling before the INIT is taken).
   * - R9
     - Receive switching livelocks: ready of VC 0 high in even cycles and
       of VC 1 in odd cycles. Each switch presents the new payload a cycle
       after the decision, when its ready has fallen again.
     - high
     - A payload is presented for 8 cycles before it can be replaced, and
       a replaced VC is passed over until its ready is next high. The
       progress bound is stated (10 × ``NUM_VC`` cycles).
     - ``test_rpl_switch`` (consumers ready once in every 2 and 3 cycles,
       every phase), ``test_rpl_review_pairs``, ``test_rpl_replay``
       (credit_exhaustion beside a stalled VC), unit bench rpl_rxbuf.
   * - R10
     - A layer enabled while its link is in L1 never wakes it, because
       INITs were sent only while ``ll_link_up`` was high, and a layer in
       INIT could acknowledge quiesce.
     - high
     - INITs are presented whatever the link state, so the first one wakes
       the link, and a layer in INIT never acknowledges quiesce.
     - Unit bench rpl_link (test_init_exchange with the link down,
       test_quiesce). ``test_rpl_rules`` (init_cadence, an INIT presented
       with ``ll_link_up`` low), ``test_rpl_flush``
       (quiesce_outside_running, no acknowledgement in INIT). A test with
       a real LPM in L1 is not yet run.
   * - R11
     - A corrupt ACK flit on an idle link makes the receiver NAK a number
       the peer has not used. The NAK timeout repeats it for ever, so the
       link never falls silent and never enters L0s or L1.
     - medium
     - No repeat when nothing is known to be missing (*n* equals *a*).
     - ``test_rpl_review`` (r11_idle_after_repair: a lost flit, a flit
       lost twice, a corrupt and a dropped ACK flit on an idle link, then
       no flit and no NAK timeout for 3,200 cycles) on all four builds.
       Unit bench rpl_seq (random traffic with bad flits against its
       model).
   * - R12
     - The transaction layer presents a payload in the cycle the LPM commits
       to L1 with the registered acknowledgement still high, so L1 is
       entered while the layer holds a flit.
     - medium
     - ``ll_quiesce_ack`` falls in the same cycle as ``s_tx_valid`` rises
       (and with ``ll_quiesce_req``).
     - Unit bench rpl_link (test_quiesce, and the random test, which must
       see acknowledgements dropped by a payload). Port checker
       (quiesce_ack_no_payload) in every pair-bench run.
   * - R13
     - One VC's credit return is lost while another VC's returns keep
       changing. Every header returns the changing VC, and its increases
       keep restarting the one refresh timer, so the first VC stays blocked.
     - medium
     - Headers alternate between a turn over the changed VCs and a turn
       over all VCs, so every count goes out in every 2 × ``NUM_VC``
       headers.
     - Unit bench rpl_link (test_credit_turns) and the link checker
       (a_credit_turn) in every run. ``test_rpl_replay``
       (lost_credit_refresh), ``test_rpl_rules`` (credit_returns, every
       header's return at the ports).
   * - R14
     - The LPM holds ``ll_link_up`` low through L1_ENTRY. An entry that ends
       in a fault training then counted as L1, so flits lost in flight were
       not replayed, and the frozen ACK timer kept an owed ACK from going
       out, so the handshake always timed out.
     - medium
     - Every rise of ``ll_link_up`` replays the unacknowledged window. The
       ACK timer and the INIT interval count while the link is down.
     - Unit bench rpl_txr (link drops for faults and for L1), unit bench
       rpl_link (test_ack_schedule). ``test_rpl_traffic`` (fault and
       quiesce episodes), ``test_rpl_replay`` (link_down_in_run),
       ``test_rpl_rules`` (timers_with_link_down, an owed ACK flit
       presented on time with the link down).
   * - R15
     - The receive latency bound of 2 cycles can't hold when round robin
       presents another VC's waiting payload first.
     - low
     - The bound is stated for a port with no other VC waiting with its
       ready high.
     - ``test_rpl_perf`` (receive latency, one VC).
   * - R16
     - "Cumulative acknowledgement" in the retry rule could be read as the
       local receiver's, so two-way traffic would clear the retry count and
       a failing direction would never retrain.
     - medium
     - The specification names the peer's acknowledgement of this end's
       flits.
     - Unit bench rpl_txr (retry count against its model),
       ``test_rpl_review`` (r4_retry_limit).
   * - R17
     - The receive switching bound of 10 × ``NUM_VC`` cycles was argued, not
       proved. The proof finds a VC whose ready is high once in every 8
       cycles waiting 23 cycles at ``NUM_VC`` 2: its ready comes one cycle
       before the presented VC's 8-cycle hold ends, and the switched-in
       payload then waits for its next ready. At ``NUM_VC`` 3 and 4 runs by
       hand found waits beyond 62 and 100 cycles.
     - medium
     - Release 1.1 replaces the hold and the passed-over mask with a rule on
       the consumer (a ready, once high, stays high until a payload of its
       VC transfers) and an immediate switch to a VC with a valid head and
       ready high, round robin among those. A VC with a valid head and
       ready high transfers within max(``NUM_VC`` − 1, 1) cycles.
     - ``make formal`` (``rpl_rxbuf_bound_vc1`` to ``_vc4`` and
       ``rpl_rxbuf_order_vc1`` to ``_vc4``, unbounded), ``test_rpl_wait``
       on ``NUM_VC`` 1 to 4, ``test_rpl_review`` (R2 and R17 ready
       patterns), the consumer rule asserted on the port in every run.

Olivares-MTL
------------

The Olivares-MTL plan, with the replay layer's new receive rule, was
reviewed before design work by a reviewer who had no part in it, with the
requirements, the plan and the replay layer's architecture. Rows M1 to M4
are the findings, each fixed in the plan before the units were designed.
Row M1 also added the two-credit level to Olivares-RPL release 1.1.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - With one VC 0 credit left, flit F1 (a WRITE) is sent in cycle t while
       ``tx_credit[0]`` still reads high, so a second WRITE opens the next
       VC 0 flit in t and takes the shared data field. From t+1 there is no
       credit, READ_DATA can't be packed, the completer fills and VC 0
       stops draining. With both ports reading and writing each other, each
       waits on the other.
     - high
     - Olivares-RPL exports ``tx_credit_two`` per VC. The data field is
       taken in a cycle a flit of that VC is sent only on that level. A
       header-only flit without credit waits in its own VC's slots.
     - ``make model`` (``mtl_m1``, and its copy without the rule, which
       deadlocks), ``test_mtl_review`` (``m1_single_credits``), packer unit
       bench (``test_credit_starved_vc``), ``test_mtl_perf`` (97 % one way),
       ``test_rpl_credit_two`` and ``make formal`` (``rpl_link_prove``) for
       the level itself.
   * - M2
     - Two peers send ATOMIC ADD of 1 to one address through two ports of a
       die. Both completers read 7 and write 8, so an increment is lost and
       two CAS lock attempts both succeed. An ordered write could also land
       between an atomic's read and its write-back.
     - high
     - Atomics go to the memory port as one request with operation, size
       and operands, and the old value comes back. The memory performs
       them where every port and local agent meet. An atomic counts as a
       write for conflicts and fences.
     - ``test_mtl_review`` (``m2_atomic_contention``: ADD from the peer and
       from a second port's completer driven by the bench, every old value
       against a serial order), ``test_mtl_traffic`` (every operation and
       size).
   * - M3
     - A port is reset alone. The memory is not reset, so a read issued
       before the reset returns with an entry number after the link is
       back and is taken as the answer to the new request in that entry. A
       stale write could also land after a newer one.
     - high
     - ``mem_idle`` input. After reset the completer issues nothing and
       drops every memory response until it has seen ``mem_idle`` high.
       The local agents' record of outstanding requests is reset with the
       layer.
     - ``make model`` (``mtl`` and ``mtl_issue``, and copies without the
       rule, which fail), ``test_mtl_reset``, ``test_mtl_review``
       (``m3_port_reset``), ``test_mtl_model_cases``
       (``stale_response_after_reset``), completer unit bench
       (``test_mem_idle_after_reset``).
   * - M4
     - A reads from B while B writes to A. A's VC 0 flit holds one READ and
       its VC 1 flit one WRITE_DONE, each header-only flit yields to the
       other, and nothing goes until ``PACK_WAIT`` expires, so request
       latency becomes 5 cycles on an idle link.
     - medium
     - A part-filled header-only flit yields only to a flit that can go
       now (with data, or full). Between two part-filled header-only flits
       the older goes at once.
     - Packer unit bench (``test_read_and_write_done``), ``test_mtl_review``
       (``m4_header_flits_do_not_wait``), ``test_mtl_perf``
       (``latency_idle``).
