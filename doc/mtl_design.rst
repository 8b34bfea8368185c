Olivares-MTL design description
===============================

Olivares-MTL is six units under a top, ``olv_mtl``, that only instantiates
and wires them (it also ORs the two receive drops into one event and passes
``tl_flushed`` to the flush counter). Local requests enter the requester
(``olv_mtl_req``), which gives each one a tag and hands its message to the
transmit packer (``olv_mtl_tx``). The packer gathers messages into flits for
the replay layer. Flits from the peer land in the receive unit
(``olv_mtl_rx``), which hands requests (VC 0) to the completer
(``olv_mtl_cpl``) and responses (VC 1) back to the requester. The completer
issues requests to local memory, keeps what it needs about them in the
hazard table (``olv_mtl_hazard``), and sends the memory's responses to the
packer. The register file (``olv_mtl_regs``) holds the settings, counters
and interrupt. Shared constants (field positions, type codes, statuses,
register offsets) are in ``olv_mtl_defs.vh``.

.. code-block:: text

       s_req    m_rsp                                 s_tx         m_rx
         |        ^                                     ^            |
         v        |                                     |            v
    +-------------------+  requests  +---------------+  |   +---------------+
    | olv_mtl_req       |----------->| olv_mtl_tx    |--+   | olv_mtl_rx    |
    | checks, tags,     |   VC 0     | 4 slots per VC|      | flit register |
    | ID table,         |            | 1 data field  |      | per VC,       |
    | response register |            +---------------+      | format checks |
    +-------------------+                    ^              +---------------+
              ^                              | responses      |           |
              |                              | VC 1           |           |
              +------------------------------|----------------+ VC 1      |
                                             |                     VC 0   |
                                     +---------------+  +-------------+   |
    +-------------------+            | olv_mtl_cpl   |<-| olv_mtl_    |   |
    | olv_mtl_regs      |            | issue stage,  |->| hazard      |   |
    | APB3, counters,   |            | response turn |  | entries     |   |
    | irq               |            +---------------+  +-------------+   |
    +-------------------+              |    ^     ^                       |
                                       v    |     +-----------------------+
                                m_mem_req  s_mem_rsp
                                   (local memory)

What is seen at the ports is in the Olivares-MTL interface specification.
This page explains how the RTL gets there, unit by unit, and why it is built
that way.

Message paths
-------------

Units hand messages on with a valid and a ready, and no unit keeps a queue
of them. A request message is formed combinationally from ``s_req`` and the
allocated tag, and lands in the packer's slot registers in the cycle the
request is accepted. A response message is formed combinationally from
``s_mem_rsp`` and the hazard entry (or from the issue stage, for an
ADDRESS_ERROR answer), and lands in the packer in the cycle it is taken. The
receive unit presents the header of its current slot, the whole data field
and payload bits 359 to 104 (the mask) from its flit register.

