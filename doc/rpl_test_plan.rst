Olivares-RPL test plan
======================

Olivares-RPL is checked on two levels. The pair bench joins two layers, A and
B, through a Python model of the flit channel and of the LPM's link-layer
side, and runs the directed and random top-level tests. Unit benches check
the hardest units alone, each against a cycle model of its own. Bound
SystemVerilog checkers run in every simulation: one on the top's ports, one
per unit and one on the RAM wrappers. The Murphi model checks the protocol
rules (``make model``). Everything named here runs in ``make test`` unless
said otherwise.

Pair bench
----------

The bench top (``dv/tb/olv_rpl_pair_tb.sv``) brings out every port of both
layers, with one reset per layer. The Python side (``dv/env/rpl_*.py``)
holds:

- a flit codec with its own CRC-32C, which checks the format, the CRC and
  the slot range of every flit sent, and the region sizes of every INIT,
- the channel, one per direction, with a latency *L* (16 cycles unless a
  test sets another), random backpressure on ``m_flit_ready``, the LPM's
  receive overflow rule, and faults: a flit corrupted, dropped with an
  ``ll_rx_drop`` pulse or lost silently, link-down episodes that lose every
  flit in flight with ``ll_quiesce_req`` low, and quiesce episodes run as
  the LPM runs L1 entry (request, both acknowledgements, commit, link
  down, wake),
- a sender per port that presents payloads carrying their VC and a per-VC
  index, and a receiver per port that keeps the consumer rule. A VC's ready
  depends only on the cycle, the seed and that VC's own transfers, and once
  high it stays high until a payload of the VC transfers, a flush is
  reported on ``tl_flushed`` or the port is reset. The random patterns keep
  a ready low after each transfer for 0 to 4 or 0 to 60 cycles, the limit
  drawn each time, raise it with a fixed chance in each cycle, or raise it
  once in every 2 or 3 cycles. A VC that a test stalls while its ready is
  high takes one more payload first, and the tests allow for it,
- a scoreboard per VC and direction. Every payload is delivered once and
  in order. A payload may be missing only if a reported flush at either end
  has its cause at or after the cycle the payload was taken, and the missing
  ones must then be the oldest undelivered of their VC,
- a model of each layer's state, ``tl_up``, ``tl_flushed``, interrupt
  status and the counters, which judges every register read. Counters and
  interrupt bits may lag their event by up to 2 cycles.

The receive latency, transmit latency, throughput, recovery times and INIT
time are measured in the tests and printed as ``MEASURE`` lines.

