Olivares-LPM design description
===============================

The block is seven units and a top, ``olv_lpm``, that only instantiates and
wires them. Everything runs on one clock. The data path is two units, the
transmit steering and injector (``olv_lpm_tx``) and the receive path
(``olv_lpm_rx``). The control units are the register file
(``olv_lpm_regs``), the activity monitor and timer bank
(``olv_lpm_activity``), the power-state controller (``olv_lpm_power``), the
width negotiation engine (``olv_lpm_width``) and the retraining state machine
(``olv_lpm_retrain``). Shared constants (type codes, field positions, widths,
states and injector source numbers) live in ``olv_lpm_defs.vh``.

This page explains how the units work together. What is seen at the block's
ports and registers is in the Olivares-LPM interface specification.

What passes between units
-------------------------

Every signal below is driven from a flop in its source unit unless the table
says it is combinational. A pulse is high for one cycle.

Injector requests
~~~~~~~~~~~~~~~~~

Six sources ask the injector in ``olv_lpm_tx`` for control slots. Each source
has a request (``src_req[k]``), a 32-bit message (``src_msg``, slice *k*)
and a grant (``src_grant[k]``). The message carries the type code and
payload; the injector fills in the slot field and the CRC, and the lane
number of TRAIN and FTS blocks. A request is a level, normally held until granted,
and the message must not change while the request is high and ungranted.
A source may withdraw an ungranted request (the width engine does so at
training entry), because the grant is decided in the cycle it is given. The
grant is high in exactly the cycle in which the block is on the lanes. A
source that holds its request after a grant gets another block in a later
slot, which is how training sends TRAIN in every slot.

.. list-table:: Sources in priority order
   :header-rows: 1

   * - Index
     - Source
     - Owner
     - Blocks
   * - 0
     - ``MARKER``
     - width
     - MARKER
   * - 1
     - ``TRAIN``
     - retrain
     - TRAIN, CFG
   * - 2
     - ``WRESP``
     - width
     - WACK, WNAK
   * - 3
     - ``PRESP``
     - power
     - L1ACK, L1NAK
   * - 4
     - ``PREQ``
     - power
     - L1REQ, EIDLE, FTS
   * - 5
     - ``WREQ``
     - width
     - WREQ

The injector grants at most one source per slot, only at a flit boundary.
Sources other than ``PREQ`` are granted only while ``tx_ctrl_en`` is high,
which lets the power controller own the lanes during L0s entry and exit. A
control block goes out on each active lane that is on and reports P0, and a
lane that is not stays in electrical idle, so training can run with a dead
lane. A data slot needs every active lane on and in P0.

Transmit control
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``tx_flit_en``
     - power, tx
     - A new flit may start. A flit in progress does not look at it, so
       training entry completes the flit.
   * - ``cfg_enable``
     - regs, power and tx
     - ``CTRL.ENABLE``. While it is low no flit starts or goes on and
       ``s_tx_ready`` is low.
   * - ``tx_ctrl_en``
     - power, tx
     - Sources other than ``PREQ`` may be granted.
   * - ``tx_lane_on``
     - power, tx
     - Per lane: the lane carries words. A lane that is off, or whose PHY does
       not report P0, is held in electrical idle.
   * - ``tx_train_lanes``
     - width, tx
     - Lanes outside the active set that carry TRAIN in every slot (upshift),
       and the MARKER in a marker slot. This is ``width_tx_wake``.
   * - ``tx_width_load``, ``tx_width_value``
     - retrain, tx
     - Pulse: set the steering width at the next flit boundary.
   * - ``tx_width``
     - tx, all
     - Current steering width. It changes in the cycle after a width load is
       applied or a MARKER is sent, and the MARKER's new width applies from
       the slot after the marker.
   * - ``tx_flit_busy``
     - tx, power and activity
     - Some chunks of a flit have been sent and the flit is not complete.
   * - ``tx_req_pending``
     - tx, power and activity
     - Combinational OR of every request other than ``PREQ`` and ``TRAIN``.
       A pending control block starts an L0s exit.

An on lane outside the active set that is not a training lane carries IDLE,
which is what a lane in its guard period sends. An active lane with no flit
and no granted block also carries IDLE.

A flit in progress is abandoned in any cycle in which ``cfg_enable`` is low
or an active lane is off or not in P0. That cycle carries no data, the
phase counter returns to chunk 0 and the flit stays presented, so it goes
out whole once the port is back in L0. ``cfg_enable`` comes straight from
the register file because the power controller only drops ``tx_flit_en``
and ``tx_lane_on`` a cycle after DISABLED begins. For example, with
``ENABLE`` cleared in the second slot of a flit at x2, the lanes carry
chunks 0 to 3 and then IDLE, ``s_tx_ready`` stays low, and the flit is sent
again from chunk 0 after the next training. The peer sees a receive fault
and reports the chunks it got as a dropped flit.