.. list-table:: Between units
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning
   * - ``req_msg_*``
     - req, tx
     - Request header, lanes, masked flag, mask and data.
   * - ``cpl_msg_*``
     - cpl, tx
     - Response header, lanes and data (the memory's data, unregistered).
   * - ``rx_req_*``
     - rx, cpl
     - Head request of VC 0: header, data field and mask.
   * - ``rx_rsp_*``
     - rx, req
     - Head response of VC 1: header and data field.
   * - ``rx_rsp_room``
     - req, rx
     - The response register can take a link response in this cycle,
       whatever its tag.
   * - ``next_*``, ``stage_load``
     - cpl, hazard
     - Match bits, lines, write and ordered flags of the receive head, and
       the strobe that loads it into the issue stage.
   * - ``stage_clear``, ``free_valid``, ``free_index``
     - hazard, cpl
     - The staged request may issue, and the entry it will take.
   * - ``issue``, ``issue_op``, ``issue_tag``
     - cpl, hazard
     - A request was taken by the memory, with its operation and wire tag.
   * - ``retire``, ``retire_index``, ``retire_*``
     - cpl, hazard
     - A memory response was taken, and what the entry says about it.
   * - ``events``, ``malformed``
     - units, regs
     - One strobe per counter, and the drop of each VC. The register file
       registers them on the way in.

Requester
---------

The requester keeps per-tag state as four bit vectors, so that finding a
free tag, the lowest pending LINK_RESET or the lowest pending TIMEOUT is a
search for the lowest set bit over ``NUM_TAGS`` bits. The search is a
binary tree of priority encoders, eight levels for 256 tags, that gives the
index of the lowest set bit and whether any bit is set. Each node takes the
lower half's index when that half has a bit set and the upper half's
otherwise, and adds one index bit. An empty half gives index 0, so the lower
index bits need only an AND and an OR. Where the tags need a one-hot select
(the allocation and the local answer), it is decoded from the index. We do
not use the two's complement form (``bits & -bits``), because synthesis
builds it as a 256-bit carry chain.

A tag is FREE when neither ``outstanding_reg`` nor ``quarantined_reg`` is
set. The local ID and operation of a tag sit in a small register per tag,
which loads only on the tag's own gated clock, so the table needs no enable
multiplexer.

.. list-table:: Requester state
   :header-rows: 1

   * - Register
     - Bits (default build)
     - Meaning
   * - ``outstanding_reg``
     - 256
     - OUTSTANDING, including tags whose LINK_RESET is pending.
   * - ``quarantined_reg``
     - 256
     - QUARANTINED.
   * - ``timeout_mark_reg``, ``reset_mark_reg``
     - 2 × 256
     - TIMEOUT or LINK_RESET pending for the tag.
   * - ``age_reg``
     - 3 × 256
     - Ticks since the tag was taken, stopping at 7. Not reset.
   * - ``op_entry_reg``, ``id_entry_reg``
     - 12 × 256
     - Operation and local ID, on the tag's gated clock. Not reset.
   * - ``tick_count_reg``, ``tick_reg``
     - 17
     - The tick divider and its pulse.
   * - ``wait_count_reg``
     - 3
     - Ticks that the request on ``s_req`` has waited.
   * - ``answer_*_reg``
     - 13
     - The holding place for one local answer to ``s_req``. An empty place
       holds status OK, which no local answer carries.
   * - ``out_*_reg``
     - 2,062
     - The response register that drives ``m_rsp``. Its data part loads
       only with a link response, on a gated clock.
   * - ``prefer_local_reg``
     - 1
     - Which class goes first at the next load of the response register.

A request on ``s_req`` is checked in the cycle it is presented. A bad one,
or any request while ``tl_up`` or ``CTRL.REQ_ENABLE`` is low, or one whose
``wait_count_reg`` has reached ``LIMIT``, is answered locally. It is
accepted when the holding place is free or empties in this cycle, and it
goes straight into the response register instead when nothing else waits for
it and the register can load. Otherwise the request needs a free tag, no
flush in the cycle and the packer's ready. The two kinds of acceptance are
formed apart, and a local answer never looks at the packer's ready, which
arrives late (it depends on ``s_mem_rsp_tag`` through the completer). In
the cycle a request is sent, the lowest free tag becomes OUTSTANDING, its
entry clock writes the ID and operation, and the message enters the packer.
A WRITE is sent as WRITE_MASKED when any of its lines is not fully set in
the mask. Note that the tag in a waiting message can change
under it when a lower tag is freed, because the packer keeps nothing of a
message it has not taken.

A response from the receive unit is looked up by its tag. It is deliverable
when the tag is OUTSTANDING without a pending LINK_RESET and the type
matches the stored operation. A deliverable response is taken only when it
loads into the response register. Any other response is taken at once and
dropped, as late (QUARANTINED) or as bad. Nothing is taken in the cycle of
a flush.

Besides ``rsp_ready``, the requester gives the receive unit ``rsp_room``,
which is high when there is no flush, the response register can load and
no local answer has the next turn. It does not look at the message, so the
tag look-up stays off ``m_rx_ready``. Whether any TIMEOUT or LINK_RESET
mark is set is kept in two flops, loaded from the marks' next values, so
the OR of 256 marks is off that path too. Whenever a response is presented,
``rsp_room`` high means that ``rsp_ready`` is high as well. A response that
is dropped can also be taken while ``rsp_room`` is low.

The response register loads in a cycle where it is empty or its response is
taken. Link responses and local responses (LINK_RESET, then TIMEOUT, then
the holding place) are the two classes. When both wait, each load flips
``prefer_local_reg`` so that the other class goes next. A pending TIMEOUT
that loads quarantines its tag. If the tag's link response loads first, the
TIMEOUT mark is cleared with it and the agent sees only the link response.

Ages advance on ``tick_reg`` for OUTSTANDING tags that have no mark, and the
TIMEOUT mark is set at the tick where the age plus one reaches ``LIMIT``.
The request waiting on ``s_req`` counts ticks the same way in
``wait_count_reg``, cleared whenever ``s_req_valid`` is low or a request is
accepted.

Example: a READ to the peer and back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An agent of port A presents a READ of lines 1 and 2 of a block, ID 0x2A, in
cycle 0, with the link up and tag 5 the lowest free.

#. Cycle 0. The checks pass and the packer's VC 0 flit is empty, so the
   request is accepted. Tag 5 becomes OUTSTANDING, its entry stores READ
   and 0x2A, and slot 0 of VC 0 loads the READ header with tag 5, line
   count 1 (two lines less one) and the line address.
#. Cycle 1. The VC 0 flit holds one header-only message and VC 1 has
   nothing, so the flit goes at once when ``s_tx_ready`` is high.
#. At port B the payload transfers on VC 0 in cycle *t*. The flit register
   loads, and the format checks mark slot 0 as the only message to leave.
#. Cycle *t* + 1. The READ is the head. The issue stage is empty, so it
   loads: the block address, lines 0110, the aperture result and the
   conflict vector against the entries at memory are all registered now.
   The receive register is then empty again.
#. Cycle *t* + 2. Nothing blocks the stage, so ``m_mem_req_valid`` is high
   with the entry handed out, say 3. The memory takes it and entry 3 holds
   READ, wire tag 5, lines 0110 and the match bits.
#. Cycle *m*. The memory answers entry 3. The completer builds READ_DATA
   with tag 5, status OK, first line 1 and count 1, lanes 1 and 2, and the
   memory's data. The packer's data field is free and VC 1 has a credit, so
   the response is taken, lanes 1 and 2 are written and entry 3 is free
   again from *m* + 1.
#. Cycle *m* + 1. The VC 1 flit holds data, so it can go now.
#. At port A the payload transfers on VC 1 in cycle *u*. In *u* + 1 tag 5 is
   found OUTSTANDING with a READ, the response loads into the response
   register and tag 5 is FREE from *u* + 2, where ``m_rsp`` shows 0x2A, OK
   and the data in lanes 1 and 2.

Transmit packer
---------------

The packer keeps, per VC, the count of messages in its open flit and four
header slots, and one data field of four lanes for both VCs. The slots are
not cleared when a flit leaves. The count alone says which slots are sent,
and the slots above it go out as zero.

.. list-table:: Packer state
   :header-rows: 1

   * - Register
     - Meaning
   * - ``count_reg``
     - Per VC, messages in the open flit (4 for a WRITE_MASKED).
   * - ``owns_reg``, ``lanes_reg``
     - The VC whose open flit holds the data field, and its lanes in use.
   * - ``older_reg``
     - The VC whose open flit is older, 1 on a tie.
   * - ``claimed_reg``
     - The VC that last took a free data field (1 after reset, so VC 0
       wins the first contest).
   * - ``wait_reg``
     - Per VC, cycles since the open flit first yielded, saturating at 15.
   * - ``slot_reg``
     - 104 bits per slot, each on its own gated clock. Slots 1 to 3 of VC 0
       also take the mask of a WRITE_MASKED.
   * - ``lane_reg``
     - 512 bits per lane, each on its own gated clock.

The send choice (``sel``) depends only on these registers, ``tx_credit`` and
``PACK_WAIT``, and drives ``s_tx_vc`` and the payload multiplexer. It
follows the send policy of the specification, and always names an eligible
flit when there is one. ``s_tx_valid`` is high when some flit is eligible,
``s_tx_ready`` is high and there is no flush.

The readies to the requester and the completer are worked out twice, once
for a cycle where no flit leaves and once for a cycle where the chosen flit
leaves, and ``s_tx_ready`` picks one at the end. A message with data joins
when its VC already holds the data field and its lanes are free, or when
the field is free (or freed by the flit leaving now) and the VC has its
credit for the flit, which is ``tx_credit_two`` when its own flit is the one
leaving. When both VCs want a free field, the one in ``claimed_reg`` waits.
A WRITE_MASKED needs an empty open flit and the field, and fills all four
slots at once.

Receive
-------

Each VC has one 2,464-bit flit register, loaded on a gated clock and not
reset. The format checks run on ``m_rx_data`` as it arrives, and their
result is stored beside the flit as two 4-bit vectors: ``left_reg`` (slots
still to leave) and ``bad_reg`` (slots that are malformed). The current slot
is the lowest set bit of ``left_reg``. A good current slot is presented to
its consumer, and a malformed one leaves in one cycle without a handshake,
pulsing ``malformed`` for its VC.

A slot leaves as a message when it is slot 0 or, unless slot 0 holds a
WRITE_MASKED, when it is not EMPTY. Slots are checked in order, and only a
well-formed message adds its lanes to those claimed, so a malformed message
never takes lanes away from a good one behind it. The checks are an
instance per VC of one function (the rules differ only in which types are
known), both fed by ``m_rx_data``.

``m_rx_ready`` of a VC is high when ``left_reg`` is empty, or when only the
current slot is left and it is malformed or its consumer can take it. For
VC 0 that is the completer's ready. For VC 1 it is the requester's
``rsp_room`` and not its ``rsp_ready``, while the message itself still leaves
on ``rsp_ready``. A response that the requester drops as the last message of
its flit while ``rsp_room`` is low therefore leaves the flit register empty
for a cycle, and the next flit transfers one cycle later than it could.
A flush clears ``left_reg``. A payload that transfers in the flush cycle
itself is kept, because it can only have been sent after the replay layer
discarded its state.

Completer and hazard table
--------------------------

The completer moves one request at a time from the receive head into a
one-entry issue stage, and from there to ``m_mem_req``. The stage registers
drive every ``m_mem_req`` field, including full copies of the data and the
byte mask (2,304 bits on one gated clock). The mask is formed while the
request is loaded: every byte of its lines for READ and WRITE, the lines
ANDed with the received mask for WRITE_MASKED, and 4 or 8 bytes at the
target for ATOMIC.

The hazard table has one entry per request at memory. Besides the entry
fields it keeps a copy of the staged request's match bits, lines and flags,
and a conflict vector for it.

.. list-table:: Completer and hazard state
   :header-rows: 1

   * - Register
     - Unit
     - Meaning
   * - ``stage_valid_reg``, ``stage_inside_reg``
     - cpl
     - A request is staged, and it passed the aperture and
       ``CTRL.CPL_ENABLE`` when it was loaded.
   * - ``stage_op_reg`` to ``stage_amo_size_reg``
     - cpl
     - Operation, wire tag, block address, lines, first line, count and
       atomic fields of the staged request.
   * - ``stage_mask_reg``, ``stage_data_reg``
     - cpl
     - Byte mask and data for ``m_mem_req``, gated clock, not reset.
   * - ``seen_reg``
     - cpl
     - ``mem_idle`` has been high since reset (``STATUS.MEM_READY``).
   * - ``answer_turn_reg``
     - cpl
     - An ADDRESS_ERROR answer goes before a memory response next.
   * - ``live_reg``, ``orphan_reg``
     - hazard
     - Per entry, at memory, and orphaned by a flush.
   * - ``op_reg``, ``tag_reg``, ``lines_reg``, ``match_reg``
     - hazard
     - Per entry, operation, 11-bit wire tag, line mask and block address
       bits 11:0. The READ_DATA's first line and count are read back from
       the line mask.
   * - ``conflict_reg``
     - hazard
     - The entries that the staged request must wait for.
   * - ``fence_reg``, ``fence_index_reg``
     - hazard
     - An ordered request is at memory, and its entry.
   * - ``free_valid_reg``, ``free_index_reg``
     - hazard
     - The entry handed out to the next request.

The checks of a request are done a cycle ahead. In the cycle it loads into
the stage, the receive head's block is compared with the aperture, and its
match bits and lines with every live entry. The hits, less an entry whose
response is taken in that cycle, go into ``conflict_reg``. If the request
ahead issues in the same cycle and clashes with the head, the entry it
takes is added. After that a bit only drops, when its entry's response is
taken. The stage issues when ``conflict_reg`` is all zero, no ordered
request is at memory, an ordered staged request finds no entry live, an
entry is handed out and ``mem_idle`` has been seen. All of these are flops,
so ``m_mem_req_valid`` is an AND of registers. A staged request outside the
aperture does not issue. It becomes the ADDRESS_ERROR answer instead, which
waits for nothing but the packer.

The two aperture compares (block at least ``APERTURE_BASE``, and
``APERTURE_LIMIT`` at least block) are written as prefix trees over bit
pairs, each node passing on "greater" and "equal" for its span. Synthesis
had built the plain ``>=`` as a ripple chain, which came after the receive
unit's slot pick and was too slow.

The completer's ready to the receive unit is high when the stage is empty
or the staged request issues. An ADDRESS_ERROR answer being taken does not
count, because whether the answer has its turn depends on the memory
response, and with it on ``s_mem_rsp_tag``, which must stay off
``m_rx_ready``. An answered request therefore leaves the stage in the cycle
its answer is taken, and the next head loads a cycle later.

The entry handed out is registered. A new one is chosen in the cycle the
current one is taken, and in every cycle while none is handed out. The
choice is the lowest entry that is free before this cycle's memory response,
other than the one taken now, found by a prefix OR. The
search reads only flops. When it finds nothing, the entry whose memory
response is taken in this cycle goes next, through a multiplexer after the
search, because ``s_mem_rsp_tag`` arrives too late to go through the search
itself. For example, with entries 0 to 62 live and entry 63 issued, nothing
is left to search, and if entry 5's response is taken in the same cycle,
entry 5 is handed out next.

The entry does not move while a request is presented, so ``m_mem_req_tag``
stays steady. It also means that a request can take a higher entry than the
lowest free one, when a lower entry was freed after the last issue.

A memory response is kept when its entry is live, not an orphan,
``mem_idle`` has been seen and there is no flush. A kept response is taken
only when its message enters the packer, and the completer builds the
message straight from ``s_mem_rsp`` and the entry, so no response data is
stored. Any other response is taken at once and dropped. When a kept
response and an ADDRESS_ERROR answer are both waiting, ``answer_turn_reg``
picks, and it flips with every message sent.

Example: two conflicting writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Port A sends W1, a WRITE of lines 0 and 1 of block X, and then W2, a WRITE
of line 1 of block X. They overlap in lane 1, so they travel in different
flits. Entry 0 is the one handed out.

#. Cycle *c*. W1 is the head of VC 0 and the stage is empty, so W1 loads.
   Its flit's last message leaves, so ``m_rx_ready[0]`` is high and W2's
   flit can transfer in the same cycle, as it does here.
#. Cycle *c* + 1. W1 is presented and taken by the memory as entry 0, and
   the entry handed out moves to 1. W2 is the head, and the stage leaves in
   this cycle, so W2 loads. Entry 0 is not live yet, but W2 clashes with
   the staged W1 (same match bits, line 1 in both, both writes), so bit 0
   is loaded into ``conflict_reg``.
#. From *c* + 2, W2 is staged with bit 0 set and ``m_mem_req_valid`` is low.
#. Cycle *d*. The memory's response for entry 0 is taken, and WRITE_DONE
   goes to the packer. Bit 0 drops at the clock edge.
#. Cycle *d* + 1. W2 is presented with entry 1 and is taken. The memory
   sees W2 after W1's response, so W2's data is what line 1 keeps.

If W1 had issued earlier and its response were taken in the very cycle W2
loads, the load would leave bit 0 out. Entry 0 is free from the next cycle,
and the bit would otherwise hold W2 until some later request took entry 0
and was answered.

Flush and reset
---------------

``tl_flushed`` reaches the packer, the receive unit, the requester, the
completer and the hazard table, and each applies it in the cycle it pulses.

Example: a flush with messages in the packer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Port A's VC 0 flit holds a READ (tag 7) and a WRITE of lane 0 (tag 8, owning
the data field), and its VC 1 flit holds a WRITE_DONE for the peer's tag 20,
waiting for a VC 1 credit. ``tl_flushed`` pulses in cycle *f*.

