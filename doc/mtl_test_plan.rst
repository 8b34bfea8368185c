Olivares-MTL test plan
======================

Olivares-MTL is checked at the top on a pair bench, two layers A and B joined
through a Python model of the replay layer's transaction-layer ports. Each
port has its own local agents and its own memory model, and one reference
model follows every request from ``s_req`` to ``m_rsp``. The model is
written from the interface specification and the top's ports only, so what
it expects never comes from the design. The units' own benches and bound
checkers are not described here. The checkers of the block are compiled
into every pair run, so an assertion that fires fails the run.

Pair bench
----------

The bench top (``dv/tb/olv_mtl_pair_tb.sv``) brings out every port of both
layers with a reset per layer, and passes ``NUM_TAGS``, ``ID_W`` and
``CPL_DEPTH`` through. The Python side is in ``dv/env/mtl_*.py``.

Every cycle is driven in three steps, because two of the layer's inputs
answer its own outputs within the cycle:

#. At the falling edge the bench drives every input except ``s_tx_ready``
   and ``m_rx_*``: requests, ``m_rsp_ready``, the memory ports,
   ``mem_idle``, ``tx_credit``, ``tx_credit_two``, ``tl_up``,
   ``tl_flushed`` and the APB.
#. 250 ps later it reads ``s_tx_vc`` and drives ``s_tx_ready`` for that VC.
#. 250 ps later it reads ``m_rx_ready``, then drives ``m_rx_valid``,
   ``m_rx_vc`` and ``m_rx_data``.

Everything is judged in the read-only phase before the rising edge. The
``m_rx_ready`` read in step 3 must equal the one judged there, which checks
that the readys never depend on ``m_rx_valid``, ``m_rx_vc`` or
``m_rx_data``, and ``s_tx_vc`` must not change after ``s_tx_ready`` was
driven.

Replay-layer model
~~~~~~~~~~~~~~~~~~

Each direction delivers payloads in order per VC after a random latency
(1 cycle at least). A credit per VC is taken with each payload and comes
back to the sender a random delay after the receiving layer takes the
payload. ``tx_credit`` and ``tx_credit_two`` are read from the credit count
at the start of the cycle, so ``tx_credit`` is still high in the cycle the
last credit is used. Tests set the region size per VC, down to one credit,
and can change it while traffic runs. A smaller region takes effect by
keeping back credits as they come back, because a credit once granted is
only ever used by a payload. ``s_tx_ready`` is high for the VC on
``s_tx_vc`` when the side is up, the VC has a credit and a random stall
does not hold it. It never looks at ``s_tx_valid``.

The receive side follows the release 1.1 rule, deciding each cycle from the
readys of the cycle before. A presented payload whose VC's ready was low is
replaced by the head of another VC whose ready was high. After a transfer,
or with nothing presented, the next VC is taken in turn among those with a
head and ready high, or else among all with a head. Random idle cycles can
be inserted. The consumer rule is asserted every cycle: a ready bit that
was high stays high unless its VC transferred, ``tl_flushed`` pulsed in
this cycle or the one before, or the port is in reset.

A flush episode has its cause at one side in cycle *F*. A payload may still
transfer in *F*. From *F* + 1 that side's ``tl_up`` is low and
``tl_flushed`` pulses, and every payload on its way to it is lost. The
other side follows 0 to 6 cycles later. Payloads sent toward a side that is
down are lost, and so are those that a port sends to a reset peer before
its own flush, as they belong to the session before the reset. Both sides come up again with full credits after a few
cycles. A reset of one port takes its replay layer down at once and
flushes the peer a few cycles later. Malformed flits can be mixed into
either direction, each with the number of messages the receive unit must
count.

Local agents and memories
~~~~~~~~~~~~~~~~~~~~~~~~~

The agents of a port present one request at a time and hold it until it is
accepted. They aim at five hot blocks of the peer's memory, one of which
equals another on block address bits 11:0, and at a few hot words for
atomics, so conflicts are frequent. The mix holds reads, whole-line writes,
masked writes, atomics of every operation and both sizes, ordered requests
and bad requests of every kind in the Local requests section. Fields that an
operation ignores carry noise. IDs are unique among a port's requests
outstanding. ``m_rsp_ready`` stalls at random, sometimes for tens of cycles.

