Olivares-MTL interface specification
====================================

Olivares-MTL is the memory-semantic transaction layer of one port. It carries
remote loads, stores and atomics between the local on-die fabric and the
peer port's memory over Olivares-RPL. Each port is a requester, through which
local agents reach the peer's memory, and a completer, through which the peer
reaches local memory. Its main job is ordering: what the peer's memory sees,
and in what order, for every request this port sends.

The block runs on the clock of its Olivares-RPL (320 MHz) with one
synchronous active-low reset, ``rst_n``. Requests travel on VC 0 of the
replay layer and responses on VC 1, so a response never waits behind a
request. Every bus is block-aligned: a 256-byte block is four 64-byte lines,
and line *j* of a block is always on byte lanes 64 *j* to 64 *j* + 63 of the
local request data, the flit's data field and the memory port. No data is
ever rotated.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_TAGS``
     - 32 to 2,048, power of two
     - 256
     - Requester tags, so requests outstanding at once
   * - ``ID_W``
     - 1 to 16
     - 10
     - Width of the local request ID
   * - ``CPL_DEPTH``
     - 8 to 128, power of two
     - 64
     - Completer entries, so requests at the local memory at once

The default build (``rtl/olv_mtl.f``) is shipped. The small build
(``rtl/olv_mtl_small.f``: ``NUM_TAGS`` 32, ``ID_W`` 4, ``CPL_DEPTH`` 8) is
tested but not shipped, so that tag exhaustion and a full completer table are
reached in short runs. In the tables below ``CPL_W`` is log2 of
``CPL_DEPTH``.

Ports
-----

Every valid/ready pair follows the usual rules: once valid is high it stays
high, with its fields unchanged, until ready is high in the same cycle.

.. list-table:: Local requests
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_req_valid``
     - in
     - 1
     - A request is presented.
   * - ``s_req_ready``
     - out
     - 1
     - The request is accepted in this cycle. It may depend on
       ``s_req_valid`` and the request's fields.
   * - ``s_req_op``
     - in
     - 2
     - 0 READ, 1 WRITE, 2 ATOMIC. 3 is a bad request.
   * - ``s_req_id``
     - in
     - ``ID_W``
     - Local ID, returned with the response. IDs need not be unique.
   * - ``s_req_addr``
     - in
     - 57
     - Byte address. For READ and WRITE the first line's address, with bits
       5:0 zero. For ATOMIC the target's address, aligned to its size.
   * - ``s_req_lines``
     - in
     - 3
     - READ and WRITE: line count, 1 to 4. Bits 7:6 of the address plus
       the count must not exceed 4, so the lines lie in one block. Ignored
       for ATOMIC.
   * - ``s_req_ordered``
     - in
     - 1
     - The request is ordered (see Ordering contract).
   * - ``s_req_mask``
     - in
     - 256
     - WRITE: byte mask of the block, bit *b* for byte *b*. Bits outside
       the request's lines must be zero. Ignored for READ and ATOMIC.
   * - ``s_req_data``
     - in
     - 2,048
     - WRITE: data of the block, byte *b* at bits 8 *b* + 7 to 8 *b*.
       ATOMIC: operands in the lane of the target line (see Atomics).
       Ignored for READ.
   * - ``s_req_amo_op``
     - in
     - 4
     - ATOMIC operation (see Atomics). Ignored otherwise.
   * - ``s_req_amo_size``
     - in
     - 1
     - ATOMIC size: 0 for 32 bits, 1 for 64 bits. Ignored otherwise.

.. list-table:: Local responses
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_rsp_valid``
     - out
     - 1
     - A response is presented.
   * - ``m_rsp_ready``
     - in
     - 1
     - The local agent takes it.
   * - ``m_rsp_id``
     - out
     - ``ID_W``
     - ID of the request.
   * - ``m_rsp_status``
     - out
     - 3
     - Status (see Statuses).
   * - ``m_rsp_data``
     - out
     - 2,048
     - READ with status OK: the block, with the requested lines valid.
       ATOMIC with status OK: the old value in bits 63:0, zero-extended
       for 32 bits, and zero elsewhere. Undefined otherwise.

.. list-table:: Local memory, for the completer
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_mem_req_valid``
     - out
     - 1
     - A memory request is presented.
   * - ``m_mem_req_ready``
     - in
     - 1
     - The memory takes it.
   * - ``m_mem_req_op``
     - out
     - 2
     - 0 READ, 1 WRITE, 2 ATOMIC.
   * - ``m_mem_req_addr``
     - out
     - 49
     - Block address (byte address bits 56:8).
   * - ``m_mem_req_lines``
     - out
     - 4
     - Lines of the block that the request touches, bit *j* for line *j*.
   * - ``m_mem_req_mask``
     - out
     - 256
     - Bytes that the request touches: for a WRITE the bytes to write
       (whole lines, or the mask of a masked write), for an ATOMIC its 4 or
       8 target bytes, for a READ every byte of its lines.
   * - ``m_mem_req_data``
     - out
     - 2,048
     - WRITE: the block's data, valid where the mask is set. ATOMIC:
       operands in the lane of the target line. Undefined elsewhere.
   * - ``m_mem_req_amo_op``
     - out
     - 4
     - ATOMIC operation.
   * - ``m_mem_req_amo_size``
     - out
     - 1
     - ATOMIC size.
   * - ``m_mem_req_tag``
     - out
     - ``CPL_W``
     - Completer entry, returned with the response.
   * - ``s_mem_rsp_valid``
     - in
     - 1
     - A memory response is presented.
   * - ``s_mem_rsp_ready``
     - out
     - 1
     - The completer takes it.
   * - ``s_mem_rsp_tag``
     - in
     - ``CPL_W``
     - Entry of the request answered.
   * - ``s_mem_rsp_error``
     - in
     - 1
     - The memory could not perform the request.
   * - ``s_mem_rsp_data``
     - in
     - 2,048
     - READ: the block, valid in the requested lines. ATOMIC: the old value
       in bits 63:0, zero-extended for 32 bits. Ignored for WRITE and on an
       error.
   * - ``mem_idle``
     - in
     - 1
     - The memory has no request of this port outstanding.

