Olivares-RPL design description
===============================

Olivares-RPL is built from eight units and two RAM wrappers, wired together
by the top ``olv_rpl``, which holds no logic of its own apart from the OR of
the protocol-error events. What the block does at its ports is given in the
Olivares-RPL interface specification. This page says which unit does what,
and what passes between them, so that each unit can be designed and checked
on its own.

.. code-block:: text

        transaction layer                                  APB3
     s_tx (payload)       m_rx (payload)                     |
          |                    ^                        +----------+
          v                    |                        | olv_rpl_ | -> irq
    +-----------+  read  +-----------+   +----------+   |  regs    |
    | olv_rpl_tx|<-------| olv_rpl_  |   | olv_rpl_ |   +----------+
    | source mux|  write | replay    |   | rxbuf    |      config,
    | header,CRC|------->| 1-port RAM|   | 1R1W RAM |      events
    | out reg   |        +-----------+   +----------+
    +-----------+             ^  ack, NAK      ^ write
          |     +-----------+ |   +---------+  |
          |     | olv_rpl_  |-+---| olv_rpl_|--+
          |     | link      |     | rx      |<------ s_flit (from the LPM)
          |     | INIT,     |     | CRC,    |
          |     | credits,  |     | decode  |---> olv_rpl_seq
          |     | ACK, quiesce    +---------+     bitmap, ACK, NAK
          v     +-----------+
     m_flit (to the LPM)

Timing rules between units
--------------------------

Every unit output is either a register or combinational from registers and
the current cycle's inputs as listed below. The combinational paths that
cross units in one cycle are these, and no others:

- the received flit: ``s_flit_data`` through the CRC check and the header
  decode of ``olv_rpl_rx``, the window look-up of ``olv_rpl_seq``
  (``seq_new``, ``seq_dup``) and the slot look-up of ``olv_rpl_rxbuf``
  (``slot_busy``), back to ``olv_rpl_rx``, which raises ``rx_write`` and the
  other ``rx_*`` strobes that the units register,
- the transmit choice: ``olv_rpl_tx`` decides ``s_tx_ready`` and what
  loads into the output register from registered inputs, ``s_tx_vc`` and
  ``m_flit_ready``, and its ``tx_*`` strobes and ``rp_take`` are
  registered by the other units in the same cycle,
- ``flush`` from ``olv_rpl_link``, combinational from its registers,
  ``cfg_enable`` and the decoded INIT strobes, which every unit takes as a
  synchronous clear with priority over everything else.

``rx_enable``, ``running``, ``init_due``, ``ack_due``, ``replay_busy``,
``rp_valid``, ``window_open``, ``tx_credit`` and ``tx_slot`` depend only on
registers, so the transmit choice never waits for the received flit.

The received flit sets the clock. Its CRC check is known only after the
2,528-bit tree, while the header fields, the window look-up and the slot
look-up settle well before. ``olv_rpl_rx`` therefore decides every class from
the header and the look-ups, and ANDs in the CRC check as the last gate. The
units that take the ``rx_*`` strobes keep to the same rule. Each one works out
its next state for both outcomes from the header fields and its own
registers, and the strobe only picks one of them in front of the flops:

- ``olv_rpl_seq`` computes three ends for its NAK range (gap, corrupt flit,
  none), and the strobes pick one. No arithmetic follows the pick.
- ``olv_rpl_replay`` builds the next replay run twice, once for a cycle with
  nothing handled and once with the received ACK and NAK merged in, and
  ``rx_hdr_ok`` picks one.
- ``olv_rpl_link`` takes the next credit from the counts before a flush. A
  flush never leaves the layer RUNNING, so the late flush only clears.

``rx_write``, ``flush`` and the event strobes reach many flops. Synthesis
leaves such nets unbuffered until layout, so they must not feed anything
deep, and their fan-out is kept down:

- ``rx_write`` gates only the rows of the row and column decode of the bit
  or slot written, in ``olv_rpl_seq`` (16 rows of the bitmap) and in
  ``olv_rpl_rxbuf`` (``RX_DEPTH`` / 16 rows of valid bits).
- ``flush`` is taken as a synchronous clear, and only by registers whose
  stale value could be seen. The timer counts of ``olv_rpl_link`` (refresh,
  ACK and idle sender) are not cleared by it, because each is cleared or
  unused before it matters again.