#. Cycle *f*. The packer presents nothing and takes nothing. ``count_reg``,
   ``owns_reg`` and ``lanes_reg`` clear, which empties both flits. The
   slot and lane registers keep stale values. Slots above the count are
   sent as zero, and a stale lane can only appear in a lane that no
   message of its flit uses.
#. In the requester, every OUTSTANDING tag, 7 and 8 among them, gets a
   LINK_RESET mark and loses any TIMEOUT mark, and every QUARANTINED tag
   becomes FREE. No response and no request message is taken. ``tl_up``
   is low, so a request on ``s_req`` is answered with LINK_DOWN.
#. From *f* + 1 the LINK_RESETs load into the response register, lowest
   tag first, with priority over the other local answers, and each tag is
   FREE once its LINK_RESET has loaded.
#. The WRITE_DONE for tag 20 is lost. Port B's requester answers tag 20 with
   LINK_RESET after its own flush.
#. In the completer, every live entry becomes an orphan and stays live until
   its memory response is taken and dropped, so it still blocks conflicting
   requests and the fence. A staged request that is presented on
   ``m_mem_req`` stays and is issued as an orphan (``staged_orphan_reg``).
   A staged request not presented, or an ADDRESS_ERROR answer not yet sent,
   is dropped. Both receive registers empty.