.. list-table:: Olivares-RPL, connected by name
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_tx_valid``
     - out
     - 1
     - A payload is presented. Raised only in a cycle where ``s_tx_ready``
       is high, so every payload presented is taken in the same cycle.
   * - ``s_tx_ready``
     - in
     - 1
     - The replay layer takes a payload of VC ``s_tx_vc``.
   * - ``s_tx_vc``
     - out
     - 2
     - VC of the payload: 0 or 1.
   * - ``s_tx_data``
     - out
     - 2,464
     - Payload (see Flit payload).
   * - ``tx_credit``
     - in
     - 2
     - The VC has at least one credit.
   * - ``tx_credit_two``
     - in
     - 2
     - The VC has at least two credits.
   * - ``m_rx_valid``
     - in
     - 1
     - A payload is presented.
   * - ``m_rx_ready``
     - out
     - 2
     - Per VC: the layer can take a payload of that VC.
   * - ``m_rx_vc``
     - in
     - 2
     - VC of the presented payload.
   * - ``m_rx_data``
     - in
     - 2,464
     - Payload.
   * - ``tl_up``
     - in
     - 1
     - The replay layer is running with its peer.
   * - ``tl_flushed``
     - in
     - 1
     - One-cycle pulse: the replay layer has discarded its state.

The APB3 slave (``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``,
``s_apb_paddr`` of 12 bits, ``s_apb_pwdata``, ``s_apb_prdata``,
``s_apb_pready``, ``s_apb_pslverr``) and the level interrupt ``irq`` behave
as in Olivares-RPL: ``s_apb_pready`` is high in every access phase,
``s_apb_pslverr`` is high with it for an address that holds no register, and
a write to a read-only register is ignored without an error.

Each ``m_rx_ready`` bit never depends on ``m_rx_valid``, ``m_rx_vc`` or
``m_rx_data``, and once high it stays high until a payload of its VC
transfers, ``tl_flushed`` pulses or the layer is reset. This is the consumer
rule of Olivares-RPL release 1.1.

Local requests
--------------

A request is checked when it is presented. It is a bad request when any of
these holds:

* ``s_req_op`` is 3,
* READ or WRITE: address bits 5:0 are not zero, ``s_req_lines`` is 0 or
  above 4, or address bits 7:6 plus the count exceed 4,
* WRITE: a mask bit outside the request's lines is set,
* ATOMIC: ``s_req_amo_op`` is above 9, or the address is not aligned to
  the size (bits 1:0 for 32 bits, bits 2:0 for 64 bits).

A bad request is answered locally with BAD_REQUEST and sends nothing. While
``tl_up`` is low or ``CTRL.REQ_ENABLE`` is clear, every good request is
answered locally with LINK_DOWN and sends nothing. A request answered
locally is accepted when the requester can take its local response, which
happens in the cycle it is presented unless another local response is still
waiting for ``m_rsp``.

Otherwise the request takes a free tag and its message goes to the transmit
packer in the cycle it is accepted. It waits while no tag is free or the
packer can't take its message. Requests leave in the order they were
accepted, and the peer's completer receives them in that order. A WRITE
whose mask sets every byte of its lines is sent as WRITE, and any other
WRITE as WRITE_MASKED.

A request that has waited at ``s_req`` for the completion timeout (see
Timeouts) is accepted and answered locally with TIMEOUT, and sends nothing.

Statuses
--------

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - The request took effect at the peer's memory.
   * - 1
     - BAD_REQUEST
     - The request failed the local checks. Nothing was sent.
   * - 2
     - LINK_DOWN
     - The replay layer was not up or requests were disabled. Nothing was
       sent.
   * - 3
     - TIMEOUT
     - No response within the completion timeout, or the request waited at
       ``s_req`` that long. The request may or may not have taken effect.
   * - 4
     - LINK_RESET
     - The replay layer was flushed while the request was outstanding. It
       may or may not have taken effect.
   * - 5
     - ADDRESS_ERROR
     - The request was outside the peer's aperture, or the peer's completer
       was disabled. It did not reach memory.
   * - 6
     - MEMORY_ERROR
     - The peer's memory reported an error.

Atomics
-------

An atomic targets 4 or 8 naturally aligned bytes. Its operands are in the
lane of its target line (lane *L* = address bits 7:6), as 64-bit values:
operand A in bits 63:0 of the lane and operand B in bits 127:64. A 32-bit
atomic uses the low 32 bits of each. The memory performs the atomic as one
indivisible operation and returns the old value.

