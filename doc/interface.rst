Olivares-LPM interface specification
====================================

Olivares-LPM is the link power management controller of one x8 port of a
load-store scale-up link. It sits between the link layer and the PHY, carries
one 2,560-bit flit per cycle at x8, and decides the lane width, the low-power
states and retraining of its port. Two ports, one at each end of a link, talk
to each other only through control blocks sent on the lanes. This document
gives everything that can be seen at the block's ports and registers. The
microarchitecture is described in the Olivares-LPM design description.

Clock, reset and parameters
---------------------------

The block has one clock, ``clk``, the 320 MHz link-layer clock, and one
synchronous active-low reset, ``rst_n``. The APB slave runs on the same clock.
Every PHY signal is synchronous to ``clk``. The PHY owns its own clock
crossing and drives its outputs from flops.

The two ports of a link must run from one frequency reference. The lanes carry
one word in every cycle with no skip mechanism, so a lasting frequency offset
between the two clocks would move the lane latency out of its window. This is
an interface condition on the system, not something the block can detect.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LANE_W``
     - 320
     - Bits of one lane word. Every shipped build uses 320. Narrower values
       (at least 40) are used by proofs and most random simulation seeds.
   * - ``HAS_L0S``
     - 1
     - L0s support. A build without it never enters L0s and advertises in its
       configuration blocks that its receiver can't follow a peer into L0s.
   * - ``HAS_X2``
     - 1
     - The x2 width. A build without it refuses x2 requests and falls from x4
       straight to link-down in training.
   * - ``HAS_RESIDENCY``
     - 1
     - The residency counters. Without them those registers read zero.

The shipped builds are the default (every option in) and the three builds
with one option left out.

Ports
-----

A flit is ``8 * LANE_W`` bits. Chunk *i* of a flit is bits
``[i*LANE_W +: LANE_W]``, and lane *i* of a packed lane bus uses the same
slice. Per-lane power-state fields are two bits, lane *i* at ``[2*i +: 2]``.

.. list-table:: Link-layer side
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_tx_valid``
     - in
     - 1
     - A flit to transmit is presented.
   * - ``s_tx_ready``
     - out
     - 1
     - The flit is taken in this cycle.
   * - ``s_tx_data``
     - in
     - 8*LANE_W
     - Flit to transmit. Must be held while ``s_tx_valid`` is high and
       ``s_tx_ready`` low.
   * - ``m_rx_valid``
     - out
     - 1
     - A received flit is presented.
   * - ``m_rx_ready``
     - in
     - 1
     - Overflow check. Must be high whenever the link is up (see below).
   * - ``m_rx_data``
     - out
     - 8*LANE_W
     - Received flit.
   * - ``ll_quiesce_req``
     - out
     - 1
     - Asks the link layer to quiesce for L1.
   * - ``ll_quiesce_ack``
     - in
     - 1
     - The link layer is quiesced: its replay buffer is empty and every credit
       has been returned. It may drop the acknowledgement before the L1
       commit point to withdraw it.
   * - ``ll_retrain_req``
     - in
     - 1
     - Level. Each rising edge is a retraining request, in every link state
       (see Training, Entry).
   * - ``ll_link_up``
     - out
     - 1
     - The link state is L0 (including L0s).
   * - ``ll_rx_drop``
     - out
     - 1
     - One-cycle pulse for every flit dropped whole after at least one of
       its chunks was received (see Errors).
   * - ``irq``
     - out
     - 1
     - Level. Any enabled interrupt status bit is set.

The transmit stream follows the usual valid/ready rules: once ``s_tx_valid``
is high it stays high, with ``s_tx_data`` unchanged, until ``s_tx_ready`` is
high in the same cycle. ``s_tx_ready`` does not depend on ``s_tx_valid``.

The receive direction can't be stalled. The link layer must keep
``m_rx_ready`` high while the link is up. If it is low while a flit is
presented, that flit stays presented, unchanged, until ``m_rx_ready`` is high.
Every later flit that has a chunk arriving while the presented flit is held is
dropped whole when it completes, and each such drop gives one pulse on
``ll_rx_drop`` and one count in ``CNT_DROP``. The block never presents a
partial, duplicated or reordered flit.

.. list-table:: PHY side, per lane
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``phy_tx_data``
     - out
     - 8*LANE_W
     - Transmit word of each lane.
   * - ``phy_tx_ctrl``
     - out
     - 8
     - Block type of each transmit word: 1 for a control block, 0 for data.
       The PHY carries this bit in its own framing.
   * - ``phy_tx_eidle``
     - out
     - 8
     - The lane's transmitter is held in electrical idle. The word and block
       type are then don't-care.
   * - ``phy_tx_pstate_req``
     - out
     - 16
     - Requested transmit power state of each lane.
   * - ``phy_tx_pstate``
     - in
     - 16
     - Transmit power state the PHY reports for each lane.
   * - ``phy_rx_data``
     - in
     - 8*LANE_W
     - Receive word of each lane.
   * - ``phy_rx_ctrl``
     - in
     - 8
     - Block type of each receive word.
   * - ``phy_rx_lock``
     - in
     - 8
     - The lane's receiver is locked and its words are valid. The block
       takes a lane as locked only while ``phy_rx_pstate`` also reports it
       in P0, for its words, its lane status and its TRAIN and FTS blocks.
   * - ``phy_rx_eidle``
     - in
     - 8
     - Electrical idle detected on the lane. Detection works in P0 and P1.
   * - ``phy_rx_pstate_req``
     - out
     - 16
     - Requested receive power state of each lane.
   * - ``phy_rx_pstate``
     - in
     - 16
     - Receive power state the PHY reports for each lane.

Power states are coded P0 = 0, P0s = 1, P1 = 2 and off = 3. P0s is a
transmit state only, and a receive request never carries it. A request is a
level. The PHY acknowledges it by reporting the requested state, after a
latency of its own, and a request may change before it is acknowledged. The
block never puts data or a control block on a lane whose transmitter is not
reported in P0, and asserts ``phy_tx_eidle`` on every such lane.

A word that the peer sends on lane *i* in one cycle appears on the local
``phy_rx_data`` lane *i* some cycles later. Every lane's latency lies in one
window of three consecutive cycle counts, the same window for every lane and
every lock of the link, so two lanes are never more than 2 cycles apart. The
window's position is the PHY's own and is not needed by the block. A lane
that is not locked delivers words that the block ignores.

.. list-table:: APB3 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``
     - in
     - 1
     - Select.
   * - ``s_apb_penable``
     - in
     - 1
     - Access phase.
   * - ``s_apb_pwrite``
     - in
     - 1
     - Write.
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data.
   * - ``s_apb_pready``
     - out
     - 1
     - High in every access phase outside reset (no wait states), low
       during reset.
   * - ``s_apb_pslverr``
     - out
     - 1
     - An access to an unmapped address. Such a write changes nothing, and
       such a read returns zero.

Lanes, slots and widths
-----------------------

Each cycle of the active lanes is a slot. Every active lane carries the same
kind of word in a slot: a chunk of flit data on each, or a control block on
each. At x8 a flit takes one slot (lane *i* carries chunk *i*). At x4 it takes
two slots: lanes 0 to 3 carry chunks 0 to 3, then chunks 4 to 7. At x2 it
takes four slots: lanes 0 and 1 carry chunks 0 and 1, then 2 and 3, and so on.
The slots of one flit are consecutive, and a control slot only ever falls
between flits.

Widths are coded none = 0, x2 = 1, x4 = 2 and x8 = 3. A port has a transmit
width and a receive width, and the two directions of a link may run at
different widths. The active lanes of a width *w* are lanes 0 to *w*-1.

Each transmitter numbers its cycles with a free-running 3-bit slot counter,
and every control block carries the counter's value in the cycle it is sent.

Control blocks
--------------

A control block occupies the low 40 bits of a lane word. The other bits of the
word are don't-care, and a receiver ignores them. Bits 31:0 are the message
and bits 39:32 are its CRC-8.