- Each event strobe of ``olv_rpl_regs`` goes straight into a flop of its own
  rather than into the carry of a counter.

Shared names
------------

Sequence numbers (``SEQ_W`` = 10 bits), VCs (2 bits), slots (8 bits) and
credit counts (9 bits) are as in the flit format. ``*_valid`` and ``ev_*``
signals are one-cycle strobes unless said otherwise. Per-VC buses pack VC
*v* at ``[v*W +: W]``.

Units
-----

olv_rpl_regs
~~~~~~~~~~~~

APB3 slave with the registers of the specification. ``cfg_*`` outputs are
the register fields. ``cfg_split_ok`` is combinational: the ``CREDIT``
fields of the VCs below ``NUM_VC`` add up to ``RX_DEPTH`` or less. The unit
sets ``IRQ_STATUS`` bit 6 itself when ``ENABLE`` is written to 1 without
``cfg_split_ok``. ``events`` is a vector of strobes, one per counter in the
order of the ``CNT_*`` registers, each counting one in a cycle where it is
high. A strobe is caught in a flop and added to the stored count in the next
cycle. The count that reads, saturates and clears is the stored count plus
the caught strobe, so a read in the cycle after an event already sees it.
``ev_up`` and the ``events`` bits of flush, corrupt flit, drop, protocol
error, retraining and replay timer set ``IRQ_STATUS`` bits 0, 1, 2, 3, 4, 5
and 7. ``state``, ``peer_init_seen``, ``retrain_blocked`` and
``replay_busy`` are read in ``STATUS``.

olv_rpl_link
~~~~~~~~~~~~

The layer state, the INIT exchange, the credits of both directions, the ACK
schedule and the quiesce acknowledgement.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``state``, ``running``
     - out
     - Layer state register, and state = RUNNING.
   * - ``rx_enable``
     - out
     - DATA and ACK flits are handled: RUNNING, or INIT with a peer INIT
       seen (the flit that makes the layer go RUNNING is handled too).
   * - ``flush``
     - out
     - Combinational strobe: an INIT without ``SEEN`` received in RUNNING
       (``rx_init`` and not ``rx_init_seen``), or ``cfg_enable`` low in
       INIT or RUNNING.
   * - ``peer_init_seen``
     - out
     - A peer INIT has been received in this initialisation. Goes into the
       ``SEEN`` bit of the INITs sent.
   * - ``local_size``
     - out
     - Receive region sizes per VC, taken from ``cfg_credit`` when leaving
       DISABLED.
   * - ``tx_credit``, ``tx_slot``
     - out
     - Per VC: a credit is available, and the slot the next DATA flit of
       that VC takes. Both registered.
   * - ``tx_credit_two``
     - out
     - Per VC: at least two credits are available, so a payload taken now
       leaves a credit for the next cycle. Registered, from the same counts
       as ``tx_credit``, and a port output.
   * - ``init_due``
     - out
     - An INIT is due (INIT state, interval elapsed, no cause for RUNNING
       kept). Cleared by ``tx_load`` of type INIT.
   * - ``ack_due``
     - out
     - An ACK flit is due. Cleared by ``tx_load`` of type DATA or ACK.
   * - ``hdr_credit_*``, ``hdr_refresh``
     - out
     - The credit return and refresh flag for the next DATA or ACK header.
       Loads of those types alternate between a turn over the changed VCs
       and a turn over all VCs, each with its own pointer.
   * - ``ll_quiesce_ack``, ``tl_up``, ``tl_flushed``
     - out
     - Port outputs. ``tl_up`` and ``tl_flushed`` are registers.
       ``ll_quiesce_ack`` is a register gated in the same cycle by
       ``ll_quiesce_req`` and by ``tx_valid``.
   * - ``rx_init``, ``rx_init_seen``, ``rx_init_credit``
     - in
     - A good INIT flit, in any state but DISABLED, with its fields.
   * - ``rx_hdr_ok``, ``rx_credit_*``, ``rx_refresh``
     - in
     - The common fields of a handled DATA or ACK flit.
   * - ``rx_dup``
     - in
     - A duplicate DATA flit was handled (an ACK is owed).
   * - ``tx_load``, ``tx_load_type``
     - in
     - A flit of that type entered the output register.
   * - ``tx_data_load``, ``tx_data_vc``
     - in
     - A new DATA flit used a slot of that VC.
   * - ``tx_taken``
     - in
     - A payload was taken from the transaction layer (for the quiesce
       acknowledgement).
   * - ``out_valid``
     - in
     - The output register holds a flit.
   * - ``seq_ack``, ``nak_valid``
     - in
     - Cumulative acknowledgement and NAK pending, from ``olv_rpl_seq``.
   * - ``replay_empty``, ``rxbuf_empty``, ``freed``
     - in
     - No unacknowledged flit, no payload held, freed counts per VC.
   * - ``ev_up``, ``ev_flush``, ``ev_refresh``, ``ev_credit_err``
     - out
     - RUNNING entered, a reported flush, a refresh requested, a credit
       return out of range. The first three are registered, one cycle
       after their cause. A credit return is checked in the cycle after
       its flit, to keep the check off the received-flit path, and
       ``ev_credit_err`` is high in that cycle.
   * - ``tx_valid``, ``out_type``
     - in
     - The transaction layer presents a payload (it drops
       ``ll_quiesce_ack`` in the same cycle), and the type of the flit in
       the output register (no RUNNING while an own INIT waits there).