.. list-table::
   :header-rows: 1

   * - Code
     - Operation
     - New value
   * - 0
     - ADD
     - old + A, modulo the size
   * - 1
     - SWAP
     - A
   * - 2
     - CAS
     - A if old equals B, else old
   * - 3
     - AND
     - old AND A
   * - 4
     - OR
     - old OR A
   * - 5
     - XOR
     - old XOR A
   * - 6
     - SMIN
     - the smaller of old and A, signed
   * - 7
     - SMAX
     - the larger of old and A, signed
   * - 8
     - UMIN
     - the smaller of old and A, unsigned
   * - 9
     - UMAX
     - the larger of old and A, unsigned

Memory values are little-endian: byte *b* of the block is bits 8 *b* + 7 to
8 *b* of the data, and a value's lowest byte is at its address.

Flit payload
------------

The 2,464-bit payload of one replay-layer flit holds four 104-bit header
slots and one 2,048-bit data field of four 512-bit lanes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 104 *i* + 103 to 104 *i*
     - Header slot *i*, *i* = 0 to 3
   * - 416 + 512 *j* + 511 to 416 + 512 *j*
     - Data lane *j*, *j* = 0 to 3, line *j* of a block

Every message of a flit is on the flit's VC. Messages fill the slots from
slot 0 up, and the slots after the last message are EMPTY (type 0). A message
with data puts each of its lines in the lane of that line's position in its
block, so several data messages share a flit when their lanes don't overlap.
A WRITE_MASKED takes the whole flit: it is in slot 0, its data is in the
lanes of its lines, and its byte mask fills bits 359 to 104 of the payload
(slots 1 to 3). The remaining 56 bits of slot 3 are sent as zero.

Every header has its type in bits 3:0 and its tag in bits 14:4. Tags on the
wire are 11 bits whatever ``NUM_TAGS`` is. A field not listed for a type is
sent as zero and ignored by the receiver.

.. list-table::
   :header-rows: 1

   * - Type
     - Code
     - VC
     - Lanes
     - Fields
   * - READ
     - 1
     - 0
     - none
     - ordered (15), line address (66:16), line count − 1 (68:67)
   * - WRITE
     - 2
     - 0
     - its lines
     - as READ
   * - WRITE_MASKED
     - 3
     - 0
     - its lines, whole flit
     - as READ
   * - ATOMIC
     - 4
     - 0
     - the target line
     - ordered (15), byte address (72:16), operation (76:73), size (77)
   * - READ_DATA
     - 8
     - 1
     - its lines if OK, else none
     - status (17:15), first line (19:18), line count − 1 (21:20)
   * - WRITE_DONE
     - 9
     - 1
     - none
     - status (17:15)
   * - ATOMIC_DONE
     - 10
     - 1
     - none
     - status (17:15), old value (81:18)

The line address is byte address bits 56:6, so its bits 1:0 (header bits
17:16) are the first line in the block. A response status on the wire is OK,
ADDRESS_ERROR or MEMORY_ERROR.

Malformed messages
~~~~~~~~~~~~~~~~~~

The receive unit drops a message, counts it in ``CNT_MALFORMED`` and sets
``IRQ_STATUS.MALFORMED`` when any of these holds:

* its type is unknown, or is a request on VC 1 or a response on VC 0,
* slot 0 of the flit is EMPTY (the EMPTY slot 0 counts as one malformed
  message),
* an earlier slot of its flit is EMPTY (each such message counts as one
  more, so a flit of EMPTY, READ, READ counts three),
* its lanes overlap the lanes of an earlier message of its flit,
* a WRITE_MASKED is not in slot 0 (a WRITE_MASKED in slot 0 owns the
  whole flit on either VC, so its slots 1 to 3 are never read as messages),
* a request's first line plus its line count exceeds 4,
* an ATOMIC's operation is above 9 or its address is not aligned to its
  size,
* a response's tag is ``NUM_TAGS`` or more, its status is not OK,
  ADDRESS_ERROR or MEMORY_ERROR, or a READ_DATA's first line plus its line
  count exceeds 4.

Only well-formed messages claim lanes for the overlap check. EMPTY slots
after the last message are padding and are not counted. A request dropped
as malformed gets no response from this port, so its requester answers it
with TIMEOUT.

Transmit packer
---------------

The packer keeps one open flit per VC, each with four header slots, and one
data field that both VCs share. The data field belongs to the first open
flit that puts data in it, until that flit is sent. A VC may take the data
field only when it holds a credit for its open flit: ``tx_credit`` of that
VC is high in a cycle where no flit of the VC is sent, or ``tx_credit_two``
is high in the cycle one is sent. The layer is the only user of the
replay layer's credits, so a flit holding the data field always has its
credit, and a VC without credit never blocks the other. A header-only flit
of a VC without credit waits in its own slots and blocks only its own VC.

A message joins its VC's open flit when a slot is free and, if it has data,
the data field is free (with the credit above) or already belongs to that
VC with the message's lanes free. A WRITE_MASKED needs an empty open flit
and the data field. When a flit leaves, a message can enter its VC's slots
in the same cycle. A message that can't join waits at the packer's input.