.. list-table:: Top-level test modules
   :header-rows: 1

   * - Module
     - What it checks
   * - ``test_rpl_traffic``
     - Random two-way traffic on every VC with random readys and LPM
       backpressure, then with corrupt, dropped and lost flits, fault
       link-downs and quiesce episodes. Lost last flits, a stalled consumer
       beside a moving one, payloads waiting for credit, and a payload
       around the L1 commit point. Runs on all four builds.
   * - ``test_rpl_perf``
     - Throughput, both latencies, single corrupt and dropped flits at five
       positions, and the lost tail, each against its bound. Runs on the
       shipped build and the one-VC and four-VC builds, whose depths meet
       the throughput bound's condition at *L* = 16.
   * - ``test_rpl_init``
     - Both start orders, INIT intervals below the latency, lost INITs, a
       reset of each port under traffic with the link lost, disable and
       enable, the retry limit, and an APB access in the first cycle after
       each reset. Runs on all four builds.
   * - ``test_rpl_switch``, ``test_rpl_review_pairs``
     - Receive VC switching with readys rising once in every 1, 2 or 3
       cycles at every phase, and beside a stalled VC. Every VC must keep
       moving, and its wait stays within the switching bound (see Receive
       wait). Runs on the shipped build and the three- and four-VC builds.
   * - ``test_rpl_wait``
     - Each VC's wait against the switching bound, with every VC loaded.
       Readys held low for random stretches of up to 60, 20 and 4 cycles,
       with the stretch limit drawn per VC, readys rising with a random
       chance per cycle, and every ready rising in the same cycles at
       periods of 1 to ``NUM_VC`` + 2, one phase with VC 0 stalled. A run
       must measure at least 50 transfers per VC and, with more than one
       VC, cycles in which a switch is due. Runs on the one-, two-, three-
       and four-VC builds.
   * - ``test_rpl_review``
     - One or more cases for each finding R1 to R6 of the design review,
       R11 and R17. R11: after a lost flit is repaired, or an ACK flit is
       spoiled on an idle link, neither end sends a flit once its owed ACK
       flits have gone (2 × ``NUM_VC`` × (``ACK_DELAY`` + 2) cycles), and
       ``CNT_NAK_TIMEOUT`` stays still. R2: VC 1 stalled and VC 0's ready
       rising only in odd cycles. R17: VC 1 stalled, VC 0's ready rising
       once in every 8 cycles at each of the 8 phases and the readys of
       the VCs from 2 up rising every other cycle, at full and at sparse
       load. In R2 and R17 VC 0's wait stays within the switching bound,
       and a stalled VC takes no payload beyond the one its held ready
       allows.
   * - ``test_rpl_replay``
     - A corrupt flit in a replay run, a replay of a replay, a NAK during
       a run, a NAK meeting the replay timer, sequence and window wrap,
       credit exhaustion per VC, a lost ACK flit and a lost credit return.
       The link falling in the middle of a run, after which every
       unacknowledged flit is replayed from the oldest. A
       ``REPLAY_TIMEOUT`` of 10 under saturated traffic, where
       acknowledgements keep passing runs and no flit is replayed that an
       acknowledgement taken two cycles before its send had covered.
       Made-up NAKs over the oldest flit, past the next number, stale and
       of unused numbers, of which only the part within the
       unacknowledged flits is replayed. A NAK of the next number arriving
       from three cycles before to three cycles after the payload that
       takes it: replayed when the payload came first, ignored when it came
       later, and counted consistently when both meet in one cycle.
   * - ``test_rpl_counters``
     - Every counter and interrupt bit provoked and checked, protocol errors
       of every kind, the credit split error, and a reset of one port in
       mid-traffic with an access in the first cycle after it, so also
       ``CAP`` and the ``CREDIT`` registers of each build. Runs on all four
       builds.
   * - ``test_rpl_corner``
     - A DATA flit for an occupied slot, and a split fixed with ``ENABLE``
       held. Runs on all four builds.
   * - ``test_rpl_limits``
     - Register limits on all four builds. ``CNT_CRC``, ``CNT_DROP`` and
       ``CNT_PROTO`` driven past 0xFFFF, then cleared. Each VC's
       ``CREDIT`` taking the sum one past ``RX_DEPTH``, with every
       ``ENABLE`` write setting bit 6 again. Uneven regions with a VC of
       size 0, where the peer takes exactly each region, and ``CREDIT``
       written while running, which counts only from the next enable. A
       payload for a VC without a region waits. ``RETRY_LIMIT`` of 0 and
       15, and DATA flits at the edges of the receive window.
   * - ``test_rpl_flush``
     - A disable while the LPM holds off a flit, which stays presented and
       unchanged, and a disable with payloads held for a stalled consumer,
       which are all lost and reported. A disable in INIT with an INIT
       held, which reports nothing. ``ll_quiesce_req`` with both ends
       DISABLED, then with one in INIT. Disables and one-sided resets
       under saturated traffic with faults, counted in ``CNT_FLUSH``. A
       port reset that comes back with ``INIT_INTERVAL`` 1, whose INITs
       without ``SEEN`` reach the peer in consecutive cycles and flush it
       once.
       ``s_tx_ready``, ``tx_credit`` and ``m_rx_valid`` are low whenever
       ``tl_up`` is.
   * - ``test_rpl_rules``
     - Port rules on all four builds. ``s_tx_ready`` with ``s_tx_valid`` low
       follows ``s_tx_vc`` and the VC's credit. INITs exactly
       ``INIT_INTERVAL`` apart at 1, 2, 7, 64 and 200, a shorter value
       taking effect at once, and an INIT presented with the link down. A
       ``REFRESH`` at an idle layer returns every VC's delivered count
       within 2 × ``NUM_VC`` headers, then the layer falls silent. Every
       word of the 12-bit address space, with ``pslverr`` exactly off the
       map, writes to read-only registers ignored and address bits 1:0
       ignored. A cause for going RUNNING kept behind an INIT held on
       ``m_flit``, acted on once the INIT is taken or dropped when the link
       falls first. Both ACK flits of a single DATA flit (the idle
       sender's and the receiver's) move by exactly the change of
       ``ACK_DELAY`` from 1 to 255, and 0 sends no later than 1. A
       ``REPLAY_TIMEOUT`` of 0 replays exactly as 1 does. A ``REFRESH``
       carried by a DATA flit outside the window or by a type-0 flit is
       dropped with it, and one carried by an ACK flit with a bad ``ACK``
       value or by a duplicate is answered. ``STATUS`` bit 2 in INIT and
       bit 4 while a run waits for the LPM. Flits at a DISABLED layer, and
       ACK and DATA flits in INIT before any peer INIT, dropped without a
       count and without writing the receive buffer. With ``ll_link_up``
       low, the replay, NAK and refresh timers stop for 1,000 cycles while
       each has a cause, and an owed ACK flit is still presented on time.
       Under random traffic, every DATA and ACK header carries a credit
       return for a real VC, whose count is that VC's delivered count when
       the header was loaded, and every VC goes out in every
       2 × ``NUM_VC`` headers. An idle sender sends one ACK flit after a
       burst, and the next only after another DATA flit.
   * - ``test_rpl_quiesce``
     - Bursts both ways under random ``ll_quiesce_req`` windows and L1
       episodes, with and without faults, on all four builds. A monitor
       per port fails on ``ll_quiesce_ack`` after a cycle in which the
       port had own flits unacknowledged, credits of the peer out, a
       payload in its receive buffer or a freed count not yet sent, as
       far as these show at the ports.
   * - ``test_rpl_credit_two``
     - ``tx_credit`` and ``tx_credit_two`` of both ports in every cycle
       from the first cycle of INIT on, against a credit model of each
       port built from the pins: payloads taken per VC, the peer's credit
       returns that the layer accepts, and the region sizes of the peer's
       last INIT. A payload taken in cycle *t* counts from *t* + 1 and a
       return whose flit the LPM presented in *t* from *t* + 2. The peer
       regions are small (3 slots at one VC, 2 and 5 at two, 0, 1, 2 and
       5 at four), so credits run out behind the channel's round trip.
       One case runs random traffic behind stalling consumers and must
       reach two credits, the last credit, payloads taken on each, and,
       with more than one VC, a VC out of credit. The other runs a
       disable with its flush at both ends, INIT and a reset of one port
       under traffic, and a two-credit level must fall with a flush. Runs
       on the shipped, four-VC and small builds.