olv_rpl_tx
~~~~~~~~~~

The source choice, header composition, one CRC tree and the clock-gated
output register. It loads a flit when the register is empty or its flit is
taken in this cycle, choosing INIT (``init_due``), then a replayed flit
(``rp_valid``), then a new DATA flit (``s_tx_valid`` and ``s_tx_ready``),
then an ACK flit (``ack_due``). ``s_tx_ready`` is ``running``, the register
able to load, no ``init_due``, no ``replay_busy``, ``window_open``, and
``tx_credit`` of ``s_tx_vc`` with ``s_tx_vc`` below ``NUM_VC``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``tx_load``, ``tx_load_type``
     - out
     - A flit enters the output register in this cycle, and its type.
   * - ``tx_data_load``, ``tx_data_vc``, ``tx_data_slot``
     - out
     - A new DATA flit is taken, with its VC and slot (from ``tx_slot``);
       the replay buffer writes it with ``s_tx_data`` at ``next_seq``.
   * - ``rp_take``
     - out
     - The presented replay flit enters the output register.
   * - ``tx_nak_sent``
     - out
     - The header loaded carries the pending NAK (``nak_valid``).
   * - ``next_seq``
     - in
     - ``SEQ`` of a new DATA flit, and of an ACK flit.
   * - ``rp_valid``, ``rp_seq``, ``rp_vc``, ``rp_slot``, ``rp_payload``
     - in
     - The replay flit presented by ``olv_rpl_replay``.

olv_rpl_replay
~~~~~~~~~~~~~~

The one-port replay RAM of ``REPLAY_DEPTH`` entries through
``olv_rpl_ram_1p``, each entry holding the payload, VC and slot of one
DATA flit at its sequence number modulo ``REPLAY_DEPTH``. It keeps the
oldest unacknowledged number and ``next_seq``, the replay run, the replay
timer and the retry count. The next run is built from the header fields both
with and without the received flit, and ``rx_hdr_ok`` picks one.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``window_open``
     - out
     - Fewer than ``REPLAY_DEPTH`` flits are unacknowledged.
   * - ``replay_busy``
     - out
     - Registered: a run is pending or under way, or a replay flit is
       presented. No new DATA flit may load while it is high, so the RAM is
       never written in a cycle it is read.
   * - ``rp_valid`` and its fields
     - out
     - A flit read from the RAM is presented. It stays presented, with the
       RAM's read data held, until ``rp_take``.
   * - ``replay_empty``
     - out
     - No flit is unacknowledged.
   * - ``ll_retrain_req``, ``retrain_blocked``
     - out
     - Port pulse, and the request has been made and the acknowledgement
       has not advanced since.
   * - ``ev_replay``, ``ev_replay_timer``, ``ev_retrain``, ``ev_ack_err``
     - out
     - A run started, the timer expired, retraining requested, an ``ACK``
       field out of range.
   * - ``rx_hdr_ok``, ``rx_ack``, ``rx_nak_*``
     - in
     - The peer's acknowledgement and NAK from a handled DATA or ACK flit.
   * - ``ll_link_up``, ``ll_quiesce_req``
     - in
     - For the replay after a fault training and the timer.

olv_rpl_rx
~~~~~~~~~~