One flit is sent per cycle. ``s_tx_vc`` names the VC chosen by the send
policy below, which never depends on ``s_tx_ready``, and ``s_tx_valid`` is
raised only when ``s_tx_ready`` is high. A flit is eligible when it holds at
least one message and its VC's ``tx_credit`` is high. It can go now when it
carries data or holds four messages.

1. A flit that can go now goes. When both VCs have one, the one whose first
   message entered earlier goes (VC 1 on a tie).
2. A part-filled header-only flit goes at once when the other VC has no
   eligible flit, or when the other VC's eligible flit is also part-filled
   and header-only and this one is older (VC 1 on a tie).
3. A part-filled header-only flit yields to an eligible flit of the other
   VC that can go now for at most ``PACK_WAIT`` cycles, counted from the
   first cycle it yielded, and then goes ahead of it.

So the packer adds no latency on an idle link, and on a link busy with data
flits in one direction's other VC it gathers header-only messages into
flits of up to four. ``PACK_WAIT`` counts clock cycles from the first cycle
the flit was passed over, whether or not a flit was sent in them. With
``PACK_WAIT`` 0 a header-only flit never yields, so a stream of header-only
messages on one VC can hold back the other VC's data flits for as long as
it lasts.

When both VCs want the free data field in one cycle, the VC that took it
last waits (VC 0 wins the first such case after reset). A VC may take the
data field in the cycle the other VC's flit that holds it is sent, under
its own credit rule. Lanes that no message of a flit uses carry whatever
the data field holds, and header slots after the last message are zero.
While ``tl_flushed`` is high nothing is presented on ``s_tx``, and with
nothing to send ``s_tx_vc`` reads 1. The packer's readies to the requester
and the completer depend on the other producer's message when both want the
free data field in one cycle, so neither producer may make its valid depend
on its ready.

Receive
-------

Each VC has one flit register. Its ``m_rx_ready`` is high when the register
is empty or its last message leaves in this cycle. For VC 1 the last message
counts as leaving only when the response register could take it, so a
response that the requester drops as the last of its flit while the register
is busy leaves the flit register empty for a cycle. This keeps the tag
look-up off ``m_rx_ready``. Messages leave one per
cycle per VC, in slot order, each to its consumer: VC 0 requests to the
completer and VC 1 responses to the requester. The first message of a flit
can leave in the cycle after the flit transfers. A malformed message leaves
without reaching its consumer. A payload that transfers in the cycle
``tl_flushed`` pulses is kept, although a replay layer that meets its own
specification presents none then. The completer gets the header, the whole
data field and payload bits 359 to 104 as the mask, which means something
only for a WRITE_MASKED. On ``tl_flushed`` both registers are emptied
and no message leaves in that cycle.

Requester tags and timeouts
---------------------------

Each tag is FREE, OUTSTANDING or QUARANTINED. An accepted request takes the
lowest free tag, which becomes OUTSTANDING, and the requester keeps its local
ID and operation. A response message from the link is matched by its tag:

.. list-table::
   :header-rows: 1

   * - Tag state
     - Response type
     - Outcome
   * - OUTSTANDING
     - matches the request (READ_DATA for READ, WRITE_DONE for WRITE,
       ATOMIC_DONE for ATOMIC)
     - delivered on ``m_rsp`` with the peer's status, tag FREE
   * - OUTSTANDING
     - does not match
     - dropped, ``CNT_BAD_RESPONSE``, ``IRQ_STATUS.BAD_RESPONSE``, tag stays
       OUTSTANDING
   * - QUARANTINED
     - any
     - dropped, ``CNT_LATE_RESPONSE``, tag FREE
   * - FREE
     - any
     - dropped, ``CNT_BAD_RESPONSE``, ``IRQ_STATUS.BAD_RESPONSE``
   * - LINK_RESET pending
     - any
     - dropped, ``CNT_BAD_RESPONSE``, ``IRQ_STATUS.BAD_RESPONSE``

Timeouts
~~~~~~~~

A tick pulses every ``TIMEOUT.TICK`` cycles (0 acts as 1), and ``LIMIT`` is
``TIMEOUT.LIMIT`` ticks (0 acts as 1). Each OUTSTANDING tag has an age that
starts at 0 when the tag is taken and counts ticks. When the age reaches
``LIMIT`` the tag's TIMEOUT is pending. A request is therefore timed out
after more than (``LIMIT`` − 1) × ``TICK`` and at most ``LIMIT`` × ``TICK``
cycles. A pending TIMEOUT competes for ``m_rsp`` like any local response.
When it is taken, the tag becomes QUARANTINED, ``CNT_TIMEOUT`` counts and
``IRQ_STATUS.TIMEOUT`` is set. If the tag's link response is taken first,
it is delivered and the TIMEOUT is dropped. Either way the local agent gets
exactly one response. A QUARANTINED tag is never reused until its late
response arrives or the layer is flushed. A request whose TIMEOUT is taken
while its message still waits in the packer is sent all the same, and its
response is then a late one.