.. list-table:: Control block layout
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Type code
   * - 10:8
     - Slot counter of the sender
   * - 31:11
     - Payload, by type (below). Unused payload bits are sent as zero and
       take part in the comparison of the majority rule.
   * - 39:32
     - CRC-8 over bits 31:0

The CRC polynomial is x^8 + x^2 + x + 1 (0x07), preset to 0xFF, with no final
inversion and no reflection. Message bit 31 is shifted in first.

The type codes are eight-bit words of the extended Hamming (8,4) code, so any
two differ in at least four bits. The all-zero and all-one words are not
used.

.. list-table:: Type codes and payload
   :header-rows: 1

   * - Block
     - Code
     - Payload fields
   * - IDLE
     - 0x87
     - none
   * - TRAIN
     - 0x99
     - 13:11 lane number, 15:14 sender's receive width found (0 while still
       searching), 16 sender's training epoch
   * - FTS
     - 0x1E
     - 13:11 lane number
   * - CFG
     - 0xAA
     - 12:11 sender's receive width, 13 ack, 14 sender's receiver can follow
       L0s, 15 sender supports x2, 16 sender's tie-break, 17 sender's
       training epoch, 18 echo of the receiver's epoch
   * - WREQ
     - 0x2D
     - 12:11 target width of the sender's transmit direction, 14:13 tag
   * - WACK
     - 0x33
     - 12:11 width, 14:13 tag
   * - WNAK
     - 0xB4
     - 12:11 width, 14:13 tag, 17:15 reason
   * - MARKER
     - 0x4B
     - 12:11 new width, 14:13 tag
   * - L1REQ
     - 0xCC
     - 16 sender's tie-break
   * - L1ACK
     - 0xD2
     - none
   * - L1NAK
     - 0x55
     - 17:15 reason
   * - EIDLE
     - 0xE1
     - 11 target state (0 for L0s, 1 for L1)

WNAK reasons are 1 width not supported, 2 a negotiation already in
progress, 3 an L1 handshake in progress, 4 a new lane did not lock or train
in time, 5 skew too large, 6 the link is not in L0. L1NAK reasons are 1 L1
disabled, 2 a width negotiation in progress, 3 the link layer did not quiesce
in time, 4 the port is not in a state that accepts L1.

Every block except TRAIN and FTS is sent identically on every active lane and
is accepted only when strictly more than half of the receiver's active lanes
carry a block with a valid CRC and an identical message in the same aligned
slot: both lanes at x2, three of four at x4 and five of eight at x8. A block
corrupted on exactly half of the lanes is therefore never accepted. TRAIN and
FTS carry their lane number and are checked lane by lane: a lane's TRAIN is
valid when its CRC is valid and its lane number equals the lane it arrived
on.

A MARKER is sent on the union of the old and the new active lanes. IDLE fills
a slot of the active lanes when there is no flit and no other control block
to send. It is also sent on a lane during its guard period.

Registers
---------

All registers are 32 bits wide. Reserved bits read zero and ignore writes.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 31:16 block code 0x4F4C, 15:8 major release (1), 7:0 minor release
       (0), so release 1.0 reads 0x4F4C0100
   * - 0x004
     - ``CAP``
     - RO
     - 0 L0s built, 1 x2 built, 2 residency counters built, 27:16 ``LANE_W``
   * - 0x008
     - ``CTRL``
     - RW
     - 0 ``ENABLE`` (0), 1 ``L0S_EN`` (0), 2 ``L1_EN`` (0), 3 ``TIE_BREAK``
       (0), 5:4 ``TARGET_WIDTH`` (3, x8)
   * - 0x00C
     - ``CMD``
     - WO
     - 0 ``RETRAIN``, 1 ``WAKE``. Writing 1 issues the command; reads zero.
   * - 0x010
     - ``STATUS``
     - RO
     - 2:0 link state, 5:4 transmit width, 7:6 receive width, 9:8 transmit
       L0s substate, 10 receiver following the peer in L0s, 11 width
       negotiation busy, 12 receive path armed for a marker, 13 peer's
       receiver can follow L0s, 14 peer supports x2, 19:16 last width-change
       result
   * - 0x014
     - ``LANE_STATUS``
     - RO
     - 7:0 receive lock, 15:8 receive electrical idle, 23:16 transmit lane in
       P0, 31:24 receive lane in P0, all as the PHY reports them
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0 link up, 1 link down, 2 retraining entered, 3 width change done, 4
       width change failed, 5 marker deadline expired, 6 L1 entered, 7 L1
       exited, 8 L1 entry abandoned, 9 flit dropped
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS`` (0)
   * - 0x020
     - ``L0S_IDLE``
     - RW
     - 11:0 idle cycles before a transmitter enters L0s (320)
   * - 0x024
     - ``L1_IDLE``
     - RW
     - 18:0 idle cycles before L1 entry starts (32,000)
   * - 0x028
     - ``L0S_EXIT``
     - RW
     - 7:0 ``FTS_COUNT`` (16), 27:16 ``EXIT_TIMEOUT`` (256)
   * - 0x02C
     - ``TRAIN_TIMEOUT``
     - RW
     - 15:0 ``LOCK_TIMEOUT`` (4,096), 31:16 ``CFG_TIMEOUT`` (4,096)
   * - 0x030
     - ``TRAIN_CFG``
     - RW
     - 3:0 ``CFG_COUNT``, acked CFG blocks to send before leaving
       configuration (4)
   * - 0x034
     - ``WIDTH_TIMEOUT``
     - RW
     - 11:0 ``RESP_TIMEOUT`` (256), 14:12 ``RETRY_COUNT`` (3)
   * - 0x038
     - ``UPSHIFT_TIMEOUT``
     - RW
     - 15:0 (4,096)
   * - 0x03C
     - ``MARKER_DEADLINE``
     - RW
     - 15:0 (20,480)
   * - 0x040
     - ``L1_HS_TIMEOUT``
     - RW
     - 15:0 handshake timeout of L1 entry (1,024)
   * - 0x080
     - ``CNT_DROP``
     - RC
     - 15:0 flits dropped
   * - 0x084
     - ``CNT_REJECT``
     - RC
     - 15:0 control slots without a majority
   * - 0x088
     - ``CNT_RETRAIN``
     - RC
     - 15:0 retrainings entered
   * - 0x08C
     - ``CNT_WIDTH_FAIL``
     - RC
     - 15:0 width negotiations refused or timed out
   * - 0x0A0
     - ``RES_X8``
     - RC
     - Cycles in L0 with transmit width x8
   * - 0x0A4
     - ``RES_X4``
     - RC
     - Cycles in L0 with transmit width x4
   * - 0x0A8
     - ``RES_X2``
     - RC
     - Cycles in L0 with transmit width x2
   * - 0x0AC
     - ``RES_L0S``
     - RC
     - Cycles with the transmitter in L0s
   * - 0x0B0
     - ``RES_L1``
     - RC
     - Cycles in L1
   * - 0x0B4
     - ``RES_TRAIN``
     - RC
     - Cycles in training

Values in parentheses are reset values. The error counters (``CNT_*``) are
16 bits and saturate. The residency counters (``RES_*``) are 32 bits and
wrap. Access RC means read-only, and any write clears the register. The
residency registers read zero in a build without them, and writing them
does nothing.

Link states are coded DISABLED = 0, TRAINING = 1, L0 = 2, L1_ENTRY = 3, L1 = 4
and LINK_DOWN = 5. Transmit L0s substates are L0 = 0, entry = 1, L0s = 2 and
exit = 3. Width-change results are none = 0, done = 1, refused by WNAK = 2,
timed out = 3, aborted by retraining = 4 and refused locally (target not
supported) = 5.

Software and hardware on one field
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a write-1-to-clear of an ``IRQ_STATUS`` bit meets a new event for the
same bit in one cycle, the event wins and the bit stays set. When a write to
a counter meets an increment in one cycle, the counter reads 1 afterwards,
so the event is not lost.

A write to a timer or timeout value takes effect at once: a running timer
compares its count with the new value from the next cycle on, and expires
then if its count has already reached it.