Receive wait
~~~~~~~~~~~~

A VC with a payload waiting and its ready high must transfer within
max(``NUM_VC`` − 1, 1) cycles (interface specification, section Handshake
rules). The tests judge this from the ports. A payload is waiting from the
cycle after its DATA flit was first taken at ``s_flit``, where the layer
writes it, or from the cycle after the previous transfer of its VC,
whichever is later. The wait runs from the first cycle in which the payload
is waiting and its VC's ready is high to the cycle in which it transfers.
For example, at ``NUM_VC`` 2, a DATA flit of VC 0 taken at ``s_flit`` in
cycle 100, behind payloads of VC 0 that have all transferred, is waiting
from cycle 101. If VC 0's ready rises in cycle 104, the payload must
transfer by cycle 105. In ``make test`` the longest waits of
``test_rpl_wait`` are 1, 1, 2 and 3 cycles at ``NUM_VC`` 1 to 4, so every
build reaches its bound and none exceeds it.

The same watch checks the switch. When the presented VC's ready is low and
another VC has a payload waiting and its ready high, the next cycle must
present a VC whose ready was high. On the receive buffer of release 1.0,
with its 8-cycle hold, this check fails in ``test_rpl_wait``,
``test_rpl_switch`` and both review cases.

Unit benches
------------