After a reset of the layer the completer drops every memory response and
issues nothing until ``seen_reg`` is set, one cycle after ``mem_idle`` is
first high. Every output valid and ready is ANDed with ``rst_n`` so that
the block is quiet during reset, and the registers that decide them are
reset synchronously. Data registers are not reset.

Timing
------

The block runs at 320 MHz. The paths that we kept short on purpose are
these:

* ``s_tx_ready`` to the producers' readies. The packer computes both
  outcomes of the cycle ahead, so ``s_tx_ready`` only selects between two
  prepared values. ``s_tx_vc`` and the payload never depend on it.
* ``m_rx_ready``. It is a few gates of the unit's own registers and the
  consumer's ready, because the replay layer turns it into its receive RAM
  address in the same cycle. The completer's ready is "stage empty or
  issuing", and an issue is the registered ``m_mem_req_valid`` with
  ``m_mem_req_ready``. The requester's ``rsp_room`` comes from its own flops,
  ``m_rsp_ready`` and ``tl_flushed``. Neither looks at the message or at
  ``s_mem_rsp_tag``.
* ``m_mem_req_valid``. The aperture compare and the 64-entry address match
  run in the load cycle from the receive register, and the issue decision
  reads only the results.
* The free entry search. It runs beside the issue on flops alone and loads a
  register, so ``m_mem_req_tag`` and the entry write never wait for it, and
  the memory's response tag only reaches the multiplexer after it.