A write to ``TARGET_WIDTH`` starts a width negotiation toward the new target
in L0. During a negotiation the new value is kept and a new negotiation
starts after the current one ends. Clearing ``L0S_EN`` stops new L0s entries
and does not force a transmitter out of L0s. Clearing ``L1_EN`` stops new L1
entries and does not wake a link in L1.

Clearing ``ENABLE`` takes the port to DISABLED at once from any state. From
the cycle after the write's access phase ``ll_link_up`` and ``s_tx_ready`` are
low, and every lane goes to electrical idle one cycle later. A received
flit whose last chunk enters the receive assembly by the cycle after the
access phase is handled as usual, so it is presented two cycles after the
access phase at the latest, or dropped if a chunk of it arrived during a
hold. Every flit still in the assembly after that cycle is dropped whole
and reported. A presented flit is not dropped. It stays presented,
unchanged, in DISABLED and in any later state, until ``m_rx_ready`` is high
or ``rst_n`` is low. A flit presented on the transmit side stays presented
and is not taken. A flit of which only some slots went out is sent again
whole, from chunk 0, after the next training.

Reset
-----

While ``rst_n`` is low the block accepts nothing. ``s_tx_ready``,
``m_rx_valid``, ``s_apb_pready``, ``ll_quiesce_req``, ``ll_link_up``,
``ll_rx_drop`` and ``irq`` are low, every ``phy_tx_eidle`` bit is high, and
every lane's transmit and receive power-state request is off. The same holds
in the cycle after reset ends, except that ``s_apb_pready`` follows the APB
protocol from that cycle on. After reset the link state is DISABLED until
software sets ``ENABLE``, so timer values can be programmed first.

Operation in L0
---------------

In L0 the transmitter sends one flit after another on its active lanes and
sends IDLE in any slot that has neither a flit nor a control block. Control blocks go out in their own slots,
only between flits, one block per slot. When several are pending the order
is MARKER, then TRAIN and CFG, then the responses (WACK, WNAK, L1ACK,
L1NAK), then L1REQ, EIDLE and FTS, and WREQ last. A flit that is presented
while a control slot is sent waits one slot, which is the only cost of
control traffic in L0.

The receiver assembles the data slots of its active lanes into flits and
passes every control block that wins the majority vote to the control
logic. A control block that arrives in a state where this specification
gives it no meaning is ignored and has no effect. The only exceptions are
the receive faults listed under Errors.

In L0 every transmit lane outside the transmit width and every receive lane
outside the receive width is requested in P1, unless a width change or a
guard period keeps it awake. The two directions are handled apart, so lane
2 can be in P0 for transmit at x4 and in P1 for receive at x2.

Training
--------

Training brings both directions of the link from nothing to L0 at the widest
width that works, separately for each direction. Both ends always train
together, because the TRAIN blocks of one end take the other end into
training.

Entry
~~~~~

A port enters training (link state TRAINING, ``IRQ_STATUS`` bit 2, one count
in ``CNT_RETRAIN``) on any of these:

- ``ENABLE`` is set in DISABLED,
- a retraining request, that is ``CMD.RETRAIN`` or a rising edge of
  ``ll_retrain_req``, as in the table below,
- a receive fault in L0 or L1_ENTRY (see Errors),
- a valid TRAIN on an active receive lane in L0 or L1_ENTRY, which means
  the peer is training (while the receiver follows the peer in L0s, see
  L0s, Receiver),
- a failed L0s exit of the transmitter or the receiver,
- a wake from L1, and electrical-idle exit from the peer in LINK_DOWN.

A retraining request acts in every link state, so no rising edge of
``ll_retrain_req`` is lost:

.. list-table::
   :header-rows: 1

   * - Link state at the request
     - What the request does
   * - DISABLED
     - Nothing. Setting ``ENABLE`` starts a training.
   * - TRAINING
     - Nothing. The training that runs is not restarted.
   * - L0
     - Training at once.
   * - L1_ENTRY, before the commit point or in its cycle
     - The L1 entry is abandoned (``ll_quiesce_req`` falls, ``IRQ_STATUS``
       bit 8) and training starts at once. The peer takes the TRAIN on its
       active lanes, abandons its own handshake and trains too.
   * - L1_ENTRY, after the commit point
     - Kept. Training starts in the cycle L1 is reached, or when the entry
       fails into training, or in L0 if the port returns there.
   * - L1
     - Training at once, as for a wake (``IRQ_STATUS`` bit 7).
   * - LINK_DOWN
     - Training at once.

Transmit side
~~~~~~~~~~~~~

On entry the transmitter completes the flit in progress, then takes no
more flits (``s_tx_ready`` low) and sets its steering width to x8. Every
lane is requested in P0, and from then on every slot carries TRAIN on each
lane that reports P0. Lanes that are not yet in P0 stay in electrical idle,
so training runs with a dead lane. TRAIN carries the lane number and, in
its status field, the receive width this end has found, which is 0 while
the receiver is still searching.

Receive side
~~~~~~~~~~~~

The receiver tries x8, then x4, then x2 (x8 and x4 in a build without x2).
Each try lasts at most ``LOCK_TIMEOUT`` cycles. The first try starts in the
entry cycle and each later one in the cycle after the previous one fails. A
try at width *w* succeeds when every lane 0 to *w*-1 reports lock, has
delivered a valid TRAIN since the entry, and the latest TRAIN offsets of
those lanes fit the 2-entry deskew buffers (their slot offsets span at most
2). The skew check is made once the lanes are locked and trained, and a
misfit fails the try at once. A try whose timeout expires before the check
has passed fails. When the last try fails, the port goes to LINK_DOWN.

On success the width found becomes the receive width, the new alignment
applies, and the status field of every later TRAIN carries it. From then on
the receiver assembles data slots and votes control blocks on lanes 0 to
*w*-1, also while the port is still in configuration.

Until the search succeeds, what the receiver does depends on the cause of
the training:

- After a receive fault (loss of lock, unexpected electrical idle, framing
  error, unarmed or wrong marker, failed vote while armed, failed receive
  L0s exit) the receiver delivers nothing from the faulty slot on. A flit
  that is partly assembled is dropped whole and reported.
- After ``CMD.RETRAIN``, ``ll_retrain_req`` or a failed transmit L0s exit,
  the receive direction may still carry flits. The receiver keeps
  assembling and voting at its old width and alignment, and keeps its
  marker check, until the first valid TRAIN on one of its active lanes.
  Nothing is lost in either direction, because the peer completes its flit
  in progress before it sends TRAIN. A receive fault in this interval stops
  delivery as above.
- A receiver that follows the peer in L0s when such a training starts keeps
  following (``STATUS`` bit 10 stays set), and so does one that takes the
  peer's EIDLE with target L0s in the interval above. Its checks stay off,
  and its receive L0s timer runs as in L0. When every active lane has
  delivered a valid FTS and the alignment has moved, following ends, the
  checks come on in the next cycle, and the receiver delivers at that
  alignment as above until the first valid TRAIN. An expiry of the timer is
  a receive fault. A TRAIN that arrives while the receiver still follows
  ends nothing by itself, as in L0, and the search goes on as usual. Bit
  10 then stays set until the timer expires or the port leaves TRAINING.
- After the peer's TRAIN or a wake from L1 there is no flit in flight, and
  the receiver delivers nothing.

Configuration
~~~~~~~~~~~~~

Each end keeps a one-bit training epoch, which is 0 after reset and
toggles at every training entry. It goes out in every TRAIN and CFG. An
end also remembers the epoch of the latest TRAIN or CFG it has taken from
the peer in the current training, and sends it back in the echo bit of its
CFG.

An end keeps sending TRAIN after its own search has succeeded. It starts
configuration when it has seen, since the entry, either a valid TRAIN from
the peer with a non-zero status field or a counted CFG from the peer. If neither
has come within three ``LOCK_TIMEOUT`` periods of its own success, the port
goes to LINK_DOWN. The wait is long enough because the peer enters training
before its first TRAIN can reach us, and its own search lasts at most three
tries.