A request waiting at ``s_req`` counts ticks in the same way from the first
cycle it is presented, and when the count reaches ``LIMIT`` it is answered
with TIMEOUT, counted in ``CNT_TIMEOUT`` and raising ``IRQ_STATUS.TIMEOUT``.
A request answered locally gets BAD_REQUEST if it is bad, otherwise
LINK_DOWN if the link is down or requests are disabled, otherwise TIMEOUT.

The tick counter runs from reset, so the first tick comes ``TICK`` cycles
after reset, and a tick in the cycle a request is accepted does not count
for it. On an idle response port a tag's TIMEOUT is on ``m_rsp`` two cycles
after the tick that brings its age to ``LIMIT``, and a request waiting at
``s_req`` is answered (accepted) in the cycle after the tick that brings its
count to ``LIMIT``, with its TIMEOUT on ``m_rsp`` in the next cycle. Ages stop at 7. Lowering ``LIMIT`` below the age of an OUTSTANDING
tag makes its TIMEOUT pending at the next tick.

Response port
~~~~~~~~~~~~~

``m_rsp`` is driven by one response register. Responses come from two
classes: link responses, and local responses (LINK_RESET, then TIMEOUT of a
tag, then answers to requests at ``s_req``, in that order of priority within
the class, lowest tag first among tags). When both classes have a response
waiting and the register can load, they take turns (after each load the
other class goes first at the next one), so each class gets at least every
second load. A local answer to a request at ``s_req`` waits in one holding
place of its own and goes straight into the response register when nothing
else is waiting. The register loads in a cycle where it is empty or
its response is taken. On an idle port a link response is on ``m_rsp`` 2
cycles after its flit transfers on ``m_rx``, and a local answer to a request
at ``s_req`` is on ``m_rsp`` in the cycle after the request is accepted.
Responses are not ordered, whatever the order of their requests.

Completer
---------

Requests from VC 0 reach the completer in the order the peer sent them and
are issued to memory strictly in that order, one per cycle at most. The
completer has ``CPL_DEPTH`` entries. The request at the head goes to memory
when all of these hold:

* a free entry exists,
* no entry at memory conflicts with it,
* no ordered request is at memory, and if the request is ordered, no entry
  is at memory at all,
* the completer has seen ``mem_idle`` high since reset,
* ``m_mem_req_ready`` is high.

Two requests conflict when their blocks match on block address bits 11:0
(byte address bits 19:8), their lines overlap, and at least one of them is a
write or an atomic. The match is conservative: requests to different blocks
with equal bits 11:0 are ordered too, which only delays them. Reads pass
reads, and requests to different lines of one block don't wait for each
other.

A request outside the aperture (its block address below ``APERTURE_BASE``
or above ``APERTURE_LIMIT``), or any request while ``CTRL.CPL_ENABLE`` is
clear, is answered with ADDRESS_ERROR, counted in ``CNT_ADDRESS_ERROR`` and
never reaches memory. It is answered in its place in the order, once the
requests ahead of it have gone to memory, without waiting for conflicts,
fences or a free entry. The request after it reaches the head of the issue
order no earlier than the cycle after the answer is taken, so ADDRESS_ERROR
answers go at most one every second cycle.

A memory response is taken in a cycle where its response message can enter
the packer. Its entry is freed in that cycle and can be taken again in the
next. A READ is answered with READ_DATA carrying the memory's data in the
request's lanes, a WRITE or WRITE_MASKED with WRITE_DONE and an ATOMIC with
ATOMIC_DONE carrying the old value. With ``s_mem_rsp_error`` the status is
MEMORY_ERROR, ``CNT_MEMORY_ERROR`` counts and a READ_DATA carries no data.
The completer sends its response messages one per cycle. When a memory
response and an ADDRESS_ERROR answer are both ready, they take turns: after
a memory response the answer goes first, and after an answer the memory
response, with the memory first after reset. An ATOMIC_DONE with an error
status carries an old value of zero. ``CNT_MEMORY_ERROR`` and
``CNT_ADDRESS_ERROR`` count the response messages sent, so an error
response of an orphan is not counted.

The entry for the next request is chosen in the cycle the one before it
is taken, or while none is free, and then stays: it is the lowest entry
free before that cycle's memory response, or the entry freed by that
response when no other is free. ``m_mem_req_tag`` and every other field
stay steady while a request is presented. The aperture and
``CTRL.CPL_ENABLE`` are applied as they stand in the cycle the request
reaches the head of the issue order. ``m_mem_req_amo_op`` and
``m_mem_req_amo_size`` are zero for a READ or a WRITE. The first request
after reset issues no earlier than the cycle after ``mem_idle`` is first
seen high.

The memory must return exactly one response per request, with the tag of an
entry at memory. A response with any other tag is a fault of the memory,
which the checker flags. It is dropped.

After a reset of the layer the completer issues nothing, and takes and drops
every memory response, until it has seen ``mem_idle`` high. So a response to
a request issued before the reset is never taken for a new one.
``STATUS.MEM_READY`` shows that ``mem_idle`` has been seen.

Ordering contract
-----------------

This is what the layer promises. The Olivares-MTL testbench's reference
model checks it from what each memory model saw and when.

1. Requests of one port reach the peer's completer in the order the
   requester accepted them.
2. Two requests from one port that overlap in at least one line, and are not
   both reads, take effect at the peer's memory in the order they were
   accepted. The second reaches the memory port only after the memory's
   response to the first has been taken.