Everything that leaves a unit as a message is formed combinationally and
registered by the receiving unit. The register file registers every event
and both drops on the way in, so the units' late paths (the completer's
events follow ``s_mem_rsp_tag`` and the packer's ready) end at those flops.
An event that reaches the file in cycle *n* is held in ``event_reg`` in
*n* + 1, and its counter or ``IRQ_STATUS`` bit shows it from *n* + 2. The
other units strobe an event in the cycle of its cause, but the requester
registers its own, so its events reach the file a cycle after their cause
and show a cycle later than the others.

Synthesis of the default build (``make synth-mtl``) at 3,125 ps, slow
corner, meets the clock with a worst setup slack of +36.2 ps. The boundary
ports are constrained to the split in the Integration rules of the
Olivares-MTL interface specification (``s_tx_ready`` arrives by 1,350 ps,
``s_tx_valid`` and ``s_tx_data`` are due by 1,425 ps). The worst path is
``s_tx_ready`` to ``s_tx_valid`` through two cells. ``m_rx_ready[0]``
meets its boundary budget with 185.6 ps to spare, on a path from ``rst_n``,
and ``m_rx_ready[1]`` with 286.4 ps, on a path from ``tl_flushed``. The free
entry registers have 808.2 ps to spare (``free_valid_reg``, from
``s_mem_rsp_tag``). The layout estimate in the same report misses the clock
by 37 ps.