CRC check and header decode of the flit on ``s_flit_data``, with one CRC
tree. It drives ``s_flit_ready`` (a register, high from the second cycle
after reset). In a cycle with ``s_flit_valid``, outside DISABLED:

- a corrupt flit gives ``ev_crc``, and ``rx_bad`` when ``rx_enable``,
- an ``ll_rx_drop`` pulse gives ``ev_drop``, and ``rx_bad`` when
  ``rx_enable``,
- a good INIT gives ``rx_init`` with its fields,
- a good DATA or ACK flit is handled when ``rx_enable``. ``rx_seq``,
  ``rx_vc`` and ``rx_slot`` are the decoded fields (``rx_seq`` is ``SEQ``
  for both types). A DATA flit is classified with ``seq_new`` and
  ``seq_dup`` from ``olv_rpl_seq`` and ``slot_busy`` from
  ``olv_rpl_rxbuf``: new and valid gives ``rx_write`` and ``rx_hdr_ok``,
  duplicate gives ``rx_dup`` and ``rx_hdr_ok``, anything else ``ev_proto``.
  A good ACK flit gives ``rx_ack_flit`` and ``rx_hdr_ok``.
- a type 0 flit with a good CRC gives ``ev_proto``.

``rx_hdr_ok`` qualifies ``rx_ack``, ``rx_nak_*``, ``rx_credit_*`` and
``rx_refresh``. ``ev_nak_rx`` is ``rx_hdr_ok`` with ``NAK_VALID``.
``rx_payload`` is the payload field of ``s_flit_data``, wired straight
through. Every strobe above except ``ev_drop`` is a class decided from the
header and the look-ups, ANDed with the CRC check (or its inverse, for
``ev_crc``) at the end.

olv_rpl_seq
~~~~~~~~~~~

The received bitmap over the window, the cumulative acknowledgement
``seq_ack``, the next unseen number, the pending NAK range and the NAK timer.
``seq_new`` and ``seq_dup`` are the look-up of ``rx_seq`` against the window
and the bitmap. ``rx_write`` sets the bit of ``rx_seq``. ``rx_write`` and
``rx_ack_flit`` open a gap when ``rx_seq`` (plus one for DATA) is past the
next unseen number, and ``rx_bad`` NAKs the next unseen number.
``tx_nak_sent`` clears the range sent and starts the NAK timer, while a gap
opened in the same cycle stays pending.

The acknowledgement advances by the step, the number of set bits from
``seq_ack`` up to the first clear one (0 to 8). Reading those 8 bits out of
the 256-bit bitmap at ``seq_ack`` would put a wide multiplexer and the step's
fan-out in front of the NAK range, so the unit keeps them in a look-ahead
register and the step in a register of its own. The next look-ahead is taken
from the look-ahead and the 8 bitmap bits after it, read in parallel, shifted
by the step, with the bit written in the same cycle added. For example, with
``seq_ack`` at 100, the look-ahead 0b0000_0111 and bits 108 to 115 clear, the
step is 3, the next ``seq_ack`` is 103 and the next look-ahead holds bits 103
to 110, which are clear unless ``rx_write`` sets one of them. The bits passed
are cleared in the bitmap by a mask that is taken from the look-ahead, to
keep its 256 loads off the step register.

The NAK range is held as its first number and the number after its last,
modulo 512, so that the received flit only picks one of three ends and no
subtraction follows. ``nak_len`` is their difference less one.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``ack_reg``
     - ``seq_ack``, the cumulative acknowledgement *a*.
   * - ``bitmap_reg``
     - Bit *s* modulo 256 is set when number *s* of [*a*, *a* + 256) has been
       received. Bits outside [*a*, *n*) are clear.
   * - ``ahead_reg``
     - Bits *a* to *a* + 7 of ``bitmap_reg``, bit 0 for *a*.
   * - ``step_reg``
     - The number of set bits of ``ahead_reg`` from bit 0 up to the first
       clear one.
   * - ``unseen_reg``
     - The next unseen number *n*.
   * - ``nak_pend_reg``, ``nak_start_reg``
     - ``nak_valid`` and ``nak_seq``.
   * - ``nak_end_reg``
     - The number after the last one of the range, modulo 512.
   * - ``timer_run_reg``, ``timer_count_reg``
     - The NAK timer.

olv_rpl_rxbuf
~~~~~~~~~~~~~