3. An ordered request takes effect after every earlier request of its port
   and before every later one.
4. An atomic is indivisible, because the memory performs it.
5. Every accepted request gets exactly one response, from the peer or local
   (BAD_REQUEST, LINK_DOWN, TIMEOUT, LINK_RESET), and a late response after a
   TIMEOUT is never delivered.
6. Requests of different ports, reads of one port to the same lines, and
   requests to different lines have no order. Responses have no order.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two writes of one port to one line
     - The later write reaches memory after the earlier one's response, so
       the later data stays.
   * - A read and a write of one port on overlapping lines, either order
     - The read sees the memory as it was before the write if it was
       accepted first, and after the write otherwise.
   * - Two reads of one port on the same lines
     - Both may be at memory at once, in any order.
   * - An atomic and a read of its line, one port
     - In the order accepted, as a write and a read.
   * - Requests of one port to different lines of one block, not ordered
     - No order between them.
   * - An ordered request behind others
     - It reaches memory after every earlier request of its port has been
       answered by the memory, and no later request of its port reaches
       memory before its own memory response has been taken.
   * - Requests from two ports to one address
     - No order between the ports. Each atomic is indivisible at the memory.
   * - A TIMEOUT and the tag's late response in the same cycle
     - Whichever the response register takes first is delivered, and the
       other is dropped (a late response is then counted).
   * - A flush with messages in the packer
     - The messages are discarded. The requests among them are answered
       with LINK_RESET. Responses among them are lost, and the peer answers
       its requests with LINK_RESET after its own flush.
   * - A flush with entries at memory
     - The entries become orphans. Their operations finish at memory, their
       responses are taken and dropped, and until then they still block
       conflicting new requests and count as at memory for the fence.
   * - A flush while a request is presented on ``m_mem_req``
     - The request is not withdrawn. It is issued when taken, as an orphan.
       A request at the head that was not yet presented is dropped, and so
       is an ADDRESS_ERROR answer not yet sent. A memory response presented
       in the flush cycle is taken and dropped.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Bad local request
     - BAD_REQUEST at once, nothing sent, ``CNT_BAD_REQUEST``
   * - Replay layer not up, or requests disabled
     - LINK_DOWN at once, nothing sent, ``CNT_LINK_DOWN``
   * - Completion timeout, or a request waiting at ``s_req`` that long
     - TIMEOUT to the local agent, tag quarantined, ``CNT_TIMEOUT``,
       ``IRQ_STATUS.TIMEOUT``
   * - Late response for a quarantined tag
     - dropped, tag freed, ``CNT_LATE_RESPONSE``
   * - Response for a free tag, of the wrong type, or for a tag whose
       LINK_RESET is pending
     - dropped, ``CNT_BAD_RESPONSE``, ``IRQ_STATUS.BAD_RESPONSE``
   * - Request outside the aperture, or completer disabled
     - ADDRESS_ERROR response, no memory access, ``CNT_ADDRESS_ERROR``
   * - Memory error
     - MEMORY_ERROR response, ``CNT_MEMORY_ERROR``
   * - Malformed message
     - dropped, ``CNT_MALFORMED``, ``IRQ_STATUS.MALFORMED``
   * - ``tl_flushed``
     - open flits and receive registers emptied, outstanding tags answered
       with LINK_RESET, quarantined tags freed, completer entries at memory
       orphaned, ``CNT_FLUSH``, ``IRQ_STATUS.FLUSH``

No request is lost, duplicated or answered twice through any of these, and
no local agent waits for ever.

Flush
-----