Area
----

.. list-table:: Flops and cells by unit, default build (``make synth-mtl``)
   :header-rows: 1

   * - Unit
     - Flops
     - Cells
     - Where the flops are
   * - ``olv_mtl_req``
     - 6,967
     - 26,962
     - ID and operation table 3,072, per-tag state and ages 1,792,
       response register 2,062
   * - ``olv_mtl_rx``
     - 4,792
     - 9,774
     - Two flit registers, less header bits never read
   * - ``olv_mtl_tx``
     - 2,750
     - 7,790
     - Eight header slots and the data field, less bits that are always
       zero
   * - ``olv_mtl_cpl``
     - 2,383
     - 6,021
     - Issue stage, 2,304 of it data and mask
   * - ``olv_mtl_hazard``
     - 2,081
     - 8,822
     - 64 entries of 31 bits, the staged copy and conflict vector
   * - ``olv_mtl_regs``
     - 337
     - 1,586
     - Settings, interrupt bits, twelve 16-bit counters and the registered
       events and drops
   * - ``olv_mtl`` (top)
     - 0
     - 71
     - None. Its cells are buffers, a tie cell and the OR of the two drops.
   * - Total
     - 19,310
     - 61,026
     -

The budget of the architecture plan (under 16,000 flops and 45,000 cells)
is missed by both figures. The plan estimated 14,300 flops. It did not
count the completer's issue-stage copy of data and mask (2,304) or the
requester's response data register (2,048), and its per-tag state of about
1,300 is 2,304 in the RTL (four state bits, a 3-bit age and the 2-bit
operation per tag). The receive registers, packer, local-ID table and
completer entries are close to the estimate. The requester has almost half
of the cells. Besides its flops, the RTL gives it next-state logic for each
of the 256 tags, two 256-to-1 read multiplexers on the ID table (one for
link responses, one for local answers) and lowest-bit searches over three
tag vectors.

