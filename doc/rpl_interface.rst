Olivares-RPL interface specification
====================================

Olivares-RPL is the flit CRC, selective-replay and credit layer of one port of
the scale-up link. It sits between the transaction layer above and one
Olivares-LPM below. On the way out it numbers each payload, protects the flit
with a CRC-32C and keeps it until the peer acknowledges it. On the way in it
checks every flit, asks the peer to replay what was lost or corrupted, and
delivers each virtual channel (VC) in order, once, to the transaction layer.
Credits keep the sender from overrunning the receiver's buffer. This document
gives everything that can be seen at the block's ports and registers. The
units are described in the Olivares-RPL design description.

Clock, reset and parameters
---------------------------

The block has one clock, ``clk``, the 320 MHz link-layer clock shared with the
Olivares-LPM, and one synchronous active-low reset, ``rst_n``. The APB slave
runs on the same clock.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_VC``
     - 1 to 4
     - 2
     - Virtual channels
   * - ``REPLAY_DEPTH``
     - 32, 64, 128 or 256
     - 128
     - Replay buffer entries, the most flits the sender keeps unacknowledged
   * - ``RX_DEPTH``
     - 32, 64, 128 or 256
     - 128
     - Receive buffer entries, shared out among the VCs by the ``CREDIT``
       registers

The shipped build is the default. The test builds with ``NUM_VC`` 1 and 4 and
with both depths at 32 are tested but not shipped.

Ports
-----

VC numbers are two bits wide in every build. Per-VC vectors have one bit per
VC, VC *v* at bit *v*.

.. list-table:: Transaction layer, transmit
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_tx_valid``
     - in
     - 1
     - A payload to send is presented.
   * - ``s_tx_ready``
     - out
     - 1
     - The payload is taken in this cycle.
   * - ``s_tx_vc``
     - in
     - 2
     - VC of the payload.
   * - ``s_tx_data``
     - in
     - 2464
     - Payload.
   * - ``tx_credit``
     - out
     - ``NUM_VC``
     - The VC has a credit, so a payload presented for it can be taken.
   * - ``tx_credit_two``
     - out
     - ``NUM_VC``
     - The VC has at least two credits, so a payload taken now leaves one
       for the next cycle (see Credits).

.. list-table:: Transaction layer, receive
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_rx_valid``
     - out
     - 1
     - A payload is presented.
   * - ``m_rx_ready``
     - in
     - ``NUM_VC``
     - The consumer of each VC can take a payload.
   * - ``m_rx_vc``
     - out
     - 2
     - VC of the presented payload.
   * - ``m_rx_data``
     - out
     - 2464
     - Payload.
   * - ``tl_up``
     - out
     - 1
     - The layer is running: initialised with its peer.
   * - ``tl_flushed``
     - out
     - 1
     - One-cycle pulse when the layer has discarded its state (see Flush).