.. list-table::
   :header-rows: 1

   * - Folder
     - Unit
     - What it checks
   * - ``rpl_crc``
     - ``olv_rpl_crc``
     - Known vectors, every single set bit and random inputs against a
       Python CRC-32C.
   * - ``rpl_regs``
     - ``olv_rpl_regs``
     - Reset values at the C header's offsets, every field, W1C and
       counter clears against events in the same cycle, saturation, irq,
       reset in a sequence of accesses.
   * - ``rpl_txr``
     - ``olv_rpl_tx`` and ``olv_rpl_replay``
     - Every flit on ``m_flit`` predicted with its CRC, under NAKs during
       runs, the replay timer, link-up replays, acknowledgements during a
       run, the retry limit and resets in mid-traffic.
   * - ``rpl_rx``
     - ``olv_rpl_rx``
     - Random hand-built flits of every type, some corrupt in one bit of
       the header, payload or CRC, with random look-up answers, drop
       pulses and a reset in mid-traffic, and the specification's all-zero
       vector.
   * - ``rpl_seq``
     - ``olv_rpl_seq``
     - Random arrival orders with losses, duplicates, bad flits, ACK flits,
       gaps of up to 254 and sequence wrap, every output every cycle against
       a model.
   * - ``rpl_rxbuf``
     - ``olv_rpl_rxbuf``
     - Out-of-order writes, in-order delivery per VC, latency and
       throughput, every mix of ready patterns, flush in mid-traffic.
   * - ``rpl_link``
     - ``olv_rpl_link``
     - The INIT exchange in both orders and with the link down, the held
       RUNNING cause, credits per VC, the ACK schedule, credit turns,
       quiesce in every idle condition, and a random test against a model.

Checkers
--------

``olv_rpl_checker.sv`` holds the port rules: valid and data stable until
ready on ``s_tx``, ``m_flit`` and ``s_flit``, the receive switching rule,
``s_flit_ready`` from the second cycle after reset, the pulses of
``ll_retrain_req`` and ``tl_flushed``, no credit or ready outside ``tl_up``,
and the outputs held low in reset. A payload that does not transfer must
stay, or give way to a VC whose ready was high in the cycle before. The
consumer rule binds the testbench (``rx_ready_kept``). A ready that is high
must stay high until a payload of its VC transfers, and it may fall from the
cycle of ``tl_flushed`` on and in reset. The unit checkers hold the
window, credit and ordering invariants of their units, among them: a corrupt
flit never writes, the acknowledgement moves forward by at most 8 and only
over received numbers, the pending NAK range stays inside the window, the
unacknowledged count never exceeds ``REPLAY_DEPTH``, a credit is never
negative or above the peer's region size, ``tx_credit_two`` follows the
same counts and implies ``tx_credit``, every VC's count is returned in
every 2 × ``NUM_VC`` headers, and the one-port RAM is never read and written
in one cycle.

Coverage
--------

``make coverage`` runs every pair-bench, stack-bench and unit-bench line on
Verilator and counts lines and branches of ``rtl/olv_rpl*.v`` against 90 %,
every ``cover property`` of the Olivares-RPL checkers and every
``bench.cover`` name of the Olivares-RPL benches. Every line, branch and
point is reached except two, which nothing can reach and which are
excluded with their reasons in ``dv/coverage_exclusions.txt``: the CRC's
constant functions, which run only at elaboration, and the one-port RAM's
``read_after_write`` cover point, since the replay buffer never reads the
flit that it wrote in the cycle before.

RAM macros and netlists
-----------------------

The RAM wrappers' macro mappings run on our own models of the four ASAP7
macros (``dv/models``) in the builds ``rpl_macro``, ``rpl_small_macro``,
``rpl_rx256_macro`` and ``stack_macro``: ``test_rpl_traffic`` and
``test_rpl_replay`` on the shipped build, the small build and the build
with ``RX_DEPTH`` 256, the only size at which the receive mapping uses two
banks of macros, and ``test_stack_traffic``, each with seed 1. The
models take the pins and clocks of the Liberty views and give read data
after the clock edge of the read. Where the Liberty gives no value, after a
write to the one-port macro and after an edge without a read enable, they
give X, so only the mappings' re-read of the last address keeps
``rd_data``. The register-file model writes under its bit mask.

At ``RX_DEPTH`` 256 each VC's region holds 128 payloads. The replay case
``lost_credit_refresh`` therefore loses every credit return until the
region has been used and the receiver's last ACK flit has gone, for the
region size plus 2\ *L* + 40 cycles and at least 150. The refresh must then
bring the credit back.

The synthesized netlist of the shipped build runs with the cell models and the
same macro models, starting from unknown flops and RAM words. ``make
pnr-rpl-gate`` runs ``test_rpl_perf`` ``corrupt_recovery`` (seed 1) with both
layers netlists. ``make pnr-rpl-xstart`` releases the synthesized and the
routed netlist from reset with their inputs at rest and checks that every
control output (valids, readies, credits, ``m_rx_vc``, ``tl_up``,
``tl_flushed``, the quiesce acknowledgement, the retraining request, the APB
ready and error, and the interrupt) is known from the last edge in reset
through 64 cycles after it.

Formal
------