Every other way out of L0 keeps the active lanes on and in P0 until the
flit in progress is out. Training requests every lane in P0. L0s entry
waits for ``tx_flit_busy`` to fall. L1 entry keeps the lanes on until its
EIDLE, which is granted only between flits, and so does a width change with
its MARKER. The lane check therefore only acts when a PHY leaves P0
unasked. A reset clears the phase counter by itself.

Receive events and status
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``rx_msg_valid``, ``rx_msg``
     - rx, control units
     - Pulse with a control message accepted by the majority rule on the
       active lanes, IDLE included. It follows its aligned slot by at most
       2 cycles, in slot order.
   * - ``rx_data_slot``
     - rx, retrain and activity
     - Pulse: a data slot arrived on the active lanes.
   * - ``rx_ctrl_reject``
     - rx, regs
     - Pulse: a control slot failed the majority rule.
   * - ``rx_lane_train``, ``rx_train_found``, ``rx_train_epoch``
     - rx, retrain and width
     - Per-lane pulse: a valid TRAIN arrived on that lane, one cycle after
       its word on ``phy_rx_data``. The found-width field and the training
       epoch are those of the lowest lane with a pulse.
   * - ``rx_peer_train``
     - rx, power
     - Pulse: a valid TRAIN arrived on an active lane while ``rx_check_en``
       is high, so the peer has entered retraining.
   * - ``rx_fault``
     - rx, power
     - Pulse, only while ``rx_check_en`` is high or in the first slot after
       an L0s exit, which the power control has not yet seen. The slot of
       the cycle in which following starts is skipped, because the checks
       are already off there and the exit wait has not begun. The causes
       are an active lane that lost lock or went to electrical idle, active
       lanes that disagreed on the block type, a control slot inside a flit,
       a control slot that failed the vote while armed, and a MARKER that
       arrived unarmed or with a wrong width or tag. From
       the faulty slot on the receiver delivers nothing until a training
       deskew succeeds. A receiver that stopped while the checks were off,
       for example on idle lanes late in configuration, and is still stopped
       when they come on, gives the pulse in its first slot with the checks
       on, so a port that reaches L0 that way trains again.
   * - ``rx_drop``
     - rx, regs and ``ll_rx_drop``
     - Pulse per flit dropped whole after one of its chunks was received.
       In loss mode each lane counts the flits it sees, and a flit is
       reported whenever one lane is ahead of the reports.
   * - ``rx_check_en``
     - power, rx
     - Fault checks on the active lanes are on. They are on in L0, in
       L1_ENTRY until the peer's EIDLE with target L1, and in a requested
       training until the peer's first TRAIN, in each case except while the
       receiver follows the peer in L0s. A requested training is one started
       by ``CMD.RETRAIN`` or ``ll_retrain_req`` (one kept from L1_ENTRY
       included) or by a failed transmit L0s exit, while the receiver is
       checking or following, with no receive fault and no TRAIN from the peer
       in the entry cycle.
   * - ``rx_peer_idle``
     - power, rx
     - The receiver follows the peer in L0s, from the peer's EIDLE with
       target L0s on. It expects idle and loss of lock on its active lanes
       and realigns on the FTS blocks of the exit. Following carries on into a
       requested training, and can also start there, because the peer may
       still send flits after its FTS run. It ends when the exit is aligned,
       on a receive fault (expiry of the receive L0s timer included), or when
       the port enters any other state. When the exit is aligned in a
       requested training, the checks come back on and the receiver delivers
       until the peer's first TRAIN.
   * - ``rx_exit_done``
     - rx, power
     - Pulse in the cycle after the last active lane delivered its FTS. The
       alignment has been moved (later only) and applies from this cycle.
   * - ``rx_width``
     - rx, all
     - Current receive width.

Deskew and marker arming
~~~~~~~~~~~~~~~~~~~~~~~~

The receiver measures the slot offset of every lane from each valid TRAIN or
FTS that arrives on it, including one in the lane's first locked cycle. The
alignment is one 3-bit register, and a lane's delay is the alignment minus
the lane's offset, which must be 0, 1 or 2.

When the receiver starts to follow the peer in L0s, every lane's delay is
set to 2 and stays there until the exit. A lane is ready once it has
delivered a valid FTS while locked and has stayed locked since. The exit
applies in the cycle in which the last active lane gets ready: that lane's
offset is taken from its word as it arrives, the alignment moves later by
the smallest step of 0 to 2 that fits every active lane, and the new delays
apply from the next cycle. The slot after the last FTS is therefore handled
as in L0 at every lane latency of the window, also when the latest lane's
new delay is 0. For example, when every lane relocks at a latency that
gives it delay 0 and one lane locks only for the last FTS of the run, that
FTS arrives in cycle *c*, ``rx_exit_done`` pulses in *c* + 1, and the first
flit's slot in *c* + 1 is delivered.