In configuration the end sends CFG in every slot on every lane in P0, and
``CFG_TIMEOUT`` runs from the first CFG. A CFG carries the sender's receive
width, the ack flag, the sender's capabilities (receiver can follow L0s,
x2 built) and its ``TIE_BREAK``. The ack flag is set from the first CFG
after a CFG from the peer has been accepted, and stays set.

A CFG is taken by the majority rule of Control blocks, on the lanes of the
width that the search found. It is taken when more than half of those lanes
carry a CFG with a valid CRC and an identical message in one aligned slot,
so seven of eight lanes are enough and four of eight are not. A lane that
has lost lock, shows electrical idle or carries a data word in that slot
takes no part in the vote and does not stop the configuration. A lane that
lost lock or went idle is then not used again until the next training
alignment, so a port that reaches L0 with it has a receive fault in its
first slot and trains again. A slot with such a lane and without a majority
of lanes carrying a control block stops the receiver until the next
training alignment, as a receive fault does.

A received CFG counts only when its echo bit equals the end's own current
epoch, so it was sent after the peer had seen this training. Any other CFG
is left over from an earlier training of the peer and is ignored. A
received CFG is then checked before it is used. If it reports a receive width
that this build can't transmit (x2 in a build without x2, or none), the
port never sets its ack flag and goes to LINK_DOWN at once.

The end leaves configuration for L0 when both hold:

- it has accepted a CFG with the ack flag set, or, with its own ack flag
  already set, an IDLE block or a data slot from the peer,
- it has sent at least ``CFG_COUNT`` CFG blocks with its ack flag set (a
  count of 0 is taken as 1).

The second condition keeps the slower end sending acked CFG blocks after it
has received the acked CFG of the faster end, so the faster end always sees
the ack. The IDLE or data slot covers the case where every acked CFG of the
slower end was lost, because the slower end only leaves after the faster
end's ack.

On leaving, the transmit width is the receive width reported in the peer's
latest CFG, and the peer's capabilities and tie-break are kept from it
(``STATUS`` bits 13 and 14). The two directions can settle at different
widths. The first slot at the new transmit width follows the last CFG. Transmit
lanes outside the transmit width carry IDLE in the 10 slots after the last
CFG (their guard period), and then go to electrical idle and P1. Receive
lanes outside the receive width go to P1.
``ll_link_up`` rises, ``IRQ_STATUS`` bit 0 is set, and the width engine
starts a width change toward ``TARGET_WIDTH`` if the transmit width differs.
``CFG_TIMEOUT`` expiring in configuration takes the port to LINK_DOWN.

LINK_DOWN
~~~~~~~~~

LINK_DOWN sets ``IRQ_STATUS`` bit 1. Every transmit lane is in electrical
idle and every lane of both directions is requested in P1, with
electrical-idle detection on. The port leaves LINK_DOWN for training on
``CMD.RETRAIN``, or on electrical-idle exit of receive lane 0: a cycle with
``phy_rx_eidle[0]`` low after at least one cycle in LINK_DOWN with it high.
The edge rule keeps a port from leaving LINK_DOWN while the peer is still
sending TRAIN from a training that is about to fail.

Width change
------------

Each end is the initiator for its own transmit direction and the responder
for its receive direction. The two roles run independently, so a width
change may run in each direction at once. A change runs only in L0 and
moves the transmit width toward ``TARGET_WIDTH``.

Initiator
~~~~~~~~~

The initiator starts a negotiation when the link is in L0, the transmit
width differs from ``TARGET_WIDTH``, no negotiation of its own runs, no L1
handshake is in progress at this end (L1_ENTRY), and the target has not
already failed since the last write of ``TARGET_WIDTH`` or the last
training. A target that this build does not support (x2 without
``HAS_X2``, or none), or x2 when the peer's last CFG reported no x2, ends
at once with result "refused locally", and no request is sent. A
transmitter in L0s leaves it to send the request.

Every new negotiation takes the next value of a 2-bit tag counter, which is
0 after reset, so the first negotiation after reset carries tag 1. The
initiator sends WREQ with the target width and the tag
and starts its response timer when the WREQ is on the lanes. The timer runs
for ``RESP_TIMEOUT`` cycles on a downshift and ``UPSHIFT_TIMEOUT`` plus
``RESP_TIMEOUT`` cycles on an upshift. On expiry it sends the same WREQ
with the same tag again, up to ``RETRY_COUNT`` times, so at most
``RETRY_COUNT`` + 1 requests go out. When the timer expires after the last
one, the negotiation ends with result "timed out".

A WACK or WNAK counts only if its tag is that of the running negotiation.
Any other response, and any response outside a negotiation, is ignored.

- WACK: the initiator asks for a MARKER with the new width and the tag. The
  MARKER goes out in the first free slot after the flit in progress, on the
  union of the old and new active lanes, and the steering width changes
  from the next slot. The result is "done" and ``IRQ_STATUS`` bit 3 is set.
- WNAK: the negotiation ends with result "refused by WNAK".

A negotiation that ends without a MARKER sets ``IRQ_STATUS`` bit 4, adds
one to ``CNT_WIDTH_FAIL``, powers down any lane it woke, and leaves the
transmit width as it was.

On a downshift the lanes that are dropped carry IDLE in the 9 slots after
the MARKER (their guard period), and then go to electrical idle and P1.

On an upshift the initiator requests P0 on the new lanes when it sends the
first WREQ. Once a new lane reports P0, it carries TRAIN in every slot
until the MARKER or the end of the negotiation.

An upshift may start while lanes that the downshift just before it took
out of use are still in their guard period. The initiator keeps those
lanes awake: they do not go to electrical idle or P1, their guard period
ends, and since they still report P0 they carry TRAIN from the first slot
after the WREQ. The responder trains them afresh (see Responder), so the
upshift runs as any other.

Responder
~~~~~~~~~

The responder keeps the tag of the last WREQ it handled and the response it
gave. It handles a WREQ that arrives in L0, or in L1_ENTRY where the L1
section says so, and ignores one in any other state. In L1_ENTRY that means
a WREQ before the port's commit point, or one that reaches an answering end
still waiting for the requester's EIDLE. Once the port's own EIDLE with
target L1 is due, a WREQ is ignored and gets no response.

When a WREQ arrives:

- With the stored tag and a stored response, the same response is sent
  again and nothing else changes. In particular a second WACK does not arm
  the receiver again and does not restart the marker deadline.
- With the stored tag while the responder is still waiting for new lanes,
  the WREQ is ignored.
- With any other tag, the request is new. Whatever the responder was doing
  for the stored tag ends (the receiver is disarmed and lanes woken for it
  go back to P1), the new tag is stored, and the request is handled as
  follows.

A new request for a width this build does not support gets WNAK (reason 1).
A new request at or below the current receive width gets WACK. A new
request above it wakes the new lanes (P0) and starts the upshift timer.
When every new lane reports lock and has delivered a valid TRAIN since the
wake and since its latest lock, the receiver looks for an alignment that
moves no lane earlier. If one fits, the responder sends WACK. If none fits
it sends WNAK (reason 5), and if ``UPSHIFT_TIMEOUT`` expires first it sends
WNAK (reason 4). After a WNAK the new lanes go back to P1.

A TRAIN counts only while its lane stays locked. This matters when the
upshift follows a downshift closely: the responder requested the dropped
receive lanes in P1 at the MARKER, and the WREQ wakes them again while
they may still be locked at their old latency, or on their way through P1.
A lane that loses lock after a TRAIN must deliver a new TRAIN after it
relocks, and its offset is measured from that TRAIN, so the alignment
check sees the latency of the current lock of every new lane. A lane that
never lost lock keeps the TRAIN it delivered.

The grant of the first WACK for a tag arms the receiver with the width and
tag, and starts the marker deadline. An armed receiver compares every
control slot with the expected MARKER on each of its current active
lanes. The MARKER is taken when more than half of those lanes carry it, and
the new width and alignment apply from the next slot. The copies on new
lanes of an upshift are not checked. Dropped receive lanes then go to P1.