We also tried to save area by removing the requester's response data
register (2,048 flops) and driving ``m_rsp_data`` from the receive unit's
VC 1 flit register, which then had to hold its flit until ``m_rsp`` took the
response. That build came to 55,787 cells and 17,327 flops
(``make synth-mtl``), but it halved the rate of flits that carry a single
READ_DATA, so it was not taken.

No flop array is above 4,096 bits, so the block uses no RAM wrapper.

Clock gates
-----------

Every gate goes through the block's clock-gate wrapper,
``olv_mtl_clock_gate``, a latch-based model in RTL that synthesis replaces
with the platform's integrated gate. Registers on a gated clock have no
reset and no enable.

.. list-table::
   :header-rows: 1

   * - Unit
     - Gates
     - Registers
     - Enable
   * - ``olv_mtl_req``
     - ``NUM_TAGS`` (256)
     - ID and operation of one tag, 12 bits each
     - The tag is allocated
   * - ``olv_mtl_req``
     - 1
     - Response data, 2,048 bits
     - A link response loads
   * - ``olv_mtl_tx``
     - 8
     - One header slot, 104 bits each
     - A message (or the mask) is written to the slot
   * - ``olv_mtl_tx``
     - 4
     - One data lane, 512 bits each
     - A message with data in that lane is taken
   * - ``olv_mtl_rx``
     - 2
     - One flit register, 2,464 bits each
     - A payload of that VC transfers
   * - ``olv_mtl_cpl``
     - 1
     - Stage data and mask, 2,304 bits
     - A request loads into the stage

That is 272 gates in the default build. The gate per tag puts one
integrated gate on every 12 flops, in place of a 12-bit enable multiplexer
per tag.

Checkers
--------

Each unit has a bound checker in ``dv/checkers``, compiled into every
simulation of the block (unit benches and the pair bench). Each checker
starts at the first clock edge in reset, because flops start random in
simulation.