The receive buffer through ``olv_rpl_ram_1r1w``, one region per VC at the
bases given by ``local_size``, a valid bit per slot, a head slot and a freed
count per VC, and the transaction-layer receive port. ``rx_write`` writes
``rx_payload`` at the region of ``rx_vc``, slot ``rx_slot``, and sets its
valid bit. ``slot_busy`` is the valid bit at ``rx_vc`` and ``rx_slot``. The
RAM's read data register is ``m_rx_data``. ``freed`` counts payloads
transferred per VC, modulo 512, and ``rxbuf_empty`` is high when no valid bit
is set. The valid bit written is decoded by ``olv_rpl_write_decode``, which
the sequence tracker shares.

Each VC has a read pointer, which is its head slot while the VC is not
presented and the slot after the head while it is. A VC can be read when the
valid bit at its read pointer is set. In the cycle the presented payload
transfers, or when nothing is presented, the unit reads one of the VCs that
can be read and have their ready high, or one of all that can be read when
none of those is ready. While a payload is presented to a consumer that is
not ready, it reads only among the VCs with their ready high, which leaves
out the presented VC. The pick is the first of these VCs after
``present_vc_reg``, which keeps the VC read last even when nothing is
presented, so the round robin needs no register of its own. The pick
addresses the RAM in the same cycle, and its payload is on ``m_rx_data`` in
the next. A read while the presented payload stays is a switch, and it sets
the replaced VC's read pointer back to the presented slot.

The bound of the interface specification follows from the round robin. In
a wait that starts in cycle *t*, each cycle reads a VC whose ready is high,
and that VC transfers in the next cycle because its consumer keeps its
ready. Each read moves the turn forward without passing the waiting VC.
With a payload presented at *t*, the turn starts at the presented VC, so at
most ``NUM_VC`` − 2 other VCs are read first. With nothing presented at *t*,
nothing was read in cycle *t* − 1, so only a VC written in that cycle can
have a payload waiting, and it is read at once. For example, with
``NUM_VC`` 3, VC 0 presented and stalled, and VCs 1 and 2 waiting with their
readys high, VC 1 is read at *t* and transfers at *t* + 1, where VC 2 is read
to transfer at *t* + 2.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``base_reg``, ``last_reg``
     - Per VC, the first address and the last slot of the region, loaded
       from ``local_size`` a cycle late.
   * - ``valid_reg``
     - One bit per entry, set by a write and cleared by the transfer of the
       payload in it.
   * - ``read_slot_reg``
     - Per VC, the read pointer.
   * - ``present_reg``, ``present_vc_reg``
     - ``m_rx_valid`` and ``m_rx_vc``. ``present_vc_reg`` also starts the
       round robin.
   * - ``present_slot_reg``, ``present_addr_reg``
     - Slot and entry of the presented payload.
   * - ``freed_reg``
     - ``freed``.

olv_rpl_crc
~~~~~~~~~~~

CRC-32C of 2,528 bits in one cycle, combinational. Each output bit is the
XOR of the input bits selected by a constant mask, plus a constant for the
initial and final values. The masks are computed at elaboration by a
constant function that runs the bit-serial CRC over a single set bit.

RAM wrappers
~~~~~~~~~~~~

``olv_rpl_ram_1p`` (one port) and ``olv_rpl_ram_1r1w`` (one read and one
write port) take ``DEPTH`` and ``WIDTH`` and have ``wr_en``, ``wr_addr``,
``wr_data``, ``rd_en``, ``rd_addr`` and ``rd_data``. A read returns its data
in the next cycle, and ``rd_data`` holds it until the next read. The
one-port wrapper must never see ``wr_en`` and ``rd_en`` in one cycle. The
two-port wrapper must never see a read and a write of one address in one
cycle. Bound checkers assert both. The contents are not reset.

For synthesis the wrappers are replaced by tilings of the platform's RAM
macros (``syn/olv_rpl_ram_1p_asap7.v``, ``syn/olv_rpl_ram_1r1w_asap7.v``).
The macros do not hold their read data, so the mappings read the last read
address again in every cycle without an access. We chose that over an output
register of about 2,500 flops per RAM. It narrows the contract: the held
data is lost in the cycle after a write to the same word (any write, for the
one-port RAM). Both users stay inside it. The replay unit writes no new
DATA flit while a replayed flit is presented, and the receive buffer never
writes a slot that holds the presented payload.