``tl_flushed`` means that the replay layer discarded every payload in
flight, so every message in the packer or in the peer's receive path may be
lost. In the cycle it pulses, the packer empties both open flits and takes
no message, the receive unit empties both registers, every OUTSTANDING tag
gets a pending LINK_RESET, every QUARANTINED tag becomes FREE, and every
completer entry at memory becomes an orphan. LINK_RESET responses then
leave through the response register, lowest tag first, and each tag becomes
FREE when its LINK_RESET is taken. A flush drops pending TIMEOUTs, so
their tags get LINK_RESET instead, and a TIMEOUT taken into the response
register in the cycle of the pulse stands, its tag becoming FREE without a
LINK_RESET. ``tl_up`` is low in the cycle of the
pulse, so new requests are answered with LINK_DOWN until the replay layer is
up again.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - 31:0 block and release, 0x4D540001
   * - 0x004
     - ``CAP``
     - RO
     - 3:0 log2 ``NUM_TAGS``, 8:4 ``ID_W``, 16:9 ``CPL_DEPTH``
   * - 0x008
     - ``CTRL``
     - RW
     - 0 ``REQ_ENABLE`` (0), 1 ``CPL_ENABLE`` (0)
   * - 0x010
     - ``STATUS``
     - RO
     - 0 ``TL_UP``, 1 ``MEM_READY``, 2 ``REQ_BUSY`` (a tag is not FREE),
       3 ``CPL_BUSY`` (an entry is at memory)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0 ``TIMEOUT``, 1 ``BAD_RESPONSE``, 2 ``MALFORMED``, 3 ``FLUSH``
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 3:0, one bit per ``IRQ_STATUS`` bit (0)
   * - 0x020
     - ``APERTURE_BASE_LO``
     - RW
     - 31:0 block address bits 31:0 (0)
   * - 0x024
     - ``APERTURE_BASE_HI``
     - RW
     - 16:0 block address bits 48:32 (0)
   * - 0x028
     - ``APERTURE_LIMIT_LO``
     - RW
     - 31:0 block address bits 31:0 (0)
   * - 0x02C
     - ``APERTURE_LIMIT_HI``
     - RW
     - 16:0 block address bits 48:32 (0)
   * - 0x030
     - ``TIMEOUT``
     - RW
     - 15:0 ``TICK`` cycles per tick (1,024), 18:16 ``LIMIT`` ticks (7)
   * - 0x034
     - ``PACK_WAIT``
     - RW
     - 3:0 cycles (4)
   * - 0x080
     - ``CNT_BAD_REQUEST``
     - RC
     - Bad local requests
   * - 0x084
     - ``CNT_LINK_DOWN``
     - RC
     - Requests answered with LINK_DOWN
   * - 0x088
     - ``CNT_TIMEOUT``
     - RC
     - TIMEOUT responses
   * - 0x08C
     - ``CNT_LATE_RESPONSE``
     - RC
     - Late responses dropped
   * - 0x090
     - ``CNT_BAD_RESPONSE``
     - RC
     - Responses dropped for a free tag, a wrong type or a pending
       LINK_RESET
   * - 0x094
     - ``CNT_ADDRESS_ERROR``
     - RC
     - Requests answered with ADDRESS_ERROR
   * - 0x098
     - ``CNT_MEMORY_ERROR``
     - RC
     - Memory responses with an error
   * - 0x09C
     - ``CNT_MALFORMED``
     - RC
     - Malformed messages dropped
   * - 0x0A0
     - ``CNT_FLUSH``
     - RC
     - ``tl_flushed`` pulses
   * - 0x0A4
     - ``CNT_REQUEST``
     - RC
     - Request messages handed to the packer
   * - 0x0A8
     - ``CNT_RESPONSE``
     - RC
     - Link responses delivered on ``m_rsp``
   * - 0x0AC
     - ``CNT_COMPLETION``
     - RC
     - Response messages handed to the packer by the completer

The counters are 16 bits and saturate. Access RC means read-only, where any
write clears the register. ``CNT_MALFORMED`` counts two in a cycle where a
message of each VC is dropped. When a write-1-to-clear of an ``IRQ_STATUS``
bit meets a new event for that bit in one cycle, the event wins. When a
write to a counter meets an increment in one cycle, the counter reads the
increment afterwards. ``irq`` is high while some bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. A write to ``TIMEOUT``, ``PACK_WAIT``,
the aperture or ``CTRL`` takes effect in the next cycle. The aperture is
inclusive at both ends, and an empty aperture is programmed with the base
above the limit.

A C header, ``sw/olv_mtl_regs.h``, gives the offsets and fields.

Reset
-----

While ``rst_n`` is low the block accepts nothing: ``s_req_ready``,
``m_rsp_valid``, ``m_mem_req_valid``, ``s_mem_rsp_ready``, ``s_tx_valid``,
``m_rx_ready``, ``s_apb_pready`` and ``irq`` are low. After reset every tag
is FREE, every completer entry is free, the packer and receive registers
are empty, and the registers hold their reset values, so requests are
answered with LINK_DOWN and the completer answers ADDRESS_ERROR until
software sets the enables and the aperture. The completer then waits for
``mem_idle`` as described under Completer. Any port accepts a transfer in
the first cycle after reset.

The memory is not reset with the layer, which ``mem_idle`` covers.

Integration rules
-----------------

* Connect the replay-layer ports by name to an Olivares-RPL of release 1.1
  or later with ``NUM_VC`` 2.
* The local agents take responses on ``m_rsp`` without waiting for a
  request to be accepted, and the memory returns responses without waiting
  for a new request to be accepted.
* Reset the layer together with its Olivares-RPL and Olivares-LPM, and with
  the local agents' record of requests outstanding on this port. The memory
  is not reset.
* The memory performs atomics itself, where every port of the die and every
  local agent meet, so that an atomic is indivisible against all of them.
* ``mem_idle`` must be low from the cycle a request is taken on
  ``m_mem_req`` until its response has been taken.

The layer is joined to its Olivares-RPL by wires alone, and each block is
laid out with its port delays counted from the clock at its own flops. The
cycle of every path between the two blocks is split at the boundary as
below. A time is when the signal must be valid at the boundary after the
clock edge at the launching flop, at the slow corner. The driving block
must meet it, and the reading block has the rest of the 3,125 ps period to
its flops. The ports toward the local agents, the memory and the registers
are budgeted a fifth of the period outside the block. The Olivares-RPL
interface specification gives the same split.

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

A ready toward the PHY passes all three blocks in one cycle. The
Olivares-LPM's ``s_tx_ready`` gives the replay layer's ``s_tx_ready``, which
also follows ``s_tx_vc``, and the layer raises ``s_tx_valid`` only with it,
so these come later than registered outputs. ``m_rx_ready`` goes on to the
read address of the replay layer's receive RAM in the same cycle, so the
layer forms it in a few gates from registered state and its consumers'
readies.