The receiver stays armed until the MARKER, a valid TRAIN on an active lane,
expiry of the marker deadline, a new-tag WREQ, or the port going to
LINK_DOWN or DISABLED. A local training does not disarm it, because the
peer may already have sent the MARKER. On expiry of
``MARKER_DEADLINE`` the responder disarms, powers down any new lanes and
sets ``IRQ_STATUS`` bit 5.

The responder discards its stored tag and response, ends any upshift wait
and stops the marker deadline whenever its port enters training. The first
WREQ after a training is therefore always new, even when a reset peer
starts again from tag 0.

Abort by training
~~~~~~~~~~~~~~~~~

Training ends a running negotiation with result "aborted by retraining"
and withdraws any width request not yet granted. A MARKER that was granted
in the same cycle as the training entry, or before, counts as sent, the
change is done, and the peer's armed receiver takes it. Lanes woken for the
negotiation are simply kept awake by training.

L0s
---

L0s saves power on one transmit direction only. The transmitter enters it
alone, and the peer's receiver keeps its lanes in P0 and follows.

Entry
~~~~~

The transmitter enters L0s when its L0s idle timer expires while all these
hold: ``L0S_EN`` is set, the build has L0s, the peer reported that its
receiver can follow, the link is in L0, no width negotiation runs and the
receiver is not armed, no L1 handshake is in progress, and no flit or
control block is pending. The timer counts cycles without a flit presented,
a flit in progress or a pending control block, and restarts on any of them.
Activity in the expiry cycle wins, so nothing is entered.

The transmitter sends EIDLE with target L0s, then IDLE for the guard period
of 8 cycles, then asserts electrical idle and requests P0s on its active
lanes. Once the EIDLE request has been raised the entry completes, and a
flit that arrives meanwhile starts the exit right after.

Exit
~~~~

A flit presented, or any pending control block, starts the exit. The
transmitter requests P0 on its active lanes and runs its own L0s timer from
zero, which is otherwise idle during the exit. When every active lane
reports P0 it releases electrical idle, sends ``FTS_COUNT`` FTS blocks in
consecutive slots, and then resumes flits and other control blocks. If the
timer reaches ``EXIT_TIMEOUT`` before every active lane reports P0, the port
enters training.

Receiver
~~~~~~~~

On the peer's EIDLE with target L0s, the receiver follows the peer
(``STATUS`` bit 10): it stops its fault checks on the active lanes, expects
electrical idle and loss of lock, and assembles nothing. It leaves this
state when every active lane has delivered a valid FTS and the alignment
has been moved, later only, to fit the new offsets. Later FTS blocks of the
same exit are skipped, and the first data or other control slot is handled
as in L0.

An FTS counts only while its lane stays locked. A lane that loses lock
after its FTS may relock at another latency, so it must deliver a new FTS
after it relocks, and its offset is taken from that one. If no FTS reaches
it in time, the receive L0s timer expires and the port trains.

A TRAIN that arrives while the receiver follows the peer does not start a
training by itself. The peer's lanes are then out of electrical idle, so
the receive L0s timer runs, and the port trains when it expires. The first
cycle ``ll_link_up`` is low then comes ``EXIT_TIMEOUT`` + 2 cycles after the
first cycle ``phy_rx_eidle[0]`` is low.

The receive L0s timer counts the cycles in which the receiver follows the
peer and lane 0 is out of electrical idle, and restarts from zero whenever
lane 0 shows electrical idle. When it reaches ``EXIT_TIMEOUT`` the port
enters training as after a receive fault. The count includes the guard
period of the entry, which the relations under Timeouts allow for.

A build without L0s never enters L0s and ignores an EIDLE with target L0s.

L1
--

L1 puts every lane of both directions in P1. It needs both ends idle, no
width change in either role, and both link layers quiesced.

Request
~~~~~~~

When the L1 idle timer expires (no flit and no non-IDLE control activity in
either direction for ``L1_IDLE`` cycles in L0), ``L1_EN`` is set, no
negotiation runs in either role and the receiver is not armed, the port
enters L1_ENTRY and raises ``ll_quiesce_req``. A transmitter in L0s leaves
it first. If the link layer does not assert ``ll_quiesce_ack`` within
``L1_HS_TIMEOUT`` cycles, the entry is abandoned. Otherwise the port sends
L1REQ with its ``TIE_BREAK`` and waits up to ``L1_HS_TIMEOUT`` cycles for
the answer. If both the L1 timer and the L0s timer expire in one cycle, the
L1 request goes first.

Answer
~~~~~~

A port in L0 that receives L1REQ answers L1NAK when ``L1_EN`` is clear
(reason 1), or when a width negotiation runs in either role or its
receiver is armed (reason 2). Otherwise it enters L1_ENTRY, raises
``ll_quiesce_req`` and, once ``ll_quiesce_ack`` is high, answers L1ACK. If
the acknowledgement does not come within ``L1_HS_TIMEOUT`` cycles, it
answers L1NAK (reason 3) and returns to L0. A port in any state other than
L0 and L1_ENTRY ignores L1REQ.

A port in L1_ENTRY that receives L1REQ before sending its own L1REQ answers
it as above, since it is already quiescing. A port that receives L1REQ after
sending its own (crossed requests) compares tie-breaks. An L1REQ or a WREQ
received in the cycle the port's own L1REQ is granted is taken as received
after it, so such an L1REQ counts as crossed. The port with ``TIE_BREAK`` 1
ignores the peer's request and keeps waiting for its answer. The port with
``TIE_BREAK`` 0 drops its own request and answers L1ACK, as it is already
quiesced. If the two values are equal, which is a configuration error, the
receiving port answers L1NAK (reason 4) and abandons its own request, so
both ends return to L0.

Commit point
~~~~~~~~~~~~

Each end has its own commit point. For the requester it is the cycle in
which the L1ACK is accepted. For the answering end it is the grant of its
L1ACK. Before its commit point an end abandons the entry, returns to L0,
drops ``ll_quiesce_req`` and sets ``IRQ_STATUS`` bit 8 when:

- the link layer drops ``ll_quiesce_ack``, presents a flit, or software
  writes ``CMD.WAKE`` (withdrawal),
- L1NAK arrives (requester),
- a WREQ arrives, which is then handled as in L0,
- its handshake timeout expires.

A ``CMD.WAKE`` before the commit point is kept until the entry has been
abandoned, so it is not lost when the state handles another event in its
cycle. A retraining request before the commit point abandons the entry in
the same way, but the port enters training at once instead of returning
to L0 (see Training, Entry).

A withdrawal in the cycle of the commit point itself still counts, so L1 is
never committed with the acknowledgement low. An answering end that
withdraws answers L1NAK (reason 3). A requester that withdraws sends
nothing, and a committed answering end returns to L0 when its wait for
EIDLE times out. An answering end that withdraws in the cycle its L1ACK is
granted returns to L0 with the L1ACK already sent. The requester commits
on it, and when the requester's lanes go idle the answering end sees a
receive fault, so both ends meet in a training.

After the commit point nothing is withdrawn, and a flit, a wake or a
retraining request waits until L1 is reached. A kept retraining request
also acts when the end enters training because L1 was not reached in time,
or when it returns to L0.

The requester sends EIDLE with target L1. The answering end waits up to
``L1_HS_TIMEOUT`` cycles for that EIDLE, and if it comes sends its own EIDLE
with target L1. In this wait a repeated L1REQ is answered with L1ACK again,
and a WREQ shows that the requester has withdrawn, so the answering end
returns to L0 and handles the WREQ as in L0. A WREQ received in the cycle
the answering end's L1ACK is granted counts as one in this wait. If the wait
times out it also returns to L0 and releases the link layer. Any other WREQ
that reaches a port after its commit point is ignored.

Once an end has sent EIDLE with target L1, its transmit lanes carry IDLE
in the 8 slots after the EIDLE (the guard period), then go to electrical
idle and are requested in P1.
This always completes, even if training starts meanwhile, and such a
training sends its first TRAIN only after every transmit lane has reported
P1. The peer, which may already be in L1 with its receive lanes in P1, can
only see that training as electrical-idle exit, so the idle period must
come first. The receive lanes are requested in P1 when the peer's EIDLE
with target L1 has been accepted, and not before.