``make formal`` runs the proofs of four units next to those of the
Olivares-LPM (``dv/formal/rpl_*``), with the same runner and the same rule:
a proof that fails, is undecided or runs out of time fails the target. Each
harness wraps one unit alone at ``NUM_VC`` 2, except the receive buffer's,
which runs at ``NUM_VC`` 1, 2, 3 and 4. The units that hold payloads
see an 8-bit payload, which ``dv/formal/rpl_narrow.vh`` sets for the proofs
only, since the data path is a RAM that the proofs follow through one tracked
entry. The environment is written as assumptions in the harness, each with
its reason, and the solver picks every other input in every cycle. The
receive readys are free too, so a consumer may even look at ``m_rx_valid``,
which the interface specification forbids. A proof that holds for such a
consumer holds for a legal one. Only the receive bound needs the consumer
rule, and its harness assumes it from the second cycle of the tracked
slot's wait to its transfer, for every VC. Before that the readys stay
free, so the bound holds whatever the consumers did earlier.

A tracked entry works as follows. The solver picks one slot of one VC (or
one sequence number) at the start and keeps it. The harness remembers what
was last written there, and whenever the unit presents that slot it must
present exactly that. Since the choice is free, the check holds for every
slot.

Every proved property is also a concurrent assertion in the unit's checker,
so it is checked in every simulation as well:
``olv_rpl_rxbuf_checker`` (``a_present_written``, ``a_slot_busy``,
``a_present_hold``, ``a_switch_at_once``, ``a_ready_first``, ``a_bound``),
``olv_rpl_replay_checker``
(``a_count``, ``a_count_max``, ``a_run_inside``, ``a_ram_one_port``,
``a_rp_entry``), ``olv_rpl_seq_checker`` (``a_ack_step``, ``a_ack_received``,
``a_ack_written``, ``a_unseen_in_reach``, ``a_bits_inside``,
``a_nak_inside``) and
``olv_rpl_link_checker`` (``a_in_flight``, ``a_slot_free``,
``a_return_in_flight``, ``a_credit_two_model``, ``a_credit_two_within``,
``a_credit_two_next``). The k-induction proofs also state lemmas on the
unit's own registers, which the induction needs and which are proved with
the rest, and these are not repeated in the checkers.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit, sizes
     - Properties
     - Engine, depth
     - Left out
   * - ``rpl_rxbuf`` (order), ``NUM_VC`` 1 to 4
     - ``olv_rpl_rxbuf``, ``RX_DEPTH`` 32
     - Each VC presents its slots in slot order from slot 0, each written
       slot exactly once and with the payload last written there, and
       never a slot that was not written. ``slot_busy`` is exact. An
       untaken payload stays unchanged, or is replaced by another VC's head
       when the replaced VC was not ready and the new one was. When the
       presented VC is not ready and another VC's head is waiting with its
       ready high, a switch happens at once. After a transfer or with
       nothing presented, a VC with its ready high is presented next when
       one has a head waiting.
     - k-induction, unbounded (induction over 4 steps)
     - The region sizes are fixed for a run (any split of at most
       ``RX_DEPTH``, empty regions included), because they change only on
       leaving DISABLED. No write comes in the first cycle out of reset,
       when the region bases are loading. Writes go only to free slots in
       range, as the receive check guarantees. Reset and flush are free.
   * - ``rpl_rxbuf`` (bound), ``NUM_VC`` 1 to 4
     - ``olv_rpl_rxbuf``, ``RX_DEPTH`` 32
     - A head waiting with its ready high in cycle *t* transfers by cycle
       *t* + max(``NUM_VC`` − 1, 1), the receive bound of the interface
       specification.
     - k-induction, unbounded (induction over 4 steps)
     - As above, and the consumer rule during the wait. The checker's
       ``a_bound`` likewise ignores a wait in which some consumer breaks
       the rule after its first cycle.
   * - ``rpl_replay``
     - ``olv_rpl_replay``, ``REPLAY_DEPTH`` 8
     - The unacknowledged count equals ``next_seq`` minus the oldest
       number and never exceeds ``REPLAY_DEPTH``. During a run, the run
       pointer comes before the run end, which is at or before
       ``next_seq``, all as offsets from the oldest flit. The RAM is never
       read and written in one cycle. A presented replay flit carries the
       payload, VC and slot last written for its sequence number.
     - k-induction, unbounded (induction over 4 steps)
     - The transmit unit, which is assumed to load a new DATA flit only with
       the window open and no replay pending, and to take the replay flit
       only when presented. The peer's ACK and NAK fields, the timers and
       the link are free. The retry count and the retraining request are
       left to the checker.
   * - ``rpl_link``
     - ``olv_rpl_link``, peer regions of up to 8 slots
     - Per VC, the slots in flight never exceed the peer's region size, the
       slot given to a new DATA flit is inside the region and not in
       flight, and an accepted credit return frees only slots in flight,
       counted from the peer's head in slot order. ``tx_credit`` is high
       exactly while the layer is RUNNING with at least one slot of the
       region free, and ``tx_credit_two`` with at least two. When
       ``tx_credit_two`` is high and no flush comes, ``tx_credit`` is high
       in the next cycle, whatever was loaded.
     - k-induction, unbounded (induction over 4 steps)
     - The peer's sizes above 256, which the unit takes as 256. The
       receive check is assumed to hand over an INIT only outside DISABLED
       and header fields only with ``rx_enable``, and the transmit unit to
       load DATA only for a VC with credit. Returns, timers and the quiesce
       request are free. The INIT exchange, the ACK schedule, the credit
       return turns and the quiesce acknowledgement are left to the checker.
   * - ``rpl_seq``
     - ``olv_rpl_seq``, full window of 256 numbers
     - The acknowledgement moves by at most 8 and only over numbers whose
       bit was set, and never over a number that was not written since it
       last passed it. The next unseen number stays within 256 of the
       acknowledgement, no bit is set outside [*a*, *n*), and the pending
       NAK range stays inside [*a*, *n*].
     - bounded, 10 cycles from reset (abc ``bmc3``)
     - The receive check is assumed to write only a new number and to raise
       at most one of its strobes at a time, and the transmit unit to send a
       NAK only while one is pending. The unit fixes its window at 256, so
       it can't be reduced. The proof is bounded, see below.

