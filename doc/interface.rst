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
     - Level. Requests a retraining. Sampled in L0; one retraining is started
       per rising edge.
   * - ``ll_link_up``
     - out
     - 1
     - The link state is L0 (including L0s).
   * - ``ll_rx_drop``
     - out
     - 1
     - One-cycle pulse for every received flit that was dropped whole.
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
     - The lane's receiver is locked and its words are valid.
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
       searching)
   * - FTS
     - 0x1E
     - 13:11 lane number
   * - CFG
     - 0xAA
     - 12:11 sender's receive width, 13 ack, 14 sender's receiver can follow
       L0s, 15 sender supports x2, 16 sender's tie-break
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
     - 0x4F4C0100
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
     - 15:0 (8,192)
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

Clearing ``ENABLE`` takes the port to DISABLED at once from any state. Flits
in the receive assembly are dropped whole and reported, and a flit presented
on the transmit side stays presented and is not taken.

Reset
-----

While ``rst_n`` is low the block accepts nothing. ``s_tx_ready``,
``m_rx_valid``, ``s_apb_pready``, ``ll_quiesce_req``, ``ll_link_up``,
``ll_rx_drop`` and ``irq`` are low, every ``phy_tx_eidle`` bit is high, and
every lane's transmit and receive power-state request is off. The same holds
in the cycle after reset ends, except that ``s_apb_pready`` follows the APB
protocol from that cycle on. After reset the link state is DISABLED until
software sets ``ENABLE``, so timer values can be programmed first.