Each memory answers after a random latency, in random order, and performs
the operation in the cycle its response is first presented. Atomics are
performed on little-endian values with operands A and B taken from the
target line's lane. An error response performs nothing. ``mem_idle`` is
high only in a cycle with nothing outstanding and ``m_mem_req_ready`` low,
so it meets the integration rule without looking at ``m_mem_req_valid``. A
side agent, standing for the other ports of the die, can add 1 to hot
words at random. The memory itself checks that a request's tag is not at
memory already and that its lines, mask and size agree.

Reference model
~~~~~~~~~~~~~~~

The model follows each request through these steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Checked
   * - Accepted on ``s_req``
     - BAD_REQUEST by the Local requests rules, LINK_DOWN from ``tl_up``
       and ``CTRL.REQ_ENABLE`` as the design sees them, else to be sent
   * - Request message on ``s_tx``
     - Flit format, accepted order, fields, data under the mask, operands,
       WRITE against WRITE_MASKED, tag below ``NUM_TAGS`` and not held by
       another request
   * - Taken by the peer's memory
     - Next in accepted order, skipping only requests outside the aperture
       or lost in a flush, with the exact fields. No request of the same
       port with overlapping lines (not both reads), and no ordered
       request on either side, may still be at that memory
   * - Response message of the completer
     - Type, status from the memory or the aperture, read data and old
       value exactly as the memory returned them, ADDRESS_ERROR only after
       every earlier request went to memory, nothing for an orphan or a
       request older than the completer's flush or reset
   * - Shown on ``m_rsp``
     - One response per request, with the status of its response message,
       TIMEOUT only after (``LIMIT`` − 1) × ``TICK`` cycles, LINK_RESET for
       every request outstanding at a flush, read data and old value
       exactly as sent

The model also follows the tags. A tag is judged free from the cycle its
request's response is shown on ``m_rsp`` or a flush frees it, and a request
must take the lowest tag that has been free for two cycles before it was
accepted. A tag freed by a late response is not judged until it is taken
again, because the late response may wait in the receive register behind
the earlier messages of its flit. A quarantined tag is not reused until
its late response or a flush. A response that the register loads in the
cycle of a flush is shown in the next cycle, and the model accepts its
status there, a TIMEOUT included, with the tag freed by the flush. The
model predicts the counters, the interrupt bits and the ``irq`` level. A
counter that a flush or reset leaves open in the specification (for
example a response message dropped from the packer) is compared only in
runs without one. A request with no response long after every timeout
would have ended it fails the run, and a cycle watchdog fails a run in
which nothing moves for 3,000 cycles while requests are owed.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_mtl_traffic``
     - Random traffic both ways in phases of random rates, latencies,
       credits and stalls: clean with memory errors, ADDRESS_ERROR and
       malformed flits, with one or two credits per VC, with flush episodes,
       with a short timeout against slow memories, and all of these at once
   * - ``test_mtl_review``
     - Rows M1 to M4 of the design review: single credits with both ports
       reading and writing each other, one-way writes at a flit a cycle on
       three credits per VC returned in three cycles, ATOMIC ADD contention on two words
       from the peer and a side agent (old values must form a serial
       order and no addition may be lost), each port reset alone in
       mid-traffic with an APB read and a request in the first cycle after
       reset, and header-only flits of both VCs leaving within 2 cycles
   * - ``test_mtl_perf``
     - Share of data flits with 256-byte streams one way (97 % target) and
       both ways (75 % target), and the latencies of the Latency table on
       an idle pair

   * - ``test_mtl_format``
     - Every kind of malformed flit of the Malformed messages section,
       three of each on each VC of each port, one at a time on an idle
       pair, with ``CNT_MALFORMED`` read after each. A flit of an EMPTY
       slot 0 followed by one to three headers must count one more than it
       has headers

The runs are listed in ``dv/tests.list`` for the builds ``mtl`` and
``mtl_small``. The throughput runs use ``mtl`` only, because the small
build's 16 IDs limit the requests outstanding.

Stack bench
-----------

The stack bench (``dv/tb/olv_mtl_stack_tb.sv``) puts the block on two
complete ports. Each port (``dv/tb/olv_mtl_port_tb.sv``) joins an
Olivares-MTL by name to the Olivares-RPL and Olivares-LPM of the RPL stack
bench, with the RPL's ``tx_credit_two`` feeding the MTL, and brings out the
nets between the MTL and the RPL so that the bench can read them. The two
ports meet through the Olivares-LPM bench's PHY-and-channel model, with its
lock times, lane skew, lane failures and corruption of data words. The
build ``mtl_stack`` is the default LPM build with the shipped RPL and MTL
builds at ``LANE_W`` 320, and the checkers of all three blocks are bound in
every run.