On the peer's EIDLE with target L1 the receiver stops its fault checks and
expects electrical idle. An EIDLE with target L1 that arrives outside
L1_ENTRY is ignored, and the electrical idle that follows is a receive
fault. An end reaches L1 (``IRQ_STATUS`` bit 6) when it has sent its
EIDLE, every transmit lane reports P1, and it has accepted the peer's
EIDLE (then every receive lane is requested in P1). If that has not
happened within ``L1_HS_TIMEOUT`` cycles of sending its EIDLE, the end
enters training. ``ll_quiesce_req`` stays high from the commit point until
the link is next in L0.

Wake
~~~~

An end in L1 wakes on a flit presented, ``CMD.WAKE``, a retraining request
(``CMD.RETRAIN`` or a rising edge of ``ll_retrain_req``), or
electrical-idle exit on receive lane 0 (lane 0 low after being seen high
since the peer's EIDLE was received). A wake seen after the commit point and
before L1 is kept and acts in the cycle L1 is reached. The wake is a
training pass, which the other end joins through electrical-idle exit, so
both directions return to L0 or end in LINK_DOWN within the training bound.
``IRQ_STATUS`` bit 7 is set when training starts.

The PHY must report electrical idle on a lane before a peer in L1 can have
left P1 again. Every end stays in electrical idle from its guard period
until its lanes report P1 and then P0 again, which is at least the PHY's
P1 entry and exit time.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - An active receive lane loses lock or shows electrical idle, without
       the peer's EIDLE or a MARKER that drops it
     - Receive fault: training and delivery stops. Flits are dropped whole
       and counted as given under Flits lost to a fault
   * - Active lanes disagree on the block type in one slot, or a control
       slot falls inside a flit
     - Receive fault
   * - MARKER while not armed, or with a width or tag other than expected
     - Receive fault
   * - Control slot without a majority while armed
     - Receive fault (it may have been the MARKER), counted in
       ``CNT_REJECT``
   * - Control slot without a majority, not armed
     - Counted in ``CNT_REJECT`` and ignored. The sender's timeout recovers
       a lost request or response
   * - Receive L0s exit timer expires
     - Receive fault
   * - Transmit lanes do not report P0 within ``EXIT_TIMEOUT`` on L0s exit
     - Training. The receive side keeps delivering until the peer's TRAIN,
       after following an L0s exit of the peer (see Training, Receive side)
   * - A control block that the state gives no meaning
     - Ignored
   * - ``m_rx_ready`` low while a flit is presented
     - Every flit with a chunk arriving during the hold is dropped whole
       and reported
   * - Link layer does not quiesce in time
     - L1 entry abandoned, ``IRQ_STATUS`` bit 8
   * - WNAK, or retries exhausted
     - Old width kept, result code, ``IRQ_STATUS`` bit 4
   * - Marker deadline expires
     - Receiver disarmed, new lanes powered down, ``IRQ_STATUS`` bit 5
   * - No width found, peer not found, or ``CFG_TIMEOUT``
     - LINK_DOWN, ``IRQ_STATUS`` bit 1

A fault is checked only while the receiver is checking its lanes: in L0
when it does not follow the peer in L0s, in L1_ENTRY until the peer's
EIDLE, and in a training started by ``CMD.RETRAIN``, ``ll_retrain_req`` or
a failed transmit L0s exit until the first valid TRAIN on an active lane,
except while it follows the peer in L0s.
No flit is lost, duplicated or reordered across a width change, L0s, L1 or
a requested training. A training caused by a fault can lose flits in flight,
and the link layer's replay recovers them.

Flits lost to a fault
~~~~~~~~~~~~~~~~~~~~~

From a receive fault until training aligns the receiver again, and while
the receiver follows the peer in L0s until the FTS blocks have aligned it,
nothing is delivered and every flit that arrives is dropped whole. A data
word that an early lane delivers before the exit completes is still held in
its deskew buffer when the exit's alignment applies, so its flit is
delivered and not counted.
``ll_rx_drop`` and ``CNT_DROP`` count the flits that the receiver dropped
after it had received at least one of their chunks, and the flits dropped
for a receive hold, and no other flits. A chunk is received when its data
word arrives on a lane of the width the peer sends at, while that lane is
locked and out of electrical idle. The flit in progress at the fault counts
when one of its chunks arrived before or in the faulty slot.

After the fault each lane counts the flits it receives on its own, from its
position within the flit, so a lane that relocks at another latency still
counts right. We report a flit whenever one lane has received more flits
than have been reported, so the count follows the lane that has received
the most and does not depend on any single lane. A lane that stops
receiving after it has seen data is not counted again until the receiver
is aligned again, and neither is a lane that falls more than three flits
behind the count. The count of flits lost to a fault is therefore exact as
long as one lane of the width stays locked and receives every flit that any
lane receives. Otherwise it can fall short, but it never exceeds the flits
received. The count of flits dropped for a receive hold is always exact.

A flit of which no chunk was received can't be counted. This is the case
for a flit sent while no receive lane was locked, for example after an L0s
exit with too few FTS blocks for the receiver to relock in time. What tells
the link layer that flits in flight may have been lost is the fault
training itself: ``ll_link_up`` falls and ``IRQ_STATUS`` bit 2 is set. The
registers do not tell a fault training from a requested one, because bit 2
and ``CNT_RETRAIN`` count both, and no status bit is added for it. A link
layer must therefore take every fall of ``ll_link_up`` with
``ll_quiesce_req`` low as a possible loss of flits in flight and rely on its
replay, as it does for the flits it sends.

Timeouts
--------

Every timeout counts clock cycles from the start given below and acts in
the cycle in which its count reaches the programmed value. In the relations
below, *L* is the one-way latency of the link in cycles, from a word on
``phy_tx_data`` of one port to the same word on ``phy_rx_data`` of the
other, at the late end of the PHY's window. The reset values assume *L* of
at most 64 cycles.

.. list-table::
   :header-rows: 1

   * - Register field
     - Reset
     - Starts
     - On expiry
   * - ``L0S_IDLE``
     - 320
     - Last transmit activity in L0
     - Transmitter enters L0s
   * - ``L1_IDLE``
     - 32,000
     - Last activity in either direction in L0
     - L1 request
   * - ``EXIT_TIMEOUT`` (transmit)
     - 256
     - Start of the transmitter's L0s exit
     - Training, unless every active lane reports P0
   * - ``EXIT_TIMEOUT`` (receive)
     - 256
     - Lane 0 leaves electrical idle while following the peer in L0s
     - Training, unless the FTS alignment is done
   * - ``LOCK_TIMEOUT``
     - 4,096
     - Each try of the receiver search
     - Next try, or LINK_DOWN after the last
   * - 3 × ``LOCK_TIMEOUT``
     - 12,288
     - Success of the own search
     - LINK_DOWN, unless the peer has reported a width
   * - ``CFG_TIMEOUT``
     - 4,096
     - First CFG sent
     - LINK_DOWN
   * - ``RESP_TIMEOUT``
     - 256
     - WREQ on the lanes (downshift)
     - WREQ again, or result "timed out"
   * - ``UPSHIFT_TIMEOUT`` + ``RESP_TIMEOUT``
     - 4,352
     - WREQ on the lanes (upshift)
     - WREQ again, or result "timed out"
   * - ``UPSHIFT_TIMEOUT``
     - 4,096
     - Responder accepts a new upshift WREQ
     - WNAK (reason 4)
   * - ``MARKER_DEADLINE``
     - 20,480
     - Grant of the first WACK for a tag
     - Receiver disarmed, new lanes to P1
   * - ``L1_HS_TIMEOUT``
     - 1,024
     - Quiesce request, L1REQ sent, L1ACK sent, or own EIDLE sent
     - Abandon (L0), or training after the EIDLE

The values must satisfy the relations below. The reset values satisfy
those that involve only registers and *L*. The others involve the PHY's
and the link layer's own times, and software must program for them.

- ``RESP_TIMEOUT`` ≥ 2 *L* + 32, so that a response to an unhindered
  request arrives in time and the marker reaches the responder within one
  ``RESP_TIMEOUT`` of the WACK.
- ``MARKER_DEADLINE`` ≥ (``RETRY_COUNT`` + 1) × (``RESP_TIMEOUT`` +
  ``UPSHIFT_TIMEOUT`` + 16) + ``RESP_TIMEOUT``. The right side covers the
  initiator's whole retry window, 16 cycles of waiting for a slot per
  request, and the trip of the marker, so by expiry the initiator has either
  sent the marker and it has arrived, or given up. At reset the right side
  is 17,728.
- ``LOCK_TIMEOUT`` and ``UPSHIFT_TIMEOUT`` each ≥ the PHY's P1 exit time
  plus its lock time plus *L* + 32.
- ``CFG_TIMEOUT`` ≥ 2 *L* + ``CFG_COUNT`` + 32.
- ``L1_HS_TIMEOUT`` ≥ the link layer's quiesce time + 2 *L* + 32, and ≥ the
  PHY's P1 entry time + 16.
- ``FTS_COUNT`` ≥ *R* + 3, where *R* is the PHY's relock time after
  electrical idle, counted from the cycle in which the first FTS of the exit
  reaches a lane, at the latency the lane had before electrical idle, to the
  first cycle ``phy_rx_lock`` is high on it. ``phy_rx_eidle`` may fall in
  that cycle or later. The word of the lock cycle is valid and counts, and
  a lane that relocks up to two cycles earlier in the latency window skips
  up to two words. The 3 cover both, so every active lane delivers at least
  one FTS while locked. For example, with *R* = 9 and ``FTS_COUNT`` 12, a
  lane that the first FTS reaches in cycle *c* reports lock in the cycle
  that would carry the 10th FTS at its old latency. If it relocks two cycles earlier, that cycle
  carries the 12th, which is then the only FTS it delivers while locked.
- ``EXIT_TIMEOUT`` ≥ the PHY's P0s exit time + 8, and ≥ 8 plus the PHY's
  idle-detect time, and ≥ ``FTS_COUNT`` + *R* + 16, with *R* as above.
- ``L0S_IDLE`` ≥ 2 *L* + ``CFG_COUNT`` + 16, so that a transmitter can't
  enter L0s while the peer is still sending its last CFG blocks.

Bounds
~~~~~~

With *N* tries in the search (3, or 2 in a build without x2), a training
lasts at most

  *T*\ :sub:`train` = *N* × ``LOCK_TIMEOUT`` + 3 × ``LOCK_TIMEOUT`` +
  ``CFG_TIMEOUT`` + 16

cycles from the cycle the link state becomes TRAINING to the cycle it
becomes L0 or LINK_DOWN. The 16 cover the flit in progress, the deskew
check and the last slots. At reset values with x2 this is 28,688 cycles
(about 90 µs).

A width negotiation ends (marker sent, WNAK, timed out or aborted) within
(``RETRY_COUNT`` + 1) × (``RESP_TIMEOUT`` + 16) + 8 cycles of its first
WREQ on a downshift, and with ``UPSHIFT_TIMEOUT`` added to each term on an
upshift. The responder is armed at most ``MARKER_DEADLINE`` cycles.

A wake reaches L0, training or LINK_DOWN within these bounds, counted from
the cycle the wake cause is present at the port's pins (``s_tx_valid``
high, the ``CMD.WAKE`` write, or ``phy_rx_eidle[0]`` low):