.. list-table::
   :header-rows: 1

   * - Checker
     - What it asserts
   * - ``olv_mtl_req_checker``
     - Handshake rules on ``s_req`` and ``m_rsp``, a waiting message held
       unless the link drops, the wait expires or a flush comes, the
       lowest free tag allocated, the tag states and marks exclusive, the
       flush marking every OUTSTANDING tag and freeing every QUARANTINED
       one, one load of the response register per cycle with the right
       class of status, no class loading twice in a row while the other
       waits, ``rsp_room`` high only with ``rsp_ready`` for a presented
       response, each event one cycle after its cause, and the registered
       any-mark flags equal to the OR of their mark sets.
   * - ``olv_mtl_tx_checker``
     - ``s_tx_valid`` only with ``s_tx_ready`` and the VC's credit, no
       empty flit, slot 0 typed and empty slots zero, one owner of the data
       field with lanes in use exactly when owned, the field taken only
       under the credit rule and held only with ``tx_credit``, the yield
       rules of the send policy, and nothing sent or taken in a flush.
   * - ``olv_mtl_rx_checker``
     - The release 1.1 consumer rule on each ``m_rx_ready``, ready only
       with room and always when empty, one message leaving per cycle and
       VC, messages held until taken, request types on VC 0 and response
       types on VC 1, and nothing leaving in a flush cycle.
   * - ``olv_mtl_hazard_checker``
     - Its own copy of the table, kept from the handshakes, against
       ``live_reg``, ``busy`` and the entry fields, a free entry never
       live, every issue free of conflicts with the live entries and within
       the fence rules, no conflicting pair at memory, an ordered request
       alone at memory, and the READ lines recovered on retire.
   * - ``olv_mtl_cpl_checker``
     - The environment rules it relies on (receive head and memory
       response held, responses only for live entries after ``mem_idle``),
       ``m_mem_req`` fields held while presented, no issue before
       ``mem_idle`` has been seen, the tag equal to the entry handed out,
       responses dropped before ``mem_idle`` and for orphans, a kept
       response sent in the cycle it is taken, and the message status and
       lanes.
   * - ``olv_mtl_regs_checker``
     - APB ready and error, zero read data for unmapped words, ``irq`` as
       the enabled status, an event beating a clear, and each counter's
       step, saturation and clear against its own model.

Covers in each checker mark the corner cases the benches must reach, such
as a full table, the head clashing with the request issuing in its load
cycle, a freed entry reused in the next cycle, and a TIMEOUT racing its
link response.

Decisions not in the architecture plan
--------------------------------------

.. list-table::
   :header-rows: 1

   * - Decision
     - Reason
   * - A one-entry issue stage with its own copy of data and mask, in
       front of ``m_mem_req``.
     - The memory port is driven from flops and the checks of the next
       request run a cycle ahead. It costs 2,304 flops.
   * - A registered entry pointer that moves only on issue or while none
       is free.
     - Keeps ``m_mem_req_tag`` steady and the search off the issue path.
   * - The entry freed in the cycle is handed out only when no other is
       free, through a multiplexer after the search.
     - Keeps ``s_mem_rsp_tag`` out of the search, which missed the clock
       with it.
   * - The completer's ready leaves out an ADDRESS_ERROR answer being
       taken.
     - Keeps ``s_mem_rsp_tag`` off ``m_rx_ready[0]``, at the cost of a
       cycle after each answered request.
   * - ``m_rx_ready[1]`` from the requester's ``rsp_room`` instead of its
       ``rsp_ready``.
     - Keeps the tag look-up off ``m_rx_ready[1]``, at the cost of an empty
       cycle after a dropped last response that found no room.
   * - Event inputs registered in the register file.
     - The units' late event paths end at these flops instead of running
       on through the counter adders.
   * - A conflict vector loaded once per request, with bits dropping on
       retire.
     - The issue decision becomes an OR of flops instead of a 64-way
       compare.
   * - The fence is one flag and one entry number (``fence_reg``), and an
       ordered request itself waits for ``live_reg`` to be empty.
     - At most one ordered request is at memory, and then alone, so one
       entry number is enough.
   * - Format checks at load, stored as ``left_reg`` and ``bad_reg``.
     - The per-message path to the consumers and to ``m_rx_ready`` then
       starts at flops.
   * - A payload that transfers in a flush cycle is kept.
     - It was sent after the replay layer discarded its state.
   * - A gate per requester tag entry, and one per slot and lane in the
       packer.
     - Saves an enable multiplexer on every bit of those registers.
   * - ADDRESS_ERROR answers and memory responses alternate, memory first
       after reset.
     - Neither can starve the other.