The Python side (``dv/env/mtl_stack_bench.py``) runs the RPL stack bench
below and the pair bench's agents, memories and reference model above. The
real replay layers take the place of the replay-layer model, so the bench
reads ``s_tx_ready``, ``tx_credit``, ``tx_credit_two``, ``m_rx_*``,
``tl_up`` and ``tl_flushed`` where the pair bench drives them. Every
payload that an MTL takes on ``m_rx`` must be the oldest one that its peer
handed over on that VC and that was not yet taken, so nothing is lost,
repeated or reordered on the way. When ``tl_flushed`` pulses at either end,
every payload still on the way in either direction counts as lost, and a
reset of a port loses those on the way to it. The model then expects
LINK_RESET for the requests outstanding at the flush and lets the lost ones
skip the peer's memory. The pair bench's check that ``m_rx_ready`` and
``s_tx_vc`` hold within a cycle does not apply here, because the RPL
answers them in the same cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``link_events_under_traffic``
     - Random reads, writes, masked writes, atomics, bad requests and
       ordered requests both ways, with random response stalls and memory
       latencies, through three width changes, three rounds of corrupted
       data words, an idle gap long enough for L0s, two L1 entries woken
       by a request or by ``CMD.WAKE``, and two lane lock losses that
       retrain the link. No flush may happen and no payload may be lost,
       every request must end OK, BAD_REQUEST, ADDRESS_ERROR or
       MEMORY_ERROR as the model predicts, and the counters of all three
       blocks must match their models.
   * - ``reset_in_traffic``
     - One port, chosen by the seed, is reset for 1 to 200 cycles with
       traffic running both ways. The peer's RPL must flush exactly once
       and its outstanding requests must end LINK_RESET. The reset port
       must wait for ``mem_idle``, come back up and carry traffic again in
       both directions.

Both tests are in ``test_mtl_stack``, which runs with seeds 1 and 2. Each
run took 36 s on the simulator with two runs side by side (``make test
ONLY=mtl_stack``). These runs stay out of ``make coverage`` with the other
Olivares-MTL runs. Malformed flits are not sent here, because the RPL
carries only what an MTL hands it, and no request reaches the default
completion timeout of 7 × 1,024 cycles.

Measured figures
----------------

The throughput runs give the replay-layer model 64 credits per VC, a
latency of one cycle and no stalls, and the memories answer in 1 or 2
cycles. Each figure is taken over 800 cycles after 150 cycles of warm-up,
at the default ``PACK_WAIT`` of 4, by ``make test
ONLY=test_mtl_perf_mtl_s1``.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Measured
   * - One-way 256-byte writes, data flits from the writer
     - 97 %
     - 100.0 %
   * - One-way 256-byte reads, data flits from the memory's port
     - 97 %
     - 100.0 %
   * - Both ports reading, data flits in each direction
     - 75 %
     - 75.0 %
   * - Both ports writing, data flits in each direction
     - 75 %
     - 79.9 %
   * - Messages a cycle on ``s_req``, ``m_rsp``, ``m_mem_req`` and
       ``s_mem_rsp``, one way
     - 1
     - 1.000 on each
   * - One-way writes on three credits per VC returned in three cycles
       (``make test ONLY=test_mtl_review``)
     - 97 %, a flit a cycle
     - 100.0 %, 1.00
   * - ``s_req`` handshake to ``s_tx_valid``
     - 1 cycle
     - 1 cycle
   * - ``m_rx`` transfer to ``m_mem_req_valid``
     - at most 2 cycles
     - 2 cycles
   * - ``s_mem_rsp`` handshake to ``s_tx_valid``
     - 1 cycle
     - 1 cycle
   * - ``m_rx`` transfer to ``m_rsp_valid``
     - at most 2 cycles
     - 2 cycles

With both ports reading, each direction settles at three data flits and
one flit of three READs. The READ flit yields to the data flits for
``PACK_WAIT`` cycles and then goes with what it holds, so the share sits on
the target. The M4 run (``make test ONLY=test_mtl_review``) shows no READ
or WRITE_DONE of an idle pair waiting more than one cycle beyond the flit
of the other VC that went first.