Up to two slots after the exit are marked empty. There are two when an
active lane at a new delay of 2 delivered its FTS in the exit cycle, and one
when such a lane is at delay 1, or a lane at delay 2 delivered its FTS in the
cycle before. Only the first of these slots can show a word from before a
lane locked, and the peer sent FTS blocks in all of them, because every lane
has delivered an FTS of the same run. The decode still checks lock and
electrical idle on every active lane in these slots, because a lane that
drops lock there can relock at another latency before the first flit. The
one exception is a lane at delay 2 whose first ready FTS arrived in the exit
cycle, in the first slot, where its word may predate its lock
(``exit_unlocked``).

The delay of 2 while the exit is pending keeps the loss count off flits that
the exit delivers. Since the lanes are at most 2 cycles apart, an exit that
completes does so no later than one cycle after the first data word arrives
on the earliest lane, while a data word reaches the slot and the loss count
two cycles after it arrives. The loss count therefore sees only the chunks
of an exit that fails, and counts them as after a receive fault.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``dsk_train_req``, ``dsk_train_width``
     - retrain, rx
     - Pulse: align lanes 0 to *w*-1 afresh from their latest TRAIN offsets.
       On success the new alignment and receive width apply at once and a
       halted receiver is released.
   * - ``dsk_up_req``, ``dsk_up_width``
     - width, rx
     - Pulse: find an alignment for lanes 0 to *w*-1 that only moves later.
       On success it is kept for the marker.
   * - ``dsk_done``, ``dsk_fit``
     - rx, retrain and width
     - Pulse within 2 cycles of a request, with the result.
   * - ``rx_arm``, ``rx_arm_width``, ``rx_arm_tag``
     - width, rx
     - Pulse: expect MARKER with this width and tag.
   * - ``rx_disarm``
     - width, rx
     - Pulse: the marker deadline expired.
   * - ``rx_armed``
     - rx, width and regs
     - The receiver is armed. It is cleared by the marker, by a valid TRAIN
       on an active lane, or by ``rx_disarm``, and never by a local
       retraining.
   * - ``rx_marker_seen``
     - rx, width
     - Pulse in the cycle after the marker slot. The new width and alignment
       apply from the slot after the marker.

Link state, training and width
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``link_state``
     - power, all
     - The port's link state register.
   * - ``train_start``
     - power, retrain and width
     - Pulse: enter training. The width engine aborts its negotiation.
   * - ``train_busy``
     - retrain, power
     - Training runs.
   * - ``train_done``, ``train_fail``
     - retrain, power and width
     - Pulse: training ended in L0 or in link-down. With ``train_done`` the
       retrain unit has loaded the final transmit width in the same cycle.
   * - ``peer_l0s_cap``, ``peer_x2_cap``
     - retrain, power, width and regs
     - The peer's capabilities from its last CFG.
   * - ``width_tx_wake``, ``width_rx_wake``
     - width, power and tx
     - Lanes woken for an upshift on this end's transmit or receive side.
   * - ``width_busy``
     - width, power and regs
     - A negotiation runs in either role or starts in this cycle (a start
       of the initiator or a WREQ the responder takes), or the receiver is
       armed.
   * - ``tx_l0s_state``, ``rx_l0s``
     - power, activity and regs
     - Transmit L0s substate, and the receiver following the peer in L0s.

Activity and timers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``tx_busy``, ``rx_busy``
     - top, activity
     - Combinational activity of each direction: a flit presented or in
       progress or a control block pending, and a data slot or a non-IDLE
       message received.
   * - ``act_tx_l0s_expire``
     - activity, power
     - Pulse: the transmit direction was idle in L0 for ``L0S_IDLE`` cycles.
       Activity in the expiry cycle suppresses the pulse and restarts the
       count.
   * - ``act_l1_expire``
     - activity, power
     - Pulse: both directions were idle in L0 for ``L1_IDLE`` cycles, with the
       same rule.
   * - ``tx_tmr_exit_run``, ``act_tx_exit_expire``
     - power, activity
     - While the run level is high the transmit L0s timer counts the exit
       from zero, and pulses at ``EXIT_TIMEOUT``.
   * - ``rx_tmr_exit_run``, ``act_rx_exit_expire``
     - power, activity
     - The same for the receive L0s timer.

Events
~~~~~~

The event pulses ``ev_*`` go to the register file, which sets the matching
``IRQ_STATUS`` bit and counts retrainings and width failures. Drops and
rejected control slots come straight from ``rx_drop`` and ``rx_ctrl_reject``.