Latency, throughput and bounds
------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - ``s_req`` handshake to ``s_tx_valid`` of its flit, idle link
     - 1 cycle
   * - ``m_rx`` transfer to ``m_rsp_valid`` or ``m_mem_req_valid``, idle
       consumer
     - at most 2 cycles
   * - ``s_mem_rsp`` handshake to ``s_tx_valid`` of its flit, idle link
     - 1 cycle
   * - Messages on each of the four streams (local requests, local
       responses, memory requests, memory responses)
     - one per cycle
   * - Saturated one-way 256-byte writes, or 256-byte reads, with the
       replay layer taking a flit every cycle
     - at least 97 % of the flits on the loaded direction carry data
   * - Both ports reading 256-byte blocks from each other at once, or both
       writing
     - at least 75 % of the flits in each direction carry data
   * - Requests outstanding
     - ``NUM_TAGS`` per port
   * - Requests at memory
     - ``CPL_DEPTH``, one issued per cycle at a memory latency up to
       ``CPL_DEPTH`` cycles
   * - Local responses after ``tl_flushed``, with ``m_rsp_ready`` high
     - every LINK_RESET within 2 × ``NUM_TAGS`` + 4 cycles

Model-checked cases
-------------------

Two Murphi models run under ``make model``, each on one thread within the
five-minute limit. Both passed on the run recorded here, with the state
counts below.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - Result
   * - ``mtl_issue``
     - two entries, one block of two lines, reads and writes, ordered or
       not, inside the aperture or not, one flush, one reset
     - pass, 251,902 states
   * - ``mtl``
     - one request and one tag per port, one completion timeout, one flush
       of both ends, one reset of one port
     - pass, 394,592 states
   * - ``mtl_order``
     - port A sends two requests of any kind, block and order, port B one,
       no faults
     - pass, 691,172 states
   * - ``mtl_m1``
     - each port sends READ, READ and WRITE to the other, three tags, one
       credit per VC, one completer entry
     - pass, 19,041 states

The issue model steps the completer one cycle at a time with its entry
table, the conflict vector loaded with the head, the fence, memory
responses in any order, orphans and the reset rule. It checks that two
conflicting requests are never at memory together, that an ordered
request is alone there, that requests leave in arrival order, that the
entry table agrees with the memory, that ``m_mem_req`` is never withdrawn
and that the pipeline can always drain. The protocol model joins two
ports over both VCs with one credit each, one receive register per VC and
the shared data field. It checks every memory access against the earlier
requests of its port (same-block order for writes and atomics, and
fences), the value each read and atomic returns against the last earlier
write, exactly one response per request, that no message arrives in a
state that does not expect it, and that traffic can always drain.

The models leave out several messages per flit and the send policy, lanes
and masked writes, the aperture in the protocol model, memory errors,
LINK_DOWN, BAD_REQUEST, the timeout at ``s_req``, the false conflicts of
the 12-bit block match, and the replay layer's latency. The protocol model
has one completer entry per port, so reads passing reads and the fence
between requests at memory are checked only in the issue model. Faults and
two-way traffic with more than one request per port are too many states
for one run, so they are checked in separate runs.

Rules the models showed to be needed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rule below is turned off in a copy of its model, and ``make model``
expects that copy to fail.

* The two-credit rule. Without it the ``mtl_m1`` case deadlocks in 5,033
  states: each port has a READ of the other at its completer, a second
  request in the other's receive register and a WRITE holding its data
  field on VC 0 with no credit left, so no READ_DATA can be packed.
* The conflict vector loaded with the head leaves out the entry whose
  memory response is taken in that cycle. Otherwise its bit stays set
  after the entry is free, and the request waits for ever.
* The conflict vector loaded with the head includes the request issuing in
  that cycle. Otherwise the two can be at memory together.
* The ``mem_idle`` rule. Without it a memory response to a request from
  before the reset is taken for the new request in the same entry.

The models also fix these points, which the rest of this specification
states: a request presented on ``m_mem_req`` when ``tl_flushed`` pulses
stays and is issued as an orphan, and any other staged request is dropped;
an ADDRESS_ERROR answer waits for no conflict, fence or free entry, and
takes turns with memory responses. Two points are the models' own choice,
and the completer must follow them: a memory response of an orphan, and
any memory response in the cycle ``tl_flushed`` pulses, is taken without
room in the packer and dropped; nothing is issued in the cycle of a reset.

Each rule has a test that would fail without it. The two-credit rule is
exercised by ``test_mtl_review`` (``m1_single_credits``, one or two credits
granted at random with both ports reading and writing each other) and by
the packer's unit bench (``test_credit_starved_vc``). The two conflict
vector rules and the ``mem_idle`` rule are ``test_mtl_model_cases``
(``entry_freed_in_the_load_cycle``, ``conflict_with_the_issuing_request``,
``stale_response_after_reset``) at the ports of the pair, and the
completer's unit bench (``test_model_retire_in_load_cycle``,
``test_model_head_meets_issue``, ``test_model_stale_response_after_reset``).
The flush with a request presented to memory is ``test_flush_presented`` of
that bench and ``test_mtl_flush`` at the pair, and the turns of an
ADDRESS_ERROR answer with memory responses are ``test_address_errors`` of
the completer's bench.