Every proof has a cover task beside it (a switch, a wrap of a region, a
one-slot region, a long wait, a replayed flit taken with the window full, a
NAK merged into a run, the replay timer, a return of two slots from a moved
head, a credit error, the last credit of a VC used and so on). With three
proofs at a time (``make formal JOBS=3``) the whole target, both blocks'
proofs, took 196 seconds on a machine with other work running (load
average 3 to 6 on 8 cores). The longest jobs were the bounded ``rpl_seq``
proof (111 s) and the receive bound proof at ``NUM_VC`` 4 (105 s). The
other receive buffer jobs took from 1 to 36 seconds each.

The receive bound proof states, as lemmas, the two facts that the bound
rests on (section olv_rpl_rxbuf of the Olivares-RPL design description).
With nothing presented, at most one VC has a head that can be read. In a
wait past its first cycle, a payload is presented, the presented VC was read
with its ready high and did not transfer in the cycle before, and its
distance ahead of the waiting VC in the round robin plus the cycles waited
is at most the bound. The bound is exact. The cover task of each
``NUM_VC`` reaches a transfer after exactly that wait, which the unit
bench's ``test_bound_reached`` also measures for every VC. As a check of
the harness, a copy with the bound one cycle shorter fails at ``NUM_VC`` 2,
3 and 4, and a copy of the unit whose round robin starts at the VC read last
instead of the one after fails the bound at ``NUM_VC`` 3 and 4 by
bounded model checking. A copy that reads VCs whose ready is low before a
ready one fails the order proof at ``NUM_VC`` 3 (at ``NUM_VC`` 2 it is
equivalent, since the round robin then always comes to the other VC
first). These copies are deliberate test bugs and are not in the project.

The sequence tracker's proof is only bounded. Its properties hold for
every bit of the window only together, and no unbounded engine decided
them. k-induction with yices, bitwuzla and boolector at depths 1 to 3 and
PDR ran for 3 to 12 minutes each without a result. With the
acknowledgement's low 8 bits fixed in the step's first cycle, one k-induction
step took about 90 seconds, so the 256 cases of a split would not fit in
``make formal``. Ten cycles from reset reach every number of the first
window, but not a wrap of the sequence numbers, which the unit bench covers.

Not covered yet
---------------

The receive check, the transmit unit, the register file and the top are not
proved formally, and the sequence tracker's proof is bounded (see Formal).
The build with ``RX_DEPTH`` 256 runs only on the macro mappings, with the
shipped replay depth of 128.
