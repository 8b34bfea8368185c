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
  index, and a receiver per port with per-VC ready patterns that never
  depend on ``m_rx_valid`` or ``m_rx_vc``,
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
       positions, and the lost tail, each against its bound.
   * - ``test_rpl_init``
     - Both start orders, INIT intervals below the latency, lost INITs, a
       reset of each port under traffic with the link lost, disable and
       enable, the retry limit, and an APB access in the first cycle after
       each reset.
   * - ``test_rpl_switch``, ``test_rpl_review_pairs``
     - Receive VC switching with consumers ready once every 1, 2 or 3
       cycles at every phase, and beside a stalled VC, against the bound of
       10 × ``NUM_VC`` cycles.
   * - ``test_rpl_review``
     - One or more cases for each finding R1 to R6 of the design review.
   * - ``test_rpl_replay``
     - A corrupt flit in a replay run, a replay of a replay, a NAK during
       a run, a NAK meeting the replay timer, sequence and window wrap,
       credit exhaustion per VC, a lost ACK flit and a lost credit return.
   * - ``test_rpl_counters``
     - Every counter and interrupt bit provoked and checked, protocol errors
       of every kind, the credit split error, and a reset of one port in
       mid-traffic with an access in the first cycle after it.
   * - ``test_rpl_corner``
     - A DATA flit for an occupied slot, and a split fixed with ``ENABLE``
       held.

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
ready on ``s_tx``, ``m_flit`` and ``s_flit``, the receive switching rule
with its hold, ``s_flit_ready`` from the second cycle after reset, the
pulses of ``ll_retrain_req`` and ``tl_flushed``, no credit or ready outside
``tl_up``, and the outputs held low in reset. The unit checkers hold the
window, credit and ordering invariants of their units, among them: a corrupt
flit never writes, the acknowledgement moves forward by at most 8 and only
over received numbers, the pending NAK range stays inside the window, the
unacknowledged count never exceeds ``REPLAY_DEPTH``, a credit is never
negative or above the peer's region size, every VC's count is returned in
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

Not covered yet
---------------

No property is proved formally. The RAM macro mappings, the synthesized netlist and the
layout are not simulated or checked.