.. list-table::
   :header-rows: 1

   * - State at the wake
     - Outcome and bound
   * - Transmitter in L0s
     - Flits resume within ``EXIT_TIMEOUT`` + ``FTS_COUNT`` + 8, or training
       starts at ``EXIT_TIMEOUT`` + 2
   * - Receiver following the peer in L0s
     - Training starts at ``EXIT_TIMEOUT`` + 2 unless the FTS alignment is
       done first
   * - L1_ENTRY before the commit point
     - Back in L0 within 8 (an answering end sends L1NAK first)
   * - L1_ENTRY after the commit point
     - Training, or L0 for an answering end whose wait for EIDLE times
       out, within 2 × ``L1_HS_TIMEOUT`` + 16
   * - L1
     - Training within 2
   * - LINK_DOWN (``CMD.RETRAIN`` or electrical-idle exit)
     - Training within 2

A retraining request counts from the ``CMD.RETRAIN`` write or the rising
edge of ``ll_retrain_req``. It reaches TRAINING within 2 cycles in L0, L1,
LINK_DOWN and in L1_ENTRY before the commit point, and within
2 × ``L1_HS_TIMEOUT`` + 16 in L1_ENTRY after the commit point, as a wake
does.

The bound after the commit point holds two timeouts because an answering
end can take almost ``L1_HS_TIMEOUT`` to receive the requester's EIDLE and
then up to ``L1_HS_TIMEOUT`` more to reach L1, for example when a lane is
slow to report P1. When the requester's EIDLE arrives after about 2 *L*
and every lane reports P1 in time, the request acts within
``L1_HS_TIMEOUT`` + 16. Values that meet the relations above do not rule
out the longer case. With ``L1_HS_TIMEOUT`` at the smallest value they
allow, the requester's EIDLE takes a good part of the first wait, and a
lane of the answering end that reports P1 late adds the whole second one.

Every training then ends in L0 or LINK_DOWN within *T*\ :sub:`train`.

Latency targets
---------------

These are the requirements' figures, stated at the block's pins. All three
assume ``s_tx_valid`` held high from the start of the count.

.. list-table::
   :header-rows: 1

   * - Target
     - Start
     - End
     - Limit
   * - Downshift
     - Cycle the WREQ is on ``phy_tx_data``
     - Cycle after the MARKER slot
     - At most 8 cycles in the window in which lane 0 carries IDLE, WREQ
       or MARKER, that is, ``s_tx_ready`` is low beyond the flit in progress
       for at most 8 cycles
   * - Upshift
     - First cycle by which the WACK block has appeared on
       ``phy_rx_data`` of every active receive lane of the initiator
     - Cycle the first word of the first flit at the new width is on
       ``phy_tx_data``
     - 16 cycles
   * - L0s exit
     - Cycle ``s_tx_valid`` rises while the transmitter is in L0s
       (``STATUS`` bits 9:8 = 2)
     - Cycle the first word of that flit is on ``phy_tx_data``
     - *T*\ :sub:`P0s` + ``FTS_COUNT`` + 8 cycles, where *T*\ :sub:`P0s` is
       the PHY's P0s exit latency, from the first cycle
       ``phy_tx_pstate_req`` shows P0 on the active lanes to the first cycle
       ``phy_tx_pstate`` shows P0 on all of them

Reset of one port
-----------------

A port in reset drives electrical idle and requests off on every lane at
once, and after reset it stays in DISABLED until ``ENABLE`` is set. The
peer sees this as follows:

.. list-table::
   :header-rows: 1

   * - Peer's state
     - What the peer does
   * - L0
     - Loss of lock or electrical idle on its active lanes is a receive
       fault. It trains, drops flits in flight whole and reports those it
       received a chunk of (see Errors), and goes to LINK_DOWN when the
       search fails. When the reset port is
       enabled and trains, the peer leaves LINK_DOWN on electrical-idle
       exit and both ends train together. Its width responder has
       discarded its stored tag, so the reset port's first WREQ is new.
   * - L1
     - Nothing, since the lanes were idle already. When the reset port
       trains, the peer wakes on electrical-idle exit and joins the
       training. If the peer wakes first, its training fails to LINK_DOWN,
       which it leaves as soon as the reset port trains.
   * - L1_ENTRY
     - Before the peer's commit point, the handshake times out and the peer
       returns to L0, where the idle lanes are a receive fault. After it,
       the peer does not reach L1 in time and trains.
   * - TRAINING
     - The training loses the reset port's TRAIN and ends in LINK_DOWN on
       its timeouts, unless the reset port comes back in time and the two
       complete a training together. A peer that has already reached
       configuration ignores the reset port's TRAIN and fails on
       ``CFG_TIMEOUT``, and the edge rule of LINK_DOWN keeps it there while
       that TRAIN is still on the lanes. The reset port's search then fails
       too, and both ports stay in LINK_DOWN with every lane idle until
       software writes ``CMD.RETRAIN``.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Width requests of the two directions cross
     - Independent. Each completes, and a port sends its own WREQ and
       answers the peer's in either order.
   * - L1REQ from both ends cross
     - The end with ``TIE_BREAK`` 1 wins, the other answers L1ACK
   * - WREQ meets an L1 handshake
     - The width change wins before the commit point (see L1). An L1REQ
       that meets a negotiation gets L1NAK (reason 2).
   * - A width negotiation starts, in either role, in the cycle the port
       receives L1REQ in L0 or its L1 idle timer expires
     - The negotiation goes on. The L1REQ gets L1NAK (reason 2), and the
       timer enters nothing.
   * - L1REQ crosses the peer's upshift WREQ
     - The upshifting end answers L1NAK, the requester abandons L1 on the
       WREQ, and the upshift completes
   * - Activity in the cycle an idle timer expires
     - Activity wins, the timer restarts, nothing is entered
   * - L0s and L1 idle timers expire in one cycle
     - L1 request
   * - Withdrawal or wake in the cycle of an L1 commit point
     - The withdrawal wins, and the end returns to L0 (see L1). A wake after
       the commit point is kept and starts training when L1 is reached.
   * - Upshift WREQ while lanes of the downshift just before are in their
       guard period
     - The initiator keeps those lanes awake and sends TRAIN on them at
       once. The responder counts a new lane's TRAIN only while the lane
       stays locked, so a lane that relocks on its way through P1 is trained
       afresh at its new latency. The upshift completes as any other, with
       WNAK (reason 5) only when the relocked lanes do not fit the window
       and WNAK (reason 4) when one does not relock in time (see Width
       change).
   * - Retrain request while a MARKER is in flight
     - The armed receiver takes the MARKER, and nothing is lost
   * - Retraining request (``CMD.RETRAIN`` or ``ll_retrain_req`` rising)
       in L1_ENTRY
     - Before the commit point and in its cycle, the entry is abandoned and
       both ends train. After it, the request is kept and trains when L1 is
       reached (see Training, Entry).
   * - Retraining request during training
     - Nothing, the running training is not restarted
   * - Several training causes in one cycle
     - One training, counted once. A receive fault among them sets the
       receive-fault behaviour.
   * - Retrain request in the cycle a timer expires
     - Training
   * - MARKER in the cycle the marker deadline expires
     - The MARKER is taken
   * - ``TARGET_WIDTH`` written during a negotiation
     - Kept, and a new negotiation starts after the current one
   * - WREQ or L1REQ while the transmitter is in L0s
     - The pending response takes the transmitter out of L0s first
   * - ``ENABLE`` cleared
     - DISABLED at once, whatever else happens in that cycle

Integration
-----------

An Olivares-RPL sits on top of the port and is joined to it by wires alone.
Each block is laid out with its port delays counted from the clock at its
own flops, so the top level must balance the clocks of the two blocks, and
the cycle of every path between them is split at the boundary as below. A
time is when the signal must be valid at the boundary after the clock edge
at the launching flop, at the slow corner. The driving block must meet it,
and the reading block has the rest of the 3,125 ps period to its flops. Both
blocks' layout constraints use these values, and the Olivares-RPL interface
specification gives the same ones.

.. list-table::
   :header-rows: 1

   * - Olivares-LPM port
     - Direction
     - Valid by
   * - ``m_rx_data``
     - out
     - 600 ps
   * - ``s_tx_ready``
     - out
     - 1,050 ps
   * - ``m_rx_valid``, ``ll_quiesce_req``, ``ll_link_up``, ``ll_rx_drop``
     - out
     - 1,100 ps
   * - ``s_tx_valid``, ``s_tx_data``, ``m_rx_ready``, ``ll_retrain_req``
     - in
     - 625 ps
   * - ``ll_quiesce_ack``
     - in
     - 1,700 ps

``m_rx_data`` leaves the flit register through an inverter.
``m_rx_valid`` and ``ll_rx_drop`` are gated with ``rst_n`` and
``s_tx_ready`` is formed from ``phy_tx_pstate``, inputs that arrive a fifth
of the period after the clock, so these outputs, and with them the other
control outputs to the layer, are due later. The layer forms
``ll_quiesce_ack`` from its transaction layer's ``s_tx_valid`` in the same
cycle, so it arrives later than the layer's registered outputs.
``s_tx_ready`` is due earlier than the other control outputs, because it
passes the layer and its transaction layer and comes back as
``ll_quiesce_ack`` in the same cycle.

Hold is split at the same boundary. Every signal between the two blocks
keeps its old value until 30 ps after the clock edge at the launching flop,
at the fast corner. The driving block must not let an output to the other
block change earlier, and the reading block must meet hold with its input
changing that early. The smallest ASAP7 flop switches 32 ps after its clock
at the fast corner, so an output that leaves a register meets the 30 ps
without added delay. The block's other inputs are taken to change 30 ps after
the clock, as from such a flop next to the pin.

Builds
------

.. list-table::
   :header-rows: 1

   * - Build
     - ``CAP`` bits 2:0
     - Advertised in CFG
     - Behaviour
   * - Default
     - 111
     - Follows L0s, x2 built
     - Everything in this document
   * - Without L0s (``HAS_L0S`` = 0)
     - 110
     - Does not follow L0s, x2 built
     - Never enters L0s, ignores EIDLE with target L0s. The peer never
       enters L0s toward it.
   * - Without x2 (``HAS_X2`` = 0)
     - 101
     - Follows L0s, no x2
     - Searches x8 and x4 only. Answers an x2 WREQ with WNAK (reason 1),
       refuses an x2 target locally, and goes to LINK_DOWN on a CFG that
       reports x2. A peer refuses an x2 target toward it locally.
   * - Without residency counters (``HAS_RESIDENCY`` = 0)
     - 011
     - As the default
     - ``RES_*`` read zero

Model-checked cases
-------------------

The width, L1 and training handshakes are model-checked with two ports and
lost and crossed blocks (``make model``). The width and training models hold
up to two blocks in flight per direction. The L1 model holds three, because
it carries the lanes' entry to and exit from electrical idle in order with
the blocks. An EIDLE, the idle after it and the end of that idle can then be
in flight together, as when a requester trains during its guard. Each model
states at its top what it leaves out. To keep
its run short, the L1 model gives one retraining request to the port with
``TIE_BREAK`` 0 only, in L1_ENTRY or L1 and in place of that port's
software wake. Retraining requested in L0 is checked in the width model.
The cases below are faults the models found in earlier drafts of these
rules. Each is fixed above and is to be run as a top-level test.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome the specification gives
   * - L1 withdrawn after the answer. The requester withdraws after the
       peer has sent L1ACK, returns to L0 and sends a WREQ.
     - The answering end takes the WREQ as the end of the L1 entry, returns
       to L0 and answers it.
   * - Training during the L1 guard. The requester has sent EIDLE, and the
       peer's EIDLE is lost, so the peer's idle lanes are a receive fault
       and the requester trains before its own lanes have gone idle. The
       peer, having taken the requester's EIDLE, is in L1 with its receive
       lanes in P1.
     - The end completes its guard and electrical idle and sends TRAIN only
       after its lanes report P1, so the peer wakes on electrical-idle exit
       and both ends train.
   * - Stale CFG after a restart. One end gives up a training and trains
       again while its peer, leaving the old training, restarts too and
       finds a narrower width. An acked CFG of the old training reaches the
       first end's new training.
     - The CFG's echo bit does not match the new epoch, so it is ignored,
       and both ends come up with each transmit width equal to the peer's
       receive width.