.. list-table:: Olivares-LPM side
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_flit_valid``
     - out
     - 1
     - A flit is presented to the LPM's transmit port (``s_tx_valid``).
   * - ``m_flit_ready``
     - in
     - 1
     - The LPM takes the flit (``s_tx_ready``).
   * - ``m_flit_data``
     - out
     - 2560
     - Flit (``s_tx_data``).
   * - ``s_flit_valid``
     - in
     - 1
     - A received flit is presented (the LPM's ``m_rx_valid``).
   * - ``s_flit_ready``
     - out
     - 1
     - The layer takes it (the LPM's ``m_rx_ready``).
   * - ``s_flit_data``
     - in
     - 2560
     - Received flit (the LPM's ``m_rx_data``).
   * - ``ll_quiesce_req``
     - in
     - 1
     - The LPM asks for quiescence before L1.
   * - ``ll_quiesce_ack``
     - out
     - 1
     - The layer is idle in both directions (see Quiesce).
   * - ``ll_retrain_req``
     - out
     - 1
     - One-cycle pulse that asks the LPM to retrain (see Retry limit).
   * - ``ll_link_up``
     - in
     - 1
     - The LPM's link is in L0 or L0s.
   * - ``ll_rx_drop``
     - in
     - 1
     - The LPM dropped a received flit.

.. list-table:: Registers and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB3 control
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data
   * - ``s_apb_pready``
     - out
     - 1
     - High in every access phase, so every access takes two cycles.
   * - ``s_apb_pslverr``
     - out
     - 1
     - High with ``pready`` for an address that holds no register. A write
       to a read-only register is ignored without an error.
   * - ``irq``
     - out
     - 1
     - Level. Some enabled ``IRQ_STATUS`` bit is set.

The ports named for the LPM connect by name to an Olivares-LPM with
``LANE_W`` 320: ``m_flit_*`` to its ``s_tx_*``, ``s_flit_*`` to its
``m_rx_*``, and the ``ll_*`` ports to the ports of the same name.

Handshake rules
~~~~~~~~~~~~~~~

``s_tx_valid``, ``m_rx_valid``, ``m_flit_valid`` and ``s_flit_valid`` follow
the usual rules: once valid is high it stays high, with its data unchanged,
until ready is high in the same cycle. There is one exception on the receive
side of the transaction layer, given below.

``s_tx_ready`` depends on ``s_tx_vc`` and on the layer's state, never on
``s_tx_valid``. A payload is taken only for a VC that has a credit
(``tx_credit``), so the transaction layer should present only such VCs. A
payload presented for a VC without credit, or for a VC number of
``NUM_VC`` or more, waits.

On the receive side a payload transfers in a cycle where ``m_rx_valid`` and
``m_rx_ready`` of VC ``m_rx_vc`` are both high. The consumer of each VC must
keep two rules. Its ``m_rx_ready`` must not depend on ``m_rx_valid``,
``m_rx_vc`` or ``m_rx_data``. Once its ready is high, it must stay high
until a payload of that VC transfers, so it may fall only in the cycle after
such a transfer, a flush or a reset. A consumer that can't take a payload
keeps its ready low until it can.

A payload that does not transfer stays presented, unchanged, unless another
VC can take a payload at once. When the presented VC's ready is low and
another VC has a payload waiting with its ready high, the layer reads that
payload and presents it in the next cycle, where it transfers because its
ready is still high. The replaced payload goes back to the head of its VC.
It is presented again later, and it is still the first of its VC to
transfer. After a transfer, or when nothing is presented, the layer picks
the next payload among the VCs with a payload waiting and their ready high,
and only when there is none among those with their ready low. Every pick,
a switch included, is round robin from the VC after the one read last.

A payload is waiting from the cycle after the layer writes it into the
receive buffer, once every earlier payload of its VC has transferred. An
in-order DATA flit is written in the cycle it arrives on ``s_flit_data``. If
VC *v* has a payload waiting and its ready high in cycle *t*, a payload of
*v* transfers in cycle *t* + max(``NUM_VC`` − 1, 1) at the latest. For
example, with ``NUM_VC`` 4, VC 1 presented and its consumer stalled, and
payloads waiting on VCs 2, 3 and 0 whose readys all rise in cycle *t*, the
layer presents VC 2 in *t* + 1, VC 3 in *t* + 2 and VC 0 in *t* + 3, and
each transfers in the cycle it is presented. With one or two VCs a payload
waits at most one cycle, the cycle in which it is read.

The second rule is what lets the layer switch without waiting. A VC brought
in by a switch can't lose its ready before its payload transfers, so every
switch ends in a transfer in the next cycle. A consumer that breaks a rule
loses nothing. Every payload is still delivered exactly once and in order
within its VC, but the bound above no longer holds. Two consumers whose
readys alternate out of phase, for example, can make the layer swap
payloads with no transfer for as long as they keep it up.

A flush (see Flush) is the other exception: ``m_rx_valid`` falls with the
payload untransferred.

``s_flit_ready`` is high in every cycle from the second cycle after reset
ends. The layer never stalls the LPM's receive port.

Flit format
-----------

A flit is 2,560 bits. Bits 63:0 are the header, bits 2,527:64 the payload and
bits 2,559:2,528 the CRC. The CRC is CRC-32C (Castagnoli, polynomial
0x1EDC6F41, reflected, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) over
the 316 bytes of flit bits 2,527:0, where byte *k* is bits 8\ *k*\ +7:8\ *k*
and byte 0 goes first. The 32-bit result is stored with its bit 0 at flit bit
2,528. A flit whose CRC field differs from the CRC of its bits 2,527:0 is
corrupt. For example, a flit whose header and payload are all zero carries
the CRC 0x8AC54191 of 316 zero bytes.

.. list-table:: Header of DATA and ACK flits
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``TYPE``
     - 1 DATA, 2 ACK, 3 INIT. 0 is reserved.
   * - 11:2
     - ``SEQ``
     - DATA: the flit's sequence number. ACK: the number the sender's next
       new DATA flit will take.
   * - 21:12
     - ``ACK``
     - Cumulative acknowledgement: the next sequence number the sender of
       this flit expects.
   * - 22
     - ``NAK_VALID``
     - A selective NAK is carried.
   * - 32:23
     - ``NAK_SEQ``
     - First sequence number to replay.
   * - 40:33
     - ``NAK_LEN``
     - Number of sequence numbers to replay, minus one (1 to 256).
   * - 41
     - ``CREDIT_VALID``
     - A credit return is carried.
   * - 43:42
     - ``CREDIT_VC``
     - VC of the credit return.
   * - 52:44
     - ``CREDIT_COUNT``
     - Slots of that VC freed by the sender of this flit since the layer
       was initialised, modulo 512.
   * - 53
     - ``REFRESH``
     - The sender of this flit asks for its credit counts again.
   * - 55:54
     - ``VC``
     - DATA: the payload's VC. ACK: zero.
   * - 63:56
     - ``SLOT``
     - DATA: the receive-buffer slot within the VC's region. ACK: zero.

.. list-table:: Header of INIT flits
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``TYPE``
     - 3
   * - 2
     - ``SEEN``
     - The sender has received an INIT of the current initialisation from
       the peer.
   * - 9\ *v*\ +11:9\ *v*\ +3
     - ``CREDIT[v]``
     - Size of the receive region of VC *v*, 0 to 256, for *v* from 0 to 3.
       VCs at or above ``NUM_VC`` send zero.
   * - 63:39
     - reserved
     - Zero

The payload of ACK and INIT flits is zero. Reserved bits and the fields that
a type doesn't use are sent as zero and ignored on receipt. Sequence numbers
are 10 bits and wrap. For two numbers *a* and *b*, *b* is *d* after *a*
where *d* = (*b* − *a*) mod 1,024. Ranges [*a*, *b*) are read in this
modular order.

Layer states
------------

The layer is DISABLED (0), INIT (1) or RUNNING (2). ``STATUS`` shows the
state and ``tl_up`` is high in RUNNING.

DISABLED is the state after reset and while ``CTRL.ENABLE`` is clear. Nothing
is sent, every received flit is discarded without a count, ``s_tx_ready``,
``tx_credit`` and ``m_rx_valid`` are low, and ``ll_quiesce_ack`` follows the
rule of Quiesce with the layer counted as idle.

The layer leaves DISABLED for INIT while ``ENABLE`` is set and the
``CREDIT`` registers of the VCs below ``NUM_VC`` add up to ``RX_DEPTH`` or
less. It takes its receive region sizes from those registers at that moment,
and keeps them until it is next DISABLED. With a larger sum the layer stays
DISABLED and ``STATUS.SPLIT_ERROR`` reads 1, and every write of
``CTRL.ENABLE`` to 1 with such a sum sets ``IRQ_STATUS`` bit 6. A write that
brings the sum within ``RX_DEPTH`` while ``ENABLE`` is set starts the layer. Clearing ``ENABLE`` takes the layer to
DISABLED from any state and flushes it (see Flush).

Receive regions
~~~~~~~~~~~~~~~

The receive buffer is split into one region per VC, VC 0 first. Region *v*
starts at the sum of the sizes of the VCs below *v* and holds ``CREDIT[v]``
slots, numbered from 0. A VC with size 0 receives nothing, and its sender
never has a credit for it.

Initialisation
~~~~~~~~~~~~~~

In INIT the layer presents an INIT flit at once and then every
``INIT_INTERVAL`` cycles, counted from the cycle the previous INIT entered
the output register. It does so whether or not ``ll_link_up`` is high: the
LPM takes the flit when its link is in L0, and a flit presented while the
link is in L1 wakes it, so a layer enabled while its link sleeps brings the
link up. An INIT carries the local
region sizes and ``SEEN`` set once the layer has received an INIT of the
peer since it entered INIT.

A layer in INIT handles received flits as follows:

- An INIT: the peer's region sizes are recorded and the peer's INIT counts
  as seen. If its ``SEEN`` is set, the layer goes RUNNING.
- An ACK or DATA flit, once a peer INIT has been seen: the layer goes
  RUNNING and handles the flit as a running layer does, in the same cycle.
- An ACK or DATA flit before any peer INIT has been seen: discarded, with no
  count.

The layer never goes RUNNING while one of its own INITs is still in the
output register, or enters it in the same cycle. A cause for going RUNNING
that arrives then is kept, and
the layer goes RUNNING in the cycle after the INIT has been taken. ACK and
DATA flits that arrive meanwhile are discarded without a count, and the
peer's replay recovers them. A kept cause is dropped when ``ll_link_up``
falls. Without this rule, an INIT with ``SEEN`` held in the output register
across a reset of the peer's port would reach the reset peer after the link
returns, and the peer would go RUNNING on a stale INIT.

On going RUNNING the layer starts at sequence number 0 in both directions,
with a credit count for each VC equal to the peer's region size. It sends one
ACK flit at once unless a DATA flit goes first, sets ``IRQ_STATUS`` bit 0,
and raises ``tl_up``.

A running layer that receives an INIT with ``SEEN`` set answers it with one
ACK flit and otherwise ignores it. An INIT without ``SEEN`` received while
running means that the peer has been reset or disabled: the layer flushes
(see Flush), records the INIT's region sizes, counts the peer's INIT as seen
and enters INIT.

The link delivers flits in order, and the peer's INITs with ``SEEN`` set
all leave it before its first ACK or DATA flit, so an INIT with ``SEEN``
that arrives at a running layer is always stale and never a reset. The
Olivares-RPL Murphi model checks this exchange (see Model-checked cases).

Flush
~~~~~

A flush discards every unacknowledged flit of the replay buffer, every
payload in the receive buffer (a payload on ``m_rx_data`` disappears and
``m_rx_valid`` falls), every credit and sequence count and every pending
NAK, refresh or ACK. It takes effect at the end of the cycle in which its
cause is seen, and ``tl_up`` falls and ``tl_flushed`` pulses in the next
cycle. A payload on ``m_rx_data`` may still transfer in the cause's cycle.
``CNT_FLUSH`` counts one and ``IRQ_STATUS`` bit 1 is set. A flit that the
LPM has not taken yet from ``m_flit_data`` stays presented until it is
taken, as the handshake rules require. The peer discards it, because
the peer has not yet seen an INIT of this end.

A flush happens on an INIT without ``SEEN`` in RUNNING, and when ``ENABLE``
is cleared in INIT or RUNNING. A flush says that the payloads handed over
and not yet acknowledged may or may not have reached the peer's transaction
layer. It does not list them. A replayed flit read from the buffer in the
cycle of the flush is discarded, and a flit already in the output register
is sent. A flush from INIT is not reported, since
nothing was delivered or accepted in that state. A payload that the
transaction layer handed over before a flush and that did not reach the
peer's transaction layer is lost, and the flush at either end reports it.

Transmit
--------

Every flit leaves through one output register, which holds it on
``m_flit_data`` until the LPM takes it. A new flit enters the register in a
cycle where the register is empty or its flit is being taken. The source is
chosen in this order:

1. an INIT, when one is due in INIT,
2. the next flit of a replay run (see Replay),
3. a new DATA flit from the transaction layer,
4. an ACK flit, when one is due (see Acknowledgements).

Source 3 means a payload taken in that cycle: a payload that waits for a
credit does not hold back an ACK flit. Any DATA or ACK flit carries the
current common fields (``ACK``, the pending
NAK, a credit return and ``REFRESH``), which are sampled when the flit
enters the output register, so a due ACK is satisfied by whichever of them
goes first. A replayed DATA flit keeps its sequence number, VC, slot and
payload and takes fresh common fields.

A payload is taken (``s_tx_ready`` high) in a cycle where the layer is
RUNNING, the output register can load, no INIT or replay run is pending,
fewer than ``REPLAY_DEPTH`` flits are unacknowledged, and the payload's VC
has a credit. It takes the next sequence number and the next slot of its VC
in the peer's region (slots are used in order and wrap at the region's
size). It is written into the replay buffer in the cycle it is taken, and it
appears on ``m_flit_data`` in the next cycle.

Credits
~~~~~~~

For each VC the sender counts the slots it has used, and takes the peer's
``CREDIT_COUNT`` returns as the slots freed. The VC has a credit while used
minus freed (modulo 512) is less than the peer's region size. A credit
return is accepted only when it lies between the last freed count and the
used count. Any other return is a protocol error and is ignored. A credit is
never negative and never above the peer's region size.

Every DATA and ACK flit carries one credit return, whose count is the VC's
current count of delivered payloads. Headers take turns in choosing the VC.
One header takes the next VC in turn among those whose freed count has
changed since it was last sent (or that the peer asked for with
``REFRESH``), and the next header takes the next VC in turn among all VCs.
When no VC has changed, every header takes the next of all VCs. Every VC's
count therefore goes out at least once in every 2 × ``NUM_VC`` headers, so a
lost return is repaired by the traffic itself while headers flow, even when
another VC's returns keep changing.

The layer shows two levels per VC to the transaction layer. ``tx_credit`` is
high while used minus freed is below the peer's region size, and
``tx_credit_two`` while it is at least two below. Both come from registers
and show the counts at the start of the cycle: a payload taken in a cycle
counts from the next cycle, and a return carried by a flit that the LPM
presents in cycle *t* counts from cycle *t* + 2. In the cycle a VC's last
credit is used, ``tx_credit`` therefore still reads high, and the
transaction layer can't tell from it whether it may send the VC's next
payload in the following cycle. ``tx_credit_two`` tells it: when it is high
in a cycle in which a payload of the VC is taken, ``tx_credit`` of that VC
is high in the next cycle, unless a flush takes the layer out of RUNNING.
For example, with a peer region of 4 slots, nothing returned and a payload
of the VC taken in each of cycles 1 to 4, ``tx_credit_two`` is high in
cycles 1 to 3 and low in cycle 4, where the last credit is used, and
``tx_credit`` falls in cycle 5. A VC whose peer region holds one slot never
has ``tx_credit_two``.

Both levels are low whenever the layer is not RUNNING, in reset and in the
cycle after it. A flush clears the counts, so both fall in the cycle after
the flush's cause, together with ``tl_up``. In the cycle ``tl_up`` rises,
nothing is in flight: ``tx_credit`` is high for every VC whose peer region
is not empty, and ``tx_credit_two`` for every VC whose peer region holds two
slots or more.

Credit refresh
~~~~~~~~~~~~~~

A lost credit return is recovered by the refresh. The refresh timer counts
while the layer is RUNNING, ``ll_link_up`` is high and some VC has used
slots not yet freed. It restarts when a credit return increases a count.
When it reaches ``REFRESH_TIMEOUT`` the layer sets ``REFRESH`` in its next
DATA or ACK flit (an ACK flit is due at once), counts ``CNT_REFRESH`` and
restarts the timer. A layer that receives ``REFRESH`` marks every VC as
changed, so its next 2 × ``NUM_VC`` headers return every VC's count.

Acknowledgements
~~~~~~~~~~~~~~~~

An ACK is owed while any of these holds:

- the cumulative acknowledgement differs from the ``ACK`` field last sent,
- a VC's freed count differs from the count last sent for it, or a VC is
  marked by a received ``REFRESH``,
- a duplicate DATA flit has been received since the last header was sent,
- a NAK or a ``REFRESH`` request is pending.

A NAK or ``REFRESH`` request pending, going RUNNING and an INIT with ``SEEN``
received while running make an ACK flit due at once. Otherwise the ACK timer
counts the cycles in which an ACK is owed, restarts from zero whenever a DATA
or ACK flit is sent, and makes an ACK flit due when it reaches
``ACK_DELAY``. An idle sender also owes one ACK flit: when flits are
unacknowledged and no DATA flit has been sent for ``ACK_DELAY`` cycles, one
ACK flit is sent, and the next only after another DATA flit. Its ``SEQ``
field lets the peer find a lost tail at once.

ACK flits are never acknowledged, so once both ends are up to date the link
falls silent and the LPM's idle timers can expire.

Receive
-------

The LPM presents a flit on ``s_flit_data``. In the cycle it is presented the
layer checks the CRC, decodes the header and decides what the flit is. A
corrupt flit is discarded, counted in ``CNT_CRC`` and sets ``IRQ_STATUS``
bit 2. A pulse on ``ll_rx_drop`` is counted in ``CNT_DROP`` and sets bit 3.
In RUNNING, and in INIT once a peer INIT has been seen, both make the
receiver NAK at once (see NAK).

A good DATA flit with sequence number *s*, while the cumulative
acknowledgement is *a*:

.. list-table::
   :header-rows: 1

   * - Condition
     - Class
     - Outcome
   * - *s* is 0 to 255 after *a* and not yet received
     - new
     - Written to the receive buffer, common fields taken
   * - *s* is 0 to 255 after *a* and already received, or *s* is 512 to
       1,023 after *a* (behind the window)
     - duplicate
     - Discarded, counted in ``CNT_DUP``, common fields taken, an ACK owed
   * - *s* is 256 to 511 after *a*
     - outside the window
     - Protocol error
   * - VC at or above ``NUM_VC``, or slot at or above the VC's region size,
       or a new flit whose slot still holds a payload
     - invalid
     - Protocol error

A protocol error discards the whole flit, its common fields included, counts
in ``CNT_PROTO`` and sets ``IRQ_STATUS`` bit 4. A flit of type 0 with a good
CRC is a protocol error too. The common fields of a good ACK flit are always
taken. Its ``ACK`` value or credit return, when out of range (see Credits and
Replay), is then ignored alone and counted as a protocol error, and the other
fields of the flit still act.

A new DATA flit is written straight into its VC's region at its slot. The
receive buffer delivers each VC in slot order, so each VC's payloads reach
the transaction layer in the order they were first sent, whatever order
they arrived in. A payload that is next in its VC's order and whose consumer
is ready is presented 2 cycles after the LPM presented its flit. Delivering a
payload frees its slot and increments its VC's freed count.

Cumulative acknowledgement
~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver keeps a received bit for each sequence number of the window
[*a*, *a* + 256). The cumulative acknowledgement *a* advances over received
bits and clears them, by up to 8 sequence numbers per cycle, starting in the
cycle after the flit that fills a gap was written. Flits arrive at most one a
cycle, so a filled gap is caught up at 7 numbers a cycle.

NAK
~~~

The receiver keeps the next unseen sequence number *n*: one past the highest
sequence number of a good new or duplicate DATA flit, or the ``SEQ`` of a
good ACK flit if that is higher. Sequence numbers from *a* up to *n* that
are missing have been lost.

A gap opens when a good DATA flit arrives with *s* after *n*, or a good ACK
flit with ``SEQ`` after *n*. The numbers [*n*, *s*) (or [*n*, ``SEQ``)) are
NAKed at once. A corrupt flit or an ``ll_rx_drop`` pulse NAKs [*n*, *n* + 1)
at once. NAKs wait in one pending range, which a later NAK extends to cover
both, so a range can name flits that did arrive. Their replays are discarded
as duplicates. The pending range goes out in the next DATA or ACK flit (an
ACK flit is due at once) and ``CNT_NAK_TX`` counts one.

The NAK timer starts when a NAK is sent, counts while ``ll_link_up`` is
high, and stops when *a* reaches *n*, that is, when no number is known to
be missing. If it reaches ``NAK_TIMEOUT``, the range [*a*, *n*) is NAKed
again, ``CNT_NAK_TIMEOUT`` counts one and the timer starts again when that
NAK is sent. A NAK of a number the peer has not used (after a corrupt flit
that carried no new sequence number) is therefore not repeated, and an idle
link falls silent. A lost tail is still found by the peer's idle-sender ACK
or its replay timer. The timer does not stop when *a* passes the first
number of its NAK, so a later number of the same NAK whose replay is lost
again is NAKed again, rather than left to the peer's replay timer.

While a NAK is pending and *a* moves past its first number, the first number
moves up with *a*, so the range always lies in [*a*, *n*) and is at most 256
long. Here and below, *s* is after *n* when it is 1 to 256 after *n*. Only
new DATA flits and the ``SEQ`` of ACK flits move *n*. An ACK flit whose
``SEQ`` is more than 256 after *a* opens no gap, and no NAK is made while
*n* is *a* + 256.

Replay
------

The sender keeps every DATA flit it has sent until the peer's cumulative
acknowledgement passes it. A received ``ACK`` value *k* frees every flit
before *k*. A value that is neither between the oldest unacknowledged number
and the next sequence number nor equal to the oldest is a protocol error and
is ignored.

A replay run sends the flits [*p*, *e*) of the buffer in order, ahead of new
flits. The first flit of a run leaves at the earliest two cycles after the
cause, because the buffer is read one cycle ahead in a cycle that loads no
new DATA flit. After that the run sends one flit a cycle while the LPM takes
them. Flits acknowledged while the run goes on are skipped. A run starts on:

- a received NAK [*s*, *s* + *len*): the part of it between the oldest
  unacknowledged flit and the next sequence number is replayed, and a NAK
  that names none of those flits (stale, or of numbers not used yet) is
  ignored. The next sequence number is the one before a payload taken in the
  cycle the NAK arrives, so a NAK naming the number that payload takes is
  ignored too. ``CNT_NAK_RX`` counts every NAK received.
- the replay timer: when the oldest unacknowledged flit has gone
  ``REPLAY_TIMEOUT`` cycles without being acknowledged since it was last
  sent, every unacknowledged flit is replayed and ``CNT_REPLAY_TIMER``
  counts one. The timer counts while ``ll_link_up`` is high, flits are
  unacknowledged and no run is under way, and restarts when the oldest
  unacknowledged number changes or a run ends. It expires in the cycle in
  which it counts its ``REPLAY_TIMEOUT``\ th cycle (a value of 0 acts as
  1). The expiry is decided from the state before the cycle, so a received
  ``ACK`` in the same cycle only shortens the run, and the expiry is
  counted even when that ``ACK`` leaves nothing to replay.
- every rise of ``ll_link_up`` (the end of a training, which can have lost
  flits in flight): every unacknowledged flit is replayed.

``CNT_REPLAY`` counts every run started, and a NAK that merges into a run
under way counts as a run started. A cause that names no unacknowledged
flit starts no run and counts nothing.

Where a run starts while another is under way, the two merge: the run
continues from the earlier of the two start points and ends at the later of
the two end points. Flits sent twice this way are discarded by the peer as
duplicates.

Retry limit
~~~~~~~~~~~

The retry count counts the runs that start at the oldest unacknowledged flit,
whether from a NAK (also one that merges into a run under way or takes it
back to that flit) or from the replay timer, and not the run after
``ll_link_up`` rises. It clears when the peer's acknowledgement of this
end's flits advances (the oldest unacknowledged number moves), when
``ll_link_up`` rises and when retraining is requested. A clear and a count
in one cycle leave it at zero. When
it exceeds ``RETRY_LIMIT``, the layer pulses ``ll_retrain_req`` for one
cycle, counts ``CNT_RETRAIN`` and sets ``IRQ_STATUS`` bit 5. It requests
retraining at most once until the peer's acknowledgement next advances,
so a retraining never triggers the next one while the peer can't answer.
Replay goes on as before.

Quiesce
-------

``ll_quiesce_ack`` is high in a cycle where ``s_tx_valid`` is low and the
layer was idle in the cycle before, with ``ll_quiesce_req`` high in both
cycles. The layer is idle when:

- no flit is unacknowledged in the replay buffer,
- every credit that the peer granted has come back (no slot used and not
  freed, in every VC),
- the receive buffer holds no payload, and every freed count has been sent,
- no ACK is owed and no NAK or refresh is pending,
- the output register is empty, and no payload is taken from the
  transaction layer in that cycle.

In DISABLED the layer counts as idle, and in INIT it is never idle. A
payload is never held back for power management: the transaction layer may
present one at any time, which drops the acknowledgement in the same cycle
and sends the payload. The LPM takes that as a withdrawal, also in the cycle
of its commit point, and after its commit point it holds its transmit ready
low until the link is back in L0. Two outputs depend on inputs in the same
cycle: ``ll_quiesce_ack`` on ``s_tx_valid`` and ``ll_quiesce_req``, and
``s_tx_ready`` on ``s_tx_vc`` and ``m_flit_ready``. The LPM drives
``ll_quiesce_req`` from a register, and the transaction layer never makes
``s_tx_vc`` depend on ``s_tx_ready``, so no loop forms.

Link down
---------

While ``ll_link_up`` is low the layer keeps its state, the replay, NAK and
refresh timers stop, and a flit in the output register stays there. The ACK
timer and the INIT interval go on counting, because the LPM's L1 entry also
holds ``ll_link_up`` low and an owed ACK must still go out (the LPM takes
the presented flit as a withdrawal). Every rise of ``ll_link_up`` replays
every unacknowledged flit and clears the retry count. After L1 the replay
buffer is empty, so nothing is sent; after an L1 entry that ended in a
fault training, flits lost in flight are recovered at once.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A NAK arrives during a replay run
     - The runs merge (see Replay). The run goes back to the NAK's first
       flit if that is earlier than the next flit of the run.
   * - A NAK and the replay timer in one cycle
     - The timer's run covers the NAK's. One run starts, counted once in
       ``CNT_REPLAY`` and once in ``CNT_REPLAY_TIMER``, and the NAK is
       counted in ``CNT_NAK_RX``. The retry count goes up by one.
   * - ``ll_link_up`` rises while a run is under way
     - The run is widened to every unacknowledged flit and goes on; the
       retry count clears.
   * - ``ll_link_up`` falls during a replay run
     - The run stops where the LPM stopped taking flits and goes on when
       the link returns, widened to every unacknowledged flit.
   * - An INIT without ``SEEN`` arrives in INIT, or a second one arrives in
       the cycle after a flush
     - The region sizes are recorded again. Nothing else happens.
   * - A credit return and a received ``REFRESH`` in one cycle
     - Both are taken. Counts are cumulative, so the return sent in answer
       to the refresh can only repeat or raise the count.
   * - ``ll_quiesce_req`` rises in the cycle a payload is taken
     - The payload is sent. ``ll_quiesce_ack`` stays low until the layer is
       idle again.
   * - A NAK pending and a new gap in the cycle the NAK is sent
     - The new gap stays pending and goes out in the next header.
   * - A received ``ACK`` passes the next flit of a replay run
     - The run skips to the oldest unacknowledged flit. A flit already on
       ``m_flit_data`` is still sent.
   * - A replayed flit is read from the buffer in the cycle its
       acknowledgement arrives
     - It is skipped. A flit already read is still sent.
   * - A payload is taken in the cycle of a flush
     - It is lost with the flush and reported by it. A payload presented
       later waits until the layer is RUNNING again.
   * - A write and a read of one receive-buffer slot in one cycle
     - Can't happen: a slot is read only after its valid bit is set, in a
       later cycle than its write.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Corrupt flit
     - Discarded, ``CNT_CRC``, ``IRQ_STATUS`` bit 2, NAK of the next unseen
       number in RUNNING
   * - ``ll_rx_drop`` pulse
     - ``CNT_DROP``, ``IRQ_STATUS`` bit 3, NAK of the next unseen number in
       RUNNING
   * - DATA outside the window, invalid VC or slot, write to a slot that
       holds a payload, type 0, credit return or ``ACK`` out of range
     - Protocol error: ignored, ``CNT_PROTO``, ``IRQ_STATUS`` bit 4
   * - Duplicate DATA
     - Discarded, ``CNT_DUP``, an ACK owed
   * - Retry limit exceeded
     - ``ll_retrain_req`` pulse, ``CNT_RETRAIN``, ``IRQ_STATUS`` bit 5;
       replay goes on
   * - Replay timer expired
     - Replay of every unacknowledged flit, ``CNT_REPLAY_TIMER``,
       ``IRQ_STATUS`` bit 7
   * - INIT without ``SEEN`` while running
     - Flush, ``tl_flushed``, ``CNT_FLUSH``, ``IRQ_STATUS`` bit 1, new
       initialisation
   * - ``ll_link_up`` falls
     - Nothing discarded. Every unacknowledged flit is replayed when it
       returns.
   * - NAK timeout, credit refresh
     - NAK or ``REFRESH`` sent again, ``CNT_NAK_TIMEOUT`` or
       ``CNT_REFRESH``

Apart from a flush, no payload is lost, duplicated or reordered within its
VC through corrupt, dropped or lost flits, lost ACK flits, fault trainings,
width changes, L0s and L1.

Registers
---------

All registers are 32 bits wide. Reserved bits read zero and ignore writes.
Values in parentheses are reset values.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 31:16 block code 0x5250, 15:8 major release (1), 7:0 minor release
       (1), so release 1.1 reads 0x52500101
   * - 0x004
     - ``CAP``
     - RO
     - 2:0 ``NUM_VC``, 12:4 ``REPLAY_DEPTH``, 24:16 ``RX_DEPTH``
   * - 0x008
     - ``CTRL``
     - RW
     - 0 ``ENABLE`` (0)
   * - 0x010
     - ``STATUS``
     - RO
     - 1:0 layer state, 2 peer INIT seen, 3 retraining requested and the
       peer's acknowledgement not yet advanced, 4 replay run under way, 5
       ``SPLIT_ERROR``: ``ENABLE`` is set, the ``CREDIT`` registers of the
       VCs below ``NUM_VC`` add up to more than ``RX_DEPTH`` and the layer is
       DISABLED
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0 running entered, 1 flushed, 2 corrupt flit, 3 flit dropped by the
       LPM, 4 protocol error, 5 retry limit exceeded, 6 credit split too
       large, 7 replay timer expired
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS`` (0)
   * - 0x020 + 4\ *v*
     - ``CREDIT0`` to ``CREDIT3``
     - RW
     - 8:0 receive region size of VC *v* (``RX_DEPTH`` / ``NUM_VC``,
       rounded down, for *v* below ``NUM_VC``). Registers of VCs at or
       above ``NUM_VC`` read zero and ignore writes.
   * - 0x030
     - ``ACK_DELAY``
     - RW
     - 7:0 cycles an ACK may be owed before an ACK flit is due (16)
   * - 0x034
     - ``REPLAY_TIMEOUT``
     - RW
     - 15:0 (1,024)
   * - 0x038
     - ``NAK_TIMEOUT``
     - RW
     - 15:0 (256)
   * - 0x03C
     - ``REFRESH_TIMEOUT``
     - RW
     - 15:0 (2,048)
   * - 0x040
     - ``INIT_INTERVAL``
     - RW
     - 15:0 cycles between INIT flits (64)
   * - 0x044
     - ``RETRY_LIMIT``
     - RW
     - 3:0 runs from the oldest flit allowed before retraining is
       requested (3)
   * - 0x080
     - ``CNT_CRC``
     - RC
     - Corrupt flits
   * - 0x084
     - ``CNT_DROP``
     - RC
     - ``ll_rx_drop`` pulses
   * - 0x088
     - ``CNT_DUP``
     - RC
     - Duplicate DATA flits
   * - 0x08C
     - ``CNT_NAK_TX``
     - RC
     - NAKs sent
   * - 0x090
     - ``CNT_NAK_RX``
     - RC
     - NAKs received
   * - 0x094
     - ``CNT_REPLAY``
     - RC
     - Replay runs started
   * - 0x098
     - ``CNT_REPLAY_TIMER``
     - RC
     - Replay timer expiries
   * - 0x09C
     - ``CNT_PROTO``
     - RC
     - Protocol errors
   * - 0x0A0
     - ``CNT_FLUSH``
     - RC
     - Flushes reported
   * - 0x0A4
     - ``CNT_RETRAIN``
     - RC
     - Retraining requests
   * - 0x0A8
     - ``CNT_NAK_TIMEOUT``
     - RC
     - NAKs sent again after the NAK timeout
   * - 0x0AC
     - ``CNT_REFRESH``
     - RC
     - Credit refreshes requested

The counters are 16 bits and saturate. Access RC means read-only, where any
write clears the register. A NAK is counted in ``CNT_NAK_TX`` once per
header that carries it. When a write-1-to-clear of an ``IRQ_STATUS`` bit
meets a new event for that bit in one cycle, the event wins. When a write to
a counter meets an increment in one cycle, the counter reads 1 afterwards. A
write to a timer value takes effect at once. A write to ``CREDIT`` registers
takes effect when the layer next leaves DISABLED.

Reset
-----

While ``rst_n`` is low the block accepts nothing. ``s_tx_ready``,
``tx_credit``, ``m_rx_valid``, ``tl_up``, ``tl_flushed``, ``m_flit_valid``,
``s_flit_ready``, ``ll_quiesce_ack``, ``ll_retrain_req``, ``s_apb_pready``
and ``irq`` are low. The same holds in the cycle after reset ends, except
that ``s_apb_pready`` follows the APB protocol from that cycle on. After
reset the layer is DISABLED until software sets ``ENABLE``.

The layer is reset with its port, that is together with its Olivares-LPM,
whose reset takes the link down so that every flit in flight between the
two ends is lost. The peer's layer learns of the reset from the first INIT
without ``SEEN`` and flushes. A reset of the layer alone while the link
stays up is not supported: an INIT with ``SEEN`` that the peer sent just
before the reset could then arrive after it and let the reset end go
RUNNING on stale flits of the peer's old run. The same holds for clearing
``ENABLE``, which must be followed by a link retraining, unless both ends
are disabled. The ``CREDIT`` values must be the same at every enable of an
end while its peer stays enabled (see Model-checked cases).

Latencies and bounds
--------------------

The timer values must exceed the round trip, or runs and NAKs repeat
needlessly and the retry limit can request retraining on a healthy link:
``REPLAY_TIMEOUT`` and ``NAK_TIMEOUT`` above 2\ *L* + ``ACK_DELAY`` + 16,
and ``REFRESH_TIMEOUT`` above ``REPLAY_TIMEOUT``. An ``ACK_DELAY`` of 0 sends
an ACK flit in the first cycle one is owed. The reset values hold for *L* up
to 100 cycles.

*L* is the channel latency: the cycles from the cycle a flit is taken at one
end's ``m_flit`` to the cycle it is presented at the other end's
``s_flit``. The bounds below hold while the LPM at each end takes every flit
in the cycle it is presented, and the receiving consumer is ready.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bound
   * - Transmit latency: payload taken to its flit on ``m_flit_data``
     - 1 cycle
   * - Receive latency: ``s_flit_valid`` of an in-order DATA flit to
       ``m_rx_valid`` with its payload, when no payload is presented and no
       other VC has one waiting with its ready high
     - 2 cycles
   * - Single corrupt flit: from its presentation at ``s_flit`` to the
       delivery of its payload at ``m_rx``
     - 2\ *L* + ``ACK_DELAY`` + 16 cycles
   * - Lost tail with no drop report: from the presentation of the last
       flit at ``m_flit`` to the delivery of its payload
     - 3\ *L* + 2 × ``ACK_DELAY`` + 24 cycles
   * - Throughput of error-free, saturated one-way traffic on one VC that
       holds the whole credit split
     - At least 99 % of cycles carry a DATA flit, where 2\ *L* +
       ``ACK_DELAY`` + 16 is below both ``REPLAY_DEPTH`` and the VC's region
       size. ``make test`` measures it at *L* = 16 with the defaults.
   * - INIT: both ends ``ENABLE``\ d, ``ll_link_up`` high and nothing lost,
       to ``tl_up`` at both ends
     - ``INIT_INTERVAL`` + 2\ *L* + 8 cycles

Integration
-----------

The layer is joined by wires alone to its Olivares-LPM below and to the
transaction layer above, an Olivares-MTL in the complete port. Each block is
laid out with its port delays counted from the clock at its own flops, so
the top level must balance the clocks of the three blocks, and the cycle of
every path between two of them is split at the boundary. A time in the
tables below is when the signal must be valid at the boundary after the
clock edge at the launching flop, at the slow corner. The driving block
must meet it, and the reading block has the rest of the 3,125 ps period to
its flops.

At the Olivares-LPM boundary the split is as follows. Both blocks' layout
constraints use these values, and the Olivares-LPM interface specification
gives the same ones.

.. list-table::
   :header-rows: 1

   * - Olivares-LPM port
     - Olivares-RPL port
     - Driven by
     - Valid by
   * - ``m_rx_data``
     - ``s_flit_data``
     - Olivares-LPM
     - 600 ps
   * - ``s_tx_ready``
     - ``m_flit_ready``
     - Olivares-LPM
     - 1,050 ps
   * - ``m_rx_valid``
     - ``s_flit_valid``
     - Olivares-LPM
     - 1,100 ps
   * - ``ll_quiesce_req``, ``ll_link_up``, ``ll_rx_drop``
     - the same
     - Olivares-LPM
     - 1,100 ps
   * - ``s_tx_valid``, ``s_tx_data``, ``m_rx_ready``
     - ``m_flit_valid``, ``m_flit_data``, ``s_flit_ready``
     - Olivares-RPL
     - 625 ps
   * - ``ll_retrain_req``
     - the same
     - Olivares-RPL
     - 625 ps
   * - ``ll_quiesce_ack``
     - the same
     - Olivares-RPL
     - 1,700 ps

The LPM drives ``m_rx_data`` from its flit register through an inverter.
It gates ``m_rx_valid`` and ``ll_rx_drop`` with ``rst_n`` and forms
``s_tx_ready`` from ``phy_tx_pstate``, inputs that reach it a fifth of the
period after the clock, so these outputs, and with them its other control
outputs to the layer, are due later. The layer drives its outputs to the
LPM from registers, except ``ll_quiesce_ack``, which it forms from
``s_tx_valid`` and ``ll_quiesce_req`` in the same cycle (see Quiesce).

Hold is split at the same boundary. Every signal between the layer and the
LPM keeps its old value until 30 ps after the clock edge at the launching
flop, at the fast corner. The driving block must not let an output to the
other block change earlier, and the reading block must meet hold with its
input changing that early. The smallest ASAP7 flop switches 32 ps after its
clock at the fast corner, so an output that leaves a register meets the
30 ps without added delay.

At the Olivares-MTL boundary the split is as follows. The layer's synthesis
and layout constraints use these values, and the Olivares-MTL interface
specification gives the same ones.

.. list-table::
   :header-rows: 1

   * - Port
     - Driven by
     - Valid by
   * - ``s_tx_vc``
     - Olivares-MTL
     - 800 ps
   * - ``s_tx_valid``, ``s_tx_data``
     - Olivares-MTL
     - 1,425 ps
   * - ``m_rx_ready``
     - Olivares-MTL
     - 1,250 ps
   * - ``s_tx_ready``
     - Olivares-RPL
     - 1,350 ps
   * - ``tx_credit``, ``tx_credit_two``, ``m_rx_valid``, ``m_rx_vc``,
       ``m_rx_data``, ``tl_up``, ``tl_flushed``
     - Olivares-RPL
     - 625 ps

A ready toward the PHY passes all three blocks in one cycle. The layer
forms ``s_tx_ready`` from ``m_flit_ready`` and ``s_tx_vc`` in the same
cycle, which leaves it 300 ps after the LPM's ``s_tx_ready`` arrives at
1,050 ps. The transaction layer raises ``s_tx_valid`` only with it, and
``ll_quiesce_ack`` follows ``s_tx_valid`` within 275 ps. Both paths cross
the layer from pin to pin, so their share holds the wire between the pins
as well as the gates. The transaction
layer forms ``m_rx_ready`` in a few gates from its consumers' readies in the
same cycle, not in a register, and the layer has the rest of the period from
it to the read address of its receive RAM. The other outputs to the
transaction layer leave registers or the receive RAM.

Model-checked cases
-------------------

The INIT exchange, selective replay with lost, corrupt and dropped flits
and lost ACK and NAK flits, the retry limit and the credit refresh are
checked in a Murphi model with a small window and sequence space
(``make model``). One end sends three payloads on one VC through sequence
numbers modulo 8, a window and replay buffer of 2 and a region of 2, with
one fault of each kind (a corrupt or dropped flit, a silent loss, a
link-down, and a reset of one end with its link). Payloads carry a ghost run
number, so the model checks that every payload is delivered once and in
order, that no flit of an old run is ever taken, that an end never flushes
while its peer is in the run they share, that credits stay within the
region, and that every state can still reach one where everything is
delivered and acknowledged. The model and what it leaves out are described
at its top.

Each protection rule is a constant of the model, and ``make model-ablate``
takes each out of a copy (about 15 minutes, outside CI).

.. list-table::
   :header-rows: 1

   * - Rule taken out
     - Outcome of the copy
   * - ``SEEN`` flag in INIT
     - Fails: an end flushes while its peer is still in their run.
   * - Only an INIT without ``SEEN`` flushes
     - Fails, as above.
   * - A running end answers an INIT with ``SEEN`` by an ACK flit
     - Fails: one end is up, its ACK is lost, the other stays in INIT.
   * - At most one retraining request until the acknowledgement advances
     - Fails: a second request without an advance.
   * - Credit refresh
     - Fails: a credit return is lost and the sender has no credit left.
   * - The NAK timer runs until *a* reaches *n*
     - Fails: a NAK of an unused number is sent again for ever.
   * - NAK from the next unseen number on a bad flit, the idle-sender ACK,
       the replay on link-up, the coalesced NAK range, and the retry count
       cleared on link-up and on the request
     - Passes. These rules shorten recovery, which the untimed model can't
       measure, and the timers still recover. The retry count also clears
       when the acknowledgement advances, and a second request is blocked
       anyway.
   * - Replay timer
     - Passes. While a DATA flit is unacknowledged its credit is out too,
       and the ACK flit that carries the refresh request also carries
       ``SEQ``, so the refresh finds a lost tail, later than the timer.
   * - Reset of one end alone with the link kept up (the case the Reset
       section rules out)
     - Fails: a header of another run is taken.

The model also found that the peer's region sizes are those of the last
INIT received, which can predate a reset of the peer when the peer's first
INIT after the reset is corrupt. Software must therefore program the same
``CREDIT`` values at every enable of an end while its peer stays enabled.
