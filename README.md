# Olivares-LPM, Olivares-RPL and Olivares-MTL

This repository holds three blocks of one port of a load-store scale-up link
between accelerators. Olivares-LPM, the link power management controller,
is at release 1.0. Olivares-RPL, the flit CRC, selective-replay and credit
layer that sits on top of it, is at release 1.1. Olivares-MTL, the
memory-semantic transaction layer on top of Olivares-RPL, is in development
and not released. All three are written in Verilog-2005 and run on one
320 MHz clock. The tools behind the simulator and synthesis are described in
`tools/README.rst`.

## Olivares-LPM

Release 1.0. The `ID` register reads 0x4F4C0100.

Olivares-LPM is the link power management controller of one x8 port of a
load-store scale-up link between accelerators. It sits between the link layer
and the PHY, carries one 2,560-bit flit per cycle at x8, and decides the lane
width (x8, x4, x2 per direction), L0s and L1 entry and exit, and retraining
of its port. Two ports, one at each end of a link, talk to each other only
through control blocks sent on the lanes. It is written in Verilog-2005 and
runs on one 320 MHz clock.

```
               link layer                                 APB3
   s_tx (flit)  m_rx (flit)  quiesce, retrain, drop         |
        |            ^              ^  |                     v
        v            |              |  v              +-------------+
  +-----------+  +-----------+  +----------+  +-----+ | olv_lpm_regs| -> irq
  | olv_lpm_tx|  | olv_lpm_rx|  |  power   |  |activ| |  counters   |
  | steering, |  | deskew,   |  |  L0s, L1 |  | ity |  +-------------+
  | injector  |  | detector, |  +----------+  +-----+     config, status
  +-----------+  | assembly  |  +----------+  +------------+
        |        +-----------+  |  width   |  |  retrain   |
        |              ^        +----------+  +------------+
        v              |
   8 lanes x LANE_W bits, block type, electrical idle, power states
                          PHY
```

### Features

Everything below is exercised by `make test`, on two ports joined through a
Python model of the PHY and the channel (see `doc/test_plan.rst`).

- x8, x4 and x2 per direction, steered straight from the held transmit flit
  (one, two or four cycles per flit) and assembled into one flit register on
  the receive side, with a 2-entry deskew buffer per lane.
- Training after enable with lock, deskew and configuration, falling back
  from x8 to x4, x2 and link-down, with each direction settling at its own
  width. Entry on loss of lock, framing errors, link-layer or software
  requests, the peer's TRAIN, an L1 wake and a failed L0s exit.
- Width changes under traffic (request, acknowledge, refusal, marker) with
  tags, retries, the marker deadline and abort on retraining. Both ends
  switch at the same flit.
- L0s entry per transmitter on its idle timer and exit with a programmed
  count of FTS blocks. L1 entry with the two-sided quiesce handshake,
  tie-break of crossed requests, withdrawal before the commit point, and
  wake from either end.
- Control blocks replicated on every active lane, protected by a CRC-8 and
  accepted on a strict majority, so a block corrupted on exactly half the
  lanes is never taken.
- No flit is lost, duplicated or reordered across width changes, L0s, L1 and
  requested retrainings. Flits lost to a fault are dropped whole, and those
  of which a chunk was received are reported on `ll_rx_drop` and in
  `CNT_DROP`. The fault training itself tells the link layer that flits in
  flight may have been lost (interface specification, section Errors).
- APB3 registers with interrupt status, error counters and residency
  counters, and a C header, `sw/olv_lpm_regs.h`.
- Build options for L0s, x2 and the residency counters. The four shipped
  builds are linted and tested, and a mixed pair (one port without x2) is
  tested too.

The link protocol (width change, L1 and the configuration exit of
training) is model-checked in Murphi with crossed and dropped messages
(`make model`, outside CI). Receive flit assembly, transmit steering, the
width engine, the PHY power requests, the progress bounds and the L1
answer rules are proved with SymbiYosys at small sizes (`make formal`), and
each proved property also runs as a concurrent assertion in every
simulation.

### Integration notes

- Both ports of a link must run from one frequency reference. The lanes
  carry a word in every cycle with no skip blocks, so a lasting frequency
  offset between the two ends would move the lane latency out of the PHY's
  window. The block can't detect this (interface specification, section
  Clock, reset and parameters).
- The whole block runs on the link-layer clock with one synchronous
  active-low reset, and the APB slave shares that clock. Every PHY signal is
  synchronous to it, and the PHY owns its own clock crossing.
- After reset the link stays in DISABLED until software sets `ENABLE`, so
  timer values can be programmed first.
- The link layer must keep `m_rx_ready` high while the link is up. The
  receive direction can't be stalled, and a flit arriving during a hold is
  dropped whole and reported. The held flit stays presented in every link
  state, across an `ENABLE` clear too, until it is taken.
- Flits of which no chunk was received can't be counted. The link layer
  must take every fall of `ll_link_up` with `ll_quiesce_req` low as a
  possible loss of flits in flight and rely on its replay (interface
  specification, section Errors).
- The layout constraints count port delays from the clock at the block's
  own flops, so the top level must balance the clocks of the link layer
  and the PHY with the block's clock tree (see Layout).

### Results

Every target of the requirements and the interface specification, measured
on the default build (full lane width, 320 bits, where it matters) by the
make target named beside it.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Default build, ASAP7 | under 30,000 cells | 27,196 cells, 8,994 flops | `make synth` |
| Control units (regs, activity, power, width, retrain) | under 6,000 cells and 900 flops | 4,211 cells, 748 flops | `make synth` |
| Setup slack after synthesis, slow corner, 3,125 ps | 0 ps or more | +603.3 ps | `make synth` |
| Downshift, `s_tx_ready` low beyond the flit in progress | 8 cycles | 2 cycles | `make test` |
| Upshift, WACK at the receive lanes to the first new-width word | 16 cycles | 8 cycles | `make test` |
| L0s exit, flit presented to its first word on the lanes | P0s exit latency + FTS count + 8 (36 and 37 cycles in the two runs) | 30 and 31 cycles | `make test` |
| Self-checking tests, four shipped builds and a mixed pair | all pass | 1,164 passed, 0 failed (101 runs), and 2 cases failing in the 2 runs marked known, 1 in each of the known runs of `test_soak` (see Known issues) | `make test` |
| Line coverage of `rtl/olv_lpm*.v` | 90 % | 98.9 % (730 of 738), lowest file `olv_lpm_width.v` at 94.5 % | `make coverage` |
| Branch coverage of `rtl/olv_lpm*.v` | 90 % | 98.6 % (420 of 426), lowest file `olv_lpm_power_l1.v` at 93.5 % | `make coverage` |
| Cover points (checker `cover property` and testbench) | every one hit | 29 of 29 checker points and 26 of 26 testbench points hit, nothing excluded | `make coverage` |
| Formal proofs | every one passes | 17 of 17 jobs pass: 10 unbounded proofs (PDR or k-induction) and 7 cover tasks | `make formal` |
| Planted faults (30 one-line faults, deliberate test bugs) | each killed or proved equivalent, at most two waived | 27 killed, 4 proved equivalent (m17, m22, m30, m98), none waived; rows m04, m12, m24 and m31 left the count because their lines were rewritten, removed or moved to a text that is not unique, and m31, m98, m99 and m100 were drawn in their place; m101 was added by hand, outside the draw, for the guard period | `make mutants` |
| Setup WNS and TNS at WC, BC | 0 ps or more | +60.1 ps and 0 ps at WC, +247.3 ps and 0 ps at BC | `make pnr` |
| Hold WNS at WC, BC | 0 ps or more | +11.1 ps at WC, +15.4 ps at BC | `make pnr` |
| Routing | every net routed, no router DRC violation | 52,222 nets routed, none open, 0 violations | `make pnr` |
| Die and cell area | none | die 270 x 270 um (72,900 um2), cells 6,381 um2 (9.0 % of the core) | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr` |
| Gate-level pair test of the synthesized netlist | passes | passed | `make pnr` |
| Every output of both ports, RTL against the synthesized netlist (`l0s_across_width_changes`, seed 3, full width) | equal in every cycle | equal in all 2,221 cycles, `m_rx_data` from the first flit | `make pnr` |
| Control outputs after reset from unknown flops | all known | all known for 64 cycles after reset, synthesized and routed netlist | `make pnr` |

Synthesis per unit (`make synth`, ASAP7 RVT, slow corner):

| Unit | Cells | Flops |
|---|---|---|
| Top (wiring and input buffers) | 1,149 | 0 |
| Register file and counters (`olv_lpm_regs`) | 2,045 | 435 |
| Activity monitor (`olv_lpm_activity`) | 322 | 47 |
| Power-state controller (`olv_lpm_power`) | 868 | 118 |
| Width negotiation (`olv_lpm_width`) | 577 | 85 |
| Retraining (`olv_lpm_retrain`) | 399 | 63 |
| Transmit path (`olv_lpm_tx`) | 1,893 | 13 |
| Receive path (`olv_lpm_rx`) | 19,943 | 8,233 |

The latency figures are the worst case over the runs of `test_width` and
`test_l0s` at `LANE_W` 320, as defined in the interface specification,
section Latency targets. The proofs, their engines and depths, and what
each harness leaves out are listed in `doc/test_plan.rst`, section Formal.
The planted faults and their outcomes are in `dv/mutants/mutants.tsv` and
`dv/mutants/survivors.rst`.

### Layout

The block has 10,437 signal pins, most of them in the four 2,560-bit flit
buses, so the die is set by the pins and not by the cells. With one pin on
every second track of M4 and M5 (0.096 um) on all four sides the pins need
about 1,000 um of edge, and a 270 um square leaves some room at the corners.
The cells fill only 9 % of it.

`make pnr` synthesizes the default build again, runs the OpenROAD flow for
ASAP7 on that netlist with `syn/config.mk` and the layout constraints
`syn/olv_lpm_layout.sdc`, and reads the flow's reports with
`syn/layout_summary.py`. That script fails on a missing report, an open
net, a router DRC violation, or negative setup or hold slack at either
corner, and writes `build/pnr/layout/summary.txt`. The target then proves
the routed netlist equivalent to the RTL, runs `test_width`
(`upshift_lock_and_skew` from x4, seed 4) on a pair of synthesized
netlists, and releases the synthesized and the routed netlist from reset
with every flop unknown (`dv/gate/olv_lpm_xstart_tb.sv`). It also runs
`l0s_across_width_changes` (seed 3) on the RTL and on the synthesized
netlists and compares every output of both ports in every cycle. Every check runs
even when another fails, and the target fails if any does. Its two halves,
run apart with four threads a step on a shared machine of eight cores, took
about 5 minutes for Olivares-LPM and 6 minutes for Olivares-RPL. `make pnr`
is not part of CI.

The reset is left untimed until the resizer has buffered it, and is timed
from clock tree synthesis on. Port delays count from the clock at our own
flops, so the top level must balance the clocks of the link layer and the
PHY with ours (our tree is up to about 360 ps deep at WC). The ports
toward Olivares-RPL take the split of the interface specification, section
Integration (`m_rx_data` valid by 600 ps, `s_tx_ready` by 1,050 ps, the
other outputs to the layer by 1,100 ps, and the layer's outputs arriving by
625 ps, `ll_quiesce_ack` by 1,700 ps), and every other port a fifth of the
period outside the block, as in synthesis. For hold, every input may change
30 ps after the clock, which is the clock-to-Q of the smallest ASAP7 flop at
BC (32 ps) less a little, and the outputs to the layer must hold their value
until 30 ps after it, the hold split of the same section. The other outputs
give a capturing flop 20 ps of hold. The hold repair after global routing
aims 20 ps above zero, because the routed wires move hold paths by a few ps.
The worst setup path at WC runs from `phy_tx_pstate` to `s_tx_ready`
(+60.1 ps), which the split leaves 1,050 ps for. The worst hold path at WC
runs from `phy_rx_data` into a lane's receive entry (+11.1 ps), and the
worst at BC has +15.4 ps. These worst figures include the outputs to the
layer, so the flit register meets the 30 ps hold of `m_rx_data` with at
least 11.1 ps to spare.

### Known issues

None of these is a hang, and none corrupts or loses a flit that the
interface specification says is delivered.

- The `test_soak` runs of the build without x2 at seeds 1 and 5 are
  marked known, and the fault is in the bench's model. After an episode
  that clears the `ENABLE` of port B for longer than one `LOCK_TIMEOUT`,
  B comes back during A's x4 try, so A's receive width is x4 and B
  transmits at x4, as Training, Receive side and Configuration of the
  interface specification give. B's `TARGET_WIDTH` is x2, which this build
  refuses locally, so nothing widens the link again. The model takes the
  widest width whose lanes lock and ignores the search's tries, so it
  expects x8. This was read from the lanes and the `TRAIN` status fields
  in both runs. The model is not changed yet, and in the other builds the
  width change after training hides its error.
- An L1NAK (reason 4) requested in the last cycle of L1_ENTRY, when equal
  tie-breaks meet in the cycle a retraining request or a receive fault
  ends the entry, may still be granted in the first cycle of training,
  where Training, Transmit side has every slot carry TRAIN. This was seen
  in a cover trace of the power proof, whose training unit is left free,
  and found possible in the port by reading; it has not been run in
  simulation.
- A flit lost to a fault is counted in `CNT_DROP` only when the receiver
  saw one of its chunks, and the count is exact only while one lane of the
  width stays locked and receives every flit that any lane receives.
  Otherwise it can fall short, but it never exceeds the flits received.
  No register tells a fault training from a requested one.
- The formal proof of the bound after the L1 commit point checks the
  tighter `L1_HS_TIMEOUT` + 16 only at handshake timeouts of 1 or 2
  cycles, where it can't be told from the specified 2 × `L1_HS_TIMEOUT` +
  16. The case that needs both timeouts is reached in simulation by
  `test_l1_bound` (63 and 64 cycles at an `L1_HS_TIMEOUT` of 46, within
  the bound of 108, `make test`).
- The formal proofs run at `LANE_W` 40 with small timer values. The
  training bound *T*train is not proved, the L0s exit bound is proved up to
  the end of the transmitter's exit rather than the flit's first word, and
  the power and width harnesses leave the peer's messages free (details in
  `doc/test_plan.rst`, section Formal).
- The Murphi L1 model gives only one port one retraining request, in
  L1_ENTRY or L1, to stay under five minutes. Retraining requested in L0 is
  checked in the width model.
- `make pnr` is not part of CI. Its gate-level checks are one pair test and
  one run compared output for output with the RTL
  (`l0s_across_width_changes`, 2,221 cycles at full width). A probe showed
  that the pair test misses a wrong gate that the equivalence check finds
  (one AND gate of the power unit made an OR gate). Neither run clears
  `ENABLE` or holds `m_rx_ready`, so at gate level the receive hold rules
  rest on the equivalence check.
- The equivalence check compares the clock-gate cell on both sides, so it
  does not cover the clock-gate wrapper's behavioural model against the
  cell (`tools/README.rst`). The comparison in `make pnr` runs the wrapper
  in the RTL against the cell in the netlist on that one test.

### Builds

| Build | File list | Top parameters |
|---|---|---|
| default | `rtl/olv_lpm.f` | every option in |
| without L0s | `rtl/olv_lpm_no_l0s.f` | `HAS_L0S=0` |
| without x2 | `rtl/olv_lpm_no_x2.f` | `HAS_X2=0` |
| without residency counters | `rtl/olv_lpm_no_res.f` | `HAS_RESIDENCY=0` |

Each file list names every RTL file, with paths from the repository root, and
sets its build's top parameter with `-G`, which the lint tools, the simulator
and synthesis all take. Read a list with `-f` from the repository root.

## Olivares-RPL

Release 1.1. The `ID` register reads 0x52500101. Release 1.1 replaced the
receive delivery rule by one under which no VC can starve, added the
two-credit level `tx_credit_two` for Olivares-MTL, and cleared the layout
sign-off and the other known issues of release 1.0.

Olivares-RPL is the flit CRC, selective-replay and credit-flow-control layer
of one port. It sits between the transaction layer and one Olivares-LPM, on
the same clock and reset. On the way out it numbers each payload, protects
the flit with a CRC-32C and keeps it until the peer acknowledges it. On the
way in it checks every flit, asks the peer to replay what was lost or
corrupted, and delivers each virtual channel (VC) in order, once, to the
transaction layer. Credits keep the sender from overrunning the receiver's
buffer. The Olivares-LPM RTL does not change for it.

```
          transaction layer                                  APB3
   s_tx (payload, VC)      m_rx (payload, VC)                  |
        | tx_credit, _two       ^   m_rx_ready per VC     +----------+
        v                       |                         | olv_rpl_ | -> irq
  +------------+  read  +-------------+   +------------+  |  regs    |
  | olv_rpl_tx |<-------| olv_rpl_    |   | olv_rpl_   |  +----------+
  | source mux,|  write | replay      |   | rxbuf      |
  | header,    |------->| 1-port RAM  |   | 1R1W RAM,  |
  | CRC-32C,   |        +-------------+   | per-VC     |
  | out reg    |          ^ ACK, NAK      | regions    |
  +------------+  +-----------+  +--------+-+   ^       |
        |         | olv_rpl_  |  | olv_rpl_ |---+       |
        |         | link      |  | rx       |<---- s_flit
        |         | INIT,     |  | CRC,     |
        |         | credits,  |  | decode   |--> olv_rpl_seq
        |         | ACK, L1   |  +----------+    bitmap, ACK, NAK
        v         +-----------+
   m_flit (to the Olivares-LPM)
```

### Features

Everything below is exercised by `make test`, on two layers joined through
a Python flit-channel model and in unit benches (see `doc/rpl_test_plan.rst`).

- 2,560-bit flits with a 64-bit header, a 2,464-bit payload and a CRC-32C
  computed in one cycle at each end.
- One to four VCs (`NUM_VC`, two in the shipped build), a replay buffer of `REPLAY_DEPTH` flits in a
  one-port RAM and a receive buffer of `RX_DEPTH` payloads in a 1R1W RAM,
  split into one region per VC by registers. Both RAMs sit behind wrappers
  that synthesis maps to the ASAP7 RAM macros.
- INIT exchange with a seen flag, so crossed, lost and repeated INITs never
  look like a reset. An INIT without the flag at a running end is a peer
  reset, which flushes the layer and is reported.
- Cumulative acknowledgement over a 256-number window, selective NAK of
  gaps, corrupt flits and the LPM's drop reports, coalesced into one
  pending range, with a NAK timer. An idle sender sends one ACK flit so a
  lost tail is found at once.
- Selective replay of NAKed flits ahead of new ones, replay of the whole
  window on the replay timer and on every link-up, and a retry limit that
  asks the LPM for one retraining until the acknowledgement advances.
- Per-VC credits with cumulative returns that alternate between changed and
  all VCs, and a credit refresh. Beside `tx_credit`, `tx_credit_two` says
  that a VC has at least two credits, so a transaction layer can commit a
  new payload of a VC in the cycle one is sent.
- In-order delivery per VC at one payload a cycle. A consumer's ready, once
  high, stays high until a payload of its VC transfers. The layer switches
  at once to a VC with a valid head and its ready high, round robin among
  those, so such a VC transfers within max(`NUM_VC` − 1, 1) cycles, proved
  at `NUM_VC` 1 to 4. A consumer that breaks the rule loses, duplicates or
  reorders nothing, and only the bound is void.
- The quiesce acknowledgement that the LPM's L1 handshake waits for, held
  low while anything is in flight, owed or presented.
- APB3 registers with interrupt status and event counters, and a C header,
  `sw/olv_rpl_regs.h`.

The INIT exchange, selective replay with lost, corrupt and dropped flits,
lost ACK and NAK flits, the retry limit and the credit refresh are
model-checked in Murphi (`make model`, outside CI). The receive buffer's
order and wait bound at `NUM_VC` 1 to 4, the replay buffer and the link
control's credits with the two-credit level are proved with SymbiYosys at
small sizes, and the sequence tracker for 10 cycles from reset (`make
formal`). Each proved property also runs as a concurrent assertion in every
simulation, and the consumer rule is asserted on the port in every run that
holds the layer.

### Integration notes

- Connect it to an Olivares-LPM with `LANE_W` 320 by name: `m_flit_*` to
  the LPM's `s_tx_*`, `s_flit_*` to its `m_rx_*`, and the `ll_*` ports to
  the ports of the same name.
- Reset the layer together with its LPM. A reset of the layer alone while
  the link stays up is not supported (interface specification, section
  Reset).
- Each VC's `m_rx_ready` must not depend on `m_rx_valid`, `m_rx_vc` or
  `m_rx_data`, and once high it must stay high until a payload of that VC
  transfers, the layer is flushed or it is reset. It reaches the receive
  RAM's read address in the same cycle. The interface specification,
  section Integration, gives the timing split at both boundaries, with
  Olivares-LPM and with Olivares-MTL, and the constraints use it.
- `ll_quiesce_ack` depends on `s_tx_valid` and `ll_quiesce_req` in the same
  cycle, so that a payload presented in the LPM's commit cycle withdraws
  the L1 entry.
- The replay, NAK and refresh timeouts must exceed the round trip of the
  link (interface specification, section Latencies and bounds). The reset
  values hold for a one-way latency of up to 100 cycles.

### Results

Measured on the shipped build (`NUM_VC` 2, depths 128) by the make target
named beside each figure. The latencies and throughput are measured on the
pair bench with a channel latency *L* of 16 cycles and the reset timer
values.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Logic, RAM macros aside, ASAP7 | under 110,000 cells and 5,000 flops | 62,720 cells, 3,707 flops | `make synth-rpl` |
| Setup slack after synthesis, slow corner, 3,125 ps | 0 ps or more | +62.1 ps, with the transaction-layer ports at the split of the interface specification | `make synth-rpl` |
| RAM macros | few enough for the flow's macro placer | 10 `fakeram7_256x256` (replay), 39 `fakeregfile_128x64` (receive) | `make synth-rpl` |
| Transmit path alone (`olv_rpl_tx` with its CRC) | no negative slack | 29,525 cells, 2,561 flops, +587.7 ps | `make synth-rpl-tx` |
| Receive path alone (receive check, sequence tracker, receive buffer) | no negative slack | 22,144 cells, 540 flops, 39 macros, +412.2 ps | `make synth-rpl-rx` |
| Throughput, error-free saturated one-way traffic on one VC holding the whole credit split | at least 99 % of cycles carry DATA | 100.00 % (3,000 of 3,000 cycles) | `make test` |
| Transmit latency, payload taken to its flit on `m_flit` | 1 cycle | 1 cycle (3,003 payloads) | `make test` |
| Receive latency, `s_flit_valid` to `m_rx_valid`, in order | 2 cycles | 2 cycles (3,003 payloads) | `make test` |
| Single corrupt flit, presentation to delivery | 2*L* + `ACK_DELAY` + 16 = 64 cycles | 40 cycles | `make test` |
| Lost tail without a drop report, presentation to delivery | 3*L* + 2 × `ACK_DELAY` + 24 = 104 cycles | 73 cycles | `make test` |
| INIT, both ends enabled, to `tl_up` at both | `INIT_INTERVAL` + 2*L* + 8 = 104 cycles | 57 to 89 cycles | `make test` |
| Receive wait, a VC with a valid head and its ready high, to its transfer | max(`NUM_VC` − 1, 1) cycles | longest seen 1, 1, 2 and 3 cycles at `NUM_VC` 1 to 4 (`test_rpl_wait`, builds rpl_vc1, rpl, rpl_vc3, rpl_vc4) | `make test` |
| Receive wait bound, all consumers keeping the rule | max(`NUM_VC` − 1, 1) cycles | proved by k-induction at `NUM_VC` 1 to 4, and reached by a cover task at each | `make formal` |
| `tx_credit_two` against the bench's credit model, every cycle | equal | equal on rpl, rpl_vc4 and rpl_small (`test_rpl_credit_two`), and proved beside the credits (`rpl_link_prove`) | `make test`, `make formal` |
| Self-checking tests, pair bench and unit benches | all pass | 753 passed, 0 failed, none marked known (103 runs, six on the RAM macro mappings) | `make test` |
| Self-checking tests, stack bench | all pass | 31 passed, 0 failed (15 runs, all at full width, one on the RAM macro mappings) | `make test` |
| Formal proofs of Olivares-RPL | every one passes | 18 of 18 jobs pass: 10 k-induction proofs, 1 proof bounded to 10 cycles and 7 cover tasks, none marked known | `make formal` |
| Line coverage of `rtl/olv_rpl*.v` | 90 % | 100 % (308 of 308), with the CRC's elaboration-time functions excluded | `make coverage` |
| Branch coverage of `rtl/olv_rpl*.v` | 90 % | 100 % (236 of 236) | `make coverage` |
| Cover points (checker `cover property` and testbench) | every one hit | 51 of 52 checker points and 24 of 24 testbench points hit, and the one-port RAM's `read_after_write` excluded as unreachable | `make coverage` |
| Planted faults (30 one-line faults, deliberate test bugs) | each killed or proved equivalent, at most two waived | 25 killed, 5 proved equivalent (m43, m45, m63, m95, m96), none waived; rows m34, m37, m41, m47, m52 and m60 left the count because their lines are gone, and m62 to m64 and m95 to m97 were drawn in their place | `make mutants` |
| Setup WNS and TNS at WC, BC | 0 ps or more | +62.4 ps and 0 ps at WC, +174.2 ps and 0 ps at BC | `make pnr` |
| Hold WNS at WC, BC | 0 ps or more | +47.5 ps at WC, +24.1 ps at BC | `make pnr` |
| Routing | every net routed, no router DRC violation | 115,141 nets routed, none open, 0 violations | `make pnr` |
| Die, cell and macro area | none | die 320 x 320 um (102,400 um2), cells 12,093 um2 (19.9 % of the core beside the macros), 49 macros 38,885 um2 | `make pnr` |
| Routed netlist against the RTL, macros compared at their pins | equivalent | equivalent in 29 s (the synthesized netlist against the RTL with the CRC trees checked alone, then the routed netlist against the synthesized one), against a budget of 7,200 s | `make pnr` |
| Gate-level pair test of the synthesized netlist, both layers, from unknown flops (`test_rpl_perf` `corrupt_recovery`, seed 1) | passes | passed: 382 payloads in 4,331 ns (about 1,080 cycles), each corrupt and dropped flit delivered after 40 cycles | `make pnr-rpl-gate` |
| Control outputs after reset from unknown flops | all known | all known for 64 cycles after reset, synthesized and routed netlist | `make pnr-rpl-xstart` |

Synthesis per unit (`make synth-rpl`, ASAP7 RVT, slow corner):

| Unit | Cells | Flops |
|---|---|---|
| Transmit (`olv_rpl_tx`, with its CRC tree) | 35,073 | 2,561 |
| Receive check (`olv_rpl_rx`, with its CRC tree) | 18,329 | 1 |
| Sequence tracker (`olv_rpl_seq`) | 4,323 | 325 |
| Register file (`olv_rpl_regs`) | 1,560 | 315 |
| Receive buffer (`olv_rpl_rxbuf`, its 39 macros counted as cells) | 1,339 | 208 |
| Link control (`olv_rpl_link`) | 1,277 | 203 |
| Replay buffer (`olv_rpl_replay`, its 10 macros counted as cells) | 847 | 94 |
| Top | 21 | 0 |

Synthesis aims at the full 3,125 ps period. The worst path runs from
`s_tx_valid`, which Olivares-MTL may drive as late as 1,425 ps, through the
transmit CRC into the output flit register (+62.1 ps). Nets with many readers that
are not register inputs, such as the flush, are left unbuffered until
layout, so the reported slack can differ from the synthesis tool's own
layout estimate (+33 ps on this run). See `tools/` for the tool and its
settings.

The layout figures come from `make pnr-rpl` on the release 1.1 RTL with
the hold split at the LPM boundary: 247 s for the layout and 29 s for the
equivalence checks, four threads each.

### Layout

Olivares-RPL is laid out whole, in its shipped build. It has 10,154 pins,
nearly all in the four flit and payload buses, and 49 RAM macros: 10
`fakeram7_256x256` for the replay buffer and 39 `fakeregfile_128x64` for
the receive buffer. The pins alone would fit on the 270 um square of
Olivares-LPM, but the macros with their 2 um halos take about 51,000 um2,
which is 72 % of that core. We use a 320 x 320 um die instead. The macros
then cover about half of the core, and the cells fill a fifth of the rest.

`make pnr-rpl` synthesizes the shipped build with its RAMs mapped to the
macros, as `make synth-rpl` does, and keeps the synthesis stages for the
equivalence check. It runs the OpenROAD flow for ASAP7 on that netlist with
`syn/olv_rpl_config.mk` and the layout constraints `syn/olv_rpl_layout.sdc`
at the WC and BC corners, and reads the flow's reports with
`syn/layout_summary.py`, which fails as it does for Olivares-LPM and writes
`build/pnr_rpl/layout/summary.txt`. It then proves the routed netlist
equivalent to the RTL. The reference reads the two RAM wrappers in their
macro-mapped views from `syn/`, so both sides hold the same macros and the
check compares the nets at their pins. The behavioural RAM models are not
part of that proof. `make pnr` runs these steps beside those of
Olivares-LPM.

The macro placer left some register-file macros with their pin column
within a few nanometres of an M5 track. The router then reached those pins
through vias that break the M4 spacing rules to the macro's own supply
rails, which run 0.024 um from the pins. Our first run ended with 3,287
violations, about 2,800 of them on six such macros. A hook after macro
placement (`syn/layout_macro_pins.tcl`) now moves every macro by less than
half a track so that its pins lie halfway between two M5 tracks. The
second run ended with 2 violations, the run after the received-flit paths
were restructured with none, and the run on the release 1.0 RTL with 3, all
at one pin of a receive-buffer macro. Those came from the router reaching a
register-file pin from the M5 track 36 nm inside the macro, which put an M4
patch beside the macro's VDD rail. Blocking M4 over the rails left about
14,500 violations. The hook now blocks M5 for signal nets over the 76 nm gap
between each macro's pins and its obstruction instead, and the layout ends
with 0 violations on the 1.0 netlist, on the 1.1 netlist and on a copy of
it with another `ID` value.

As for Olivares-LPM, port delays count from the clock at our own flops,
and the reset is timed from clock tree synthesis on. The constraint file
gives the reason for each value.

| Ports | Maximum delay outside | Minimum | Reason |
|---|---|---|---|
| `s_flit_data` | 600 ps | 30 ps | the LPM's flit register through an inverter (interface specification, section Integration) |
| `m_flit_ready` | 1,050 ps | 30 ps | the LPM forms its `s_tx_ready` from a PHY input, and the path goes on through us and Olivares-MTL in the same cycle |
| `s_flit_valid`, `ll_quiesce_req`, `ll_link_up`, `ll_rx_drop` | 1,100 ps | 30 ps | the LPM gates some with its reset |
| `s_tx_vc` | 800 ps | 30 ps | Olivares-MTL split (interface specification, section Integration) |
| `s_tx_valid`, `s_tx_data` | 1,425 ps | 30 ps | raised by Olivares-MTL only with our `s_tx_ready` |
| `m_rx_ready` | 1,250 ps | 30 ps | formed by Olivares-MTL from its consumers' readies in the same cycle |
| APB inputs, `rst_n` | 625 ps | 30 ps | not specified, so a fifth of the period as in synthesis |
| `m_flit_valid`, `m_flit_data`, `s_flit_ready`, `ll_retrain_req` | 2,500 ps | −30 ps | due at the LPM by 625 ps, from our registers, held 30 ps by the hold split |
| `ll_quiesce_ack` | 1,425 ps | −30 ps | combinational from `s_tx_valid`, due at the LPM by 1,700 ps, held 30 ps by the hold split |
| `s_tx_ready` | 1,775 ps | −20 ps | combinational from `m_flit_ready` and `s_tx_vc`, due at Olivares-MTL by 1,350 ps |
| `tx_credit`, `tx_credit_two`, `m_rx_valid`, `m_rx_vc`, `m_rx_data`, `tl_up`, `tl_flushed` | 2,500 ps | −20 ps | due at Olivares-MTL by 625 ps, from our registers and the receive RAM |
| APB outputs, `irq` | 625 ps | −20 ps | not specified, so a fifth of the period |

An output delay of 2,500 ps means that the output must reach the pin
625 ps after the clock. The minimum delays stand for a launching flop at
the pin (32 ps of clock-to-Q at BC, taken as 30 ps) and a capturing flop
with 20 ps of hold, and at the LPM boundary for the hold split of the
interface specification, section Integration, under which every signal
keeps its value until 30 ps after the clock. In the release run the worst
setup path at WC runs from `m_flit_ready` to `s_tx_ready` (+62.4 ps),
which the two splits leave 300 ps from pin to pin, and the worst hold path
at BC from the transmit flit register to `m_flit_data` (+24.1 ps). With 150 ps the same path missed by 54.5 ps in one
layout run and met by 7.4 ps in another, as the two pins landed nearer or
farther apart, and with 125 ps `s_tx_valid` to `ll_quiesce_ack` missed by
53.4 ps, so both pin-to-pin paths now have room for their wire.

### Stack bench

The stack bench (`dv/tb/olv_stack_tb.sv`) joins two complete ports, each an
Olivares-RPL over an Olivares-LPM connected by wires only
(`dv/tb/olv_port_tb.sv`), through the Olivares-LPM bench's PHY-and-channel
model, which it extends to corrupt data words on chosen lanes (one bit, a
burst or a whole lane word). Random traffic on every VC runs through width
changes (40 per seed), L0s, L1 entry and wake from either end, retraining
by software and by the retry limit, fault trainings with flits lost in
flight, data corruption, and a reset of one port while the other is in L1
or in L0. Directed cases cover L1 entry with a stalled receiving consumer,
a payload presented in each cycle around both commit points, a flit
corrupted just before a downshift marker, and the retry limit while the
peer discards data. The flit is 2,560 bits, so the LPM runs at `LANE_W` 320
and every stack run is full width.

| Figure at x8 | Limit | Measured | Make target |
|---|---|---|---|
| Throughput, saturated one-way traffic on one VC | at least 99 % | 100.00 % of 3,000 cycles | `make test` |
| Single corrupt flit, presentation to delivery | 2*L* + `ACK_DELAY` + 16 = 46 cycles at the bench's *L* of 7 | 22 cycles (worst of 6) | `make test` |
| INIT to `tl_up` at both ends | 86 cycles at *L* = 7 | 73 cycles | `make test` |

### Known issues

None of these loses, duplicates or reorders a payload that the interface
specification says is delivered.

- The synthesis margin depends on the tool's random draw. The release 1.0
  RTL gave +201.0, +59.6 and +264.7 ps with three seeds of the synthesis
  command, a probe outside the make targets. The clock was met at every
  seed. The probe was not repeated on release 1.1.
- The paths that cross the layer from pin to pin (`m_flit_ready` to
  `s_tx_ready`, `s_tx_valid` to `ll_quiesce_ack`) depend on where the
  router puts the pins, which no constraint fixes. The split gives them
  300 and 275 ps. The LPM–RPL split is in the layout constraints only, and
  synthesis gives those ports a fifth of the period.
- `make formal` proves four units alone at small sizes. The receive check,
  the transmit unit, the register file and the top are not proved, and the
  sequence tracker's proof is bounded to 10 cycles from reset, because no
  unbounded engine decided it (Olivares-RPL test plan, section Formal).
- The link control does not clear its ACK, idle and refresh timer counts on
  a flush, to keep the flush off those flops' late inputs. We argue that no
  stale count is ever used (design description, Timing rules between
  units), and every test passes, but this is not proved.
- The gate-level pair test is one test case. On a copy of either RAM
  mapping that reads nothing in idle cycles, that netlist test still
  passed, and so did every case of `test_rpl_perf` and `test_rpl_replay`
  on the RTL (seeds 1 and 2) by the bench's own checks. Only the bound
  checkers and `test_rpl_traffic` caught the two copies.
- The RAM macro mappings read the last read address again in every idle
  cycle to hold their data, which narrows the wrappers' contract (design
  description, RAM wrappers). They are simulated in seven runs of
  `make test`, on our own models of the four macros (`dv/models`):
  `test_rpl_traffic` and `test_rpl_replay` on the shipped, the small and
  the 256-entry build (whose receive mapping has two banks), and
  `test_stack_traffic`, each with seed 1 (builds `rpl_macro`,
  `rpl_small_macro`, `rpl_rx256_macro` and `stack_macro`). Every other run uses the
  behavioural wrappers. The models return unknown data after an idle cycle
  or a write, because the Liberty and LEF views give no read data outside
  a read, and the polarity of the enables and of the register file's write
  mask is assumed. The simulator starts the layer in two states, where an
  unknown read word becomes a drawn value.
- The macros' Liberty views have one corner, which the layout uses at WC
  and BC alike.
- No top-level test has a consumer that breaks the receive rule, because
  the assertion of the rule on the port stops the run. That case runs in the
  receive buffer's unit bench (`test_rule_broken`), where out-of-phase
  readys kept the layer switching for about 400 cycles with no transfer and
  everything was delivered once they stopped.
- Taken out of a copy of the Murphi model, five protection rules leave the
  copy passing (NAK from the next unseen number, the idle-sender ACK, the
  replay on link-up, the coalesced NAK range, the retry count cleared on
  link-up and on the request) and so does the replay timer. They shorten
  recovery, which the untimed model can't measure (interface
  specification, section Model-checked cases).
- The stack bench runs its channel at a latency of 7 cycles with the
  Olivares-LPM bench's scaled timeouts, and corrupts only data words and
  markers, never TRAIN, CFG or L1 blocks. The LPM's wake bounds are not
  checked at the pins there.
- In the unit benches of the link control, receive buffer, sequence
  tracker, transmit and replay units, the Python model was written by the
  unit's designer, so a shared misreading of the specification would not
  show there. The pair and stack benches and the directed tests were
  written from the specification without the RTL.

### Builds

| Build | File list | Top parameters | Shipped |
|---|---|---|---|
| rpl | `rtl/olv_rpl.f` | `NUM_VC=2`, `REPLAY_DEPTH=128`, `RX_DEPTH=128` | yes |
| rpl_vc1 | `rtl/olv_rpl_vc1.f` | `NUM_VC=1` | no, tested |
| rpl_vc3 | `rtl/olv_rpl_vc3.f` | `NUM_VC=3` | no, tested |
| rpl_vc4 | `rtl/olv_rpl_vc4.f` | `NUM_VC=4` | no, tested |
| rpl_small | `rtl/olv_rpl_small.f` | `REPLAY_DEPTH=32`, `RX_DEPTH=32` | no, tested |
| rpl_rx256 | `rtl/olv_rpl_rx256.f` | `RX_DEPTH=256` | no, tested on the macro mappings |

## Olivares-MTL

In development, not released. The `ID` register reads 0x4D540001.

Olivares-MTL is the memory-semantic transaction layer of one port, on top of
Olivares-RPL and on the same clock and reset. It carries remote loads,
stores and atomics between the local on-die fabric and the peer port's
memory, and its main job is ordering: what the peer's memory sees, and in
what order, for every request this port sends. Each port is a requester and
a completer. Requests travel on VC 0 of the replay layer and responses on
VC 1, so a response never waits behind a request.

```
      s_req      m_rsp                     s_tx (flit, VC) ^     | m_rx (flit, VC)
        |          ^                                       |     v
  +----------------------+  requests  +-----------------+  |  +----------------+
  | olv_mtl_req          |----------->| olv_mtl_tx      |--+  | olv_mtl_rx     |
  | checks, tags, IDs,   |            | 4 slots per VC, |     | flit register  |
  | timeouts, responses  |<-----+     | 1 data field    |     | per VC, checks |
  +----------------------+      |     +-----------------+     +----------------+
                                |              ^ responses        |         |
  +--------------+              +--------------|------------------+ VC 1    | VC 0
  | olv_mtl_regs | -> irq                      |                            v
  | APB3         |                      +-------------+  +----------------+ |
  +--------------+                      | olv_mtl_cpl |<-| olv_mtl_hazard | |
                                        | issue stage |->| entries, fence | |
                                        +-------------+  +----------------+ |
                                          |     ^     ^---------------------+
                                          v     |
                                   m_mem_req  s_mem_rsp   (local memory)
```

### Features

Everything below is exercised by `make test`, on two layers joined through
a Python model of the replay layer's transaction-layer interface, in unit
benches of the packer, the requester, the receive unit and the completer,
and on two complete ports in the stack bench (see `doc/mtl_test_plan.rst`).

- Reads and writes of 1 to 4 lines of a 256-byte block, writes with a byte
  mask, and atomics (ADD, SWAP, CAS, AND, OR, XOR, signed and unsigned MIN
  and MAX at 32 and 64 bits) performed by the memory. Data is block-aligned
  everywhere and never rotated.
- Four 104-bit header slots and four 512-bit data lanes per flit. Requests
  and responses of different blocks share a flit when their lanes don't
  overlap, and the packer keeps one open flit per VC with one shared data
  field, taken only with a credit for its flit (`tx_credit`, or
  `tx_credit_two` in the cycle a flit of that VC is sent).
- The ordering contract of the interface specification: requests of one
  port reach the peer's completer in order, requests that overlap in a line
  and are not both reads take effect in order, ordered requests are fences,
  and every accepted request gets exactly one response.
- `NUM_TAGS` requests outstanding per port with a completion timeout,
  quarantine of timed-out tags until their late response, LINK_RESET on a
  flush of the replay layer, LINK_DOWN, BAD_REQUEST, and a timeout for a
  request that waits at `s_req`.
- `CPL_DEPTH` requests at local memory, issued in arrival order with a
  conservative conflict check a cycle ahead, an aperture check, orphans
  after a flush, and no issue after a reset until `mem_idle` is seen.
- Malformed messages dropped and counted, APB3 registers with interrupt
  status, twelve event counters and a C header, `sw/olv_mtl_regs.h`.

The message protocol between two ports and the completer's issue pipeline
are model-checked in Murphi (`make model`, outside CI), each rule that the
models showed to be needed has a test, and the units carry concurrent
assertions on their handshakes, tables and invariants in every simulation.

### Integration notes

- Connect it by name to an Olivares-RPL of release 1.1 or later with
  `NUM_VC` 2. Reset it together with its Olivares-RPL and Olivares-LPM, and
  with the local agents' record of requests outstanding on this port. The
  memory is not reset, which `mem_idle` covers.
- The memory performs atomics itself, where every port of the die and every
  local agent meet. `mem_idle` must be low from the cycle a request is
  taken on `m_mem_req` until its response has been taken.
- The local agents take responses without waiting for a request to be
  accepted, and the memory returns responses without waiting for a new
  request to be accepted.
- After reset requests are answered with LINK_DOWN and the completer
  answers ADDRESS_ERROR until software sets `CTRL` and the aperture.
- The interface specification, section Integration rules, gives the timing
  split at the boundary with Olivares-RPL, which both blocks' constraints
  use.

### Results

Measured on the default build (`NUM_TAGS` 256, `ID_W` 10, `CPL_DEPTH` 64)
by the make target named beside each figure. Throughput and latency come
from `test_mtl_perf` on the pair bench, with the replay-layer model taking a
flit every cycle and `PACK_WAIT` 4.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| Logic, ASAP7 | under 45,000 cells and 16,000 flops | 61,026 cells, 19,310 flops, not met (see Known issues) | `make synth-mtl` |
| Setup slack after synthesis, slow corner, 3,125 ps | 0 ps or more | +36.2 ps, worst path `s_tx_ready` to `s_tx_valid` through two cells, with the ports at the split of the interface specification (the synthesis tool's own layout estimate misses by 37 ps) | `make synth-mtl` |
| One-way 256-byte writes, flits with data | at least 97 % | 100.0 % | `make test` |
| One-way 256-byte reads, flits with data | at least 97 % | 100.0 % | `make test` |
| Both ports reading from each other, flits with data in each direction | at least 75 % | 75.0 % | `make test` |
| Both ports writing to each other | at least 75 % | 79.9 % | `make test` |
| Messages a cycle on `s_req`, `m_rsp`, `m_mem_req` and `s_mem_rsp`, one way | 1 | 1.000 on each | `make test` |
| `s_req` handshake to `s_tx_valid`, idle link | 1 cycle | 1 cycle | `make test` |
| `m_rx` transfer to `m_rsp_valid` or `m_mem_req_valid` | at most 2 cycles | 2 cycles | `make test` |
| `s_mem_rsp` handshake to `s_tx_valid`, idle link | 1 cycle | 1 cycle | `make test` |
| Writes with 3 credits per VC (review row M1) | 1 flit a cycle | 1.00, all with data | `make test` |
| Self-checking tests, pair, unit and stack benches | all pass | 211 passed, 0 failed, none marked known (41 runs of the pair and unit benches), and 4 passed in the 2 runs of the stack bench of two complete ports | `make test` |
| Murphi models | pass within five minutes each | `mtl_issue` 251,902 states, `mtl` 394,592, `mtl_order` 691,172, `mtl_m1` 19,041, 2 min 31 s in all; the copies without the two-credit rule, the conflict-vector rules and the `mem_idle` rule fail | `make model` |
| Planted faults (30 one-line faults, deliberate test bugs) | each killed or proved equivalent, at most two waived | 28 killed, 2 proved equivalent (m76, m92), none waived (rows m65 to m94 and m102; m69 left the count because its line was removed, and m102 was drawn in its place) | `make mutants` |

Synthesis per unit (`make synth-mtl`, ASAP7 RVT, slow corner):

| Unit | Cells | Flops |
|---|---|---|
| Requester (`olv_mtl_req`) | 26,962 | 6,967 |
| Receive (`olv_mtl_rx`) | 9,774 | 4,792 |
| Hazard table (`olv_mtl_hazard`) | 8,822 | 2,081 |
| Transmit packer (`olv_mtl_tx`) | 7,790 | 2,750 |
| Completer (`olv_mtl_cpl`) | 6,021 | 2,383 |
| Register file (`olv_mtl_regs`) | 1,586 | 337 |
| Top | 71 | 0 |

The flops above the plan's estimate of about 14,300 are the requester's
2,048-bit response data register, the completer's copy of a request's data
and mask in its issue stage (2,304 flops) and the per-tag state, which is
2,304 flops rather than about 1,300.

`make synth-port` synthesizes one whole port, Olivares-MTL over
Olivares-RPL over Olivares-LPM joined by name in `syn/olv_port.v`, with the
RPL's RAMs as macros, and times the paths between the blocks against the
split of the interface specifications. It gives 146,557 cells without the
49 macros and 32,008 flops, and meets setup by 50.9 ps, on a path from the
receive unit's flit register through the link response's tag look-up to
the requester's response ID. Every boundary path from a block's own flops
meets the split, and the target fails if one does not. `m_rx_ready` leaves
Olivares-MTL by 1,132.6 ps against its 1,250 ps, the nearest to its split
of all the boundaries, and `s_tx_data` by 1,267.0 ps against 1,425.

### Known issues

None of these loses, duplicates or reorders a request or a response that
the interface specification says is delivered, and none is a hang.

- The logic budget is missed (see Results). Two designs were synthesized.
  The one kept gives the figures in Results. The other dropped the
  requester's response data register and read the data from the receive
  unit's VC 1 register instead (55,787 cells, 17,327 flops), but then a flit
  of one READ_DATA could arrive only every second cycle, which halved
  one-way read throughput at `m_rsp` and gave 56 % data flits with both
  ports reading, so it was not taken. The completer's copy of data and mask
  is what lets it issue one request a cycle with its checks a cycle ahead.
- Both ports reading from each other put data in exactly 75.0 % of the
  flits, the limit, because a flit of header-only READs yields for
  `PACK_WAIT` cycles and then goes with three READs.
- Coverage is not measured for this block: its runs are left out of
  `make coverage`, and it has no SymbiYosys proofs (`make formal`). The
  unit benches of the packer, the requester and the completer reached every
  line and branch of their units in Verilator coverage builds run by hand,
  outside any make target, and the checkers' assertions are not proved.
- The Murphi models are cut down to stay under five minutes: faults with
  one request per port, ordering without faults, M1 with a fixed request
  sequence, and one completer entry per port in the protocol model, one
  block of two lines in the issue model. They leave out several messages
  per flit, the send policy, lanes and masked writes, memory errors,
  LINK_DOWN, BAD_REQUEST, the timeout at `s_req` and the false conflicts of
  the 12-bit block match (interface specification, section Model-checked
  cases).
- Tag exhaustion runs only on the default build, because the reference
  model tells requests apart by their local ID and the small build has 16
  IDs for 32 tags.
- The pair bench compares `CNT_REQUEST`, `CNT_COMPLETION`,
  `CNT_ADDRESS_ERROR`, `CNT_MEMORY_ERROR`, `CNT_MALFORMED` and
  `CNT_LATE_RESPONSE` only in runs without a flush or a reset, and does not
  check the response port's turn-taking or the completer's entry choice,
  which the units' benches and checkers do.
- In `make synth-port`, paths from `rst_n` through the gates that hold a
  boundary signal low in reset reach three boundaries after their split:
  `m_rx_ready` at 1,534.6 ps against 1,250, and Olivares-LPM's `m_rx_valid`
  at 1,164.2 ps and its link-layer signals (`ll_quiesce_req`,
  `ll_link_up`, `ll_rx_drop`) at 1,122.2 ps against 1,100. The reset is
  left untimed until it is buffered in layout, so the target reports these
  paths and does not fail on them.
- The stack bench sends no malformed flits, reaches no completion timeout
  and runs no RAM macro build. It treats a flush at either end as losing
  every payload still on the way in both directions, which holds because
  every flush there comes from a peer reset.

### Builds

| Build | File list | Top parameters | Shipped |
|---|---|---|---|
| mtl | `rtl/olv_mtl.f` | `NUM_TAGS=256`, `ID_W=10`, `CPL_DEPTH=64` | yes |
| mtl_small | `rtl/olv_mtl_small.f` | `NUM_TAGS=32`, `ID_W=4`, `CPL_DEPTH=8` | no, tested |

## Running the checks

```
make lint elab test coverage formal mutants
```

- `make lint` runs Verilator (`--lint-only -Wall`) and slang on each build
  of the three blocks, and the formatter's check on every RTL and synthesis
  view. Waivers, each with its reason, are in `rtl/olv_lpm_lint.vlt`,
  `rtl/olv_rpl_lint.vlt` (which has none) and `rtl/olv_mtl_lint.vlt`.
- `make elab` has synthesis read each shipped build of Olivares-LPM and
  Olivares-RPL and both Olivares-MTL builds, and refuse latches,
  combinational loops, undriven and multiply driven nets.
- `make test` runs every line of `dv/tests.list` and of each
  `dv/unit/*/tests.list` on the simulator in parallel, with the bound
  checkers of `dv/checkers` compiled in, and ends with one line
  `N passed, N failed`. A run passes when its `results.xml` holds at least
  one test case, every case passed and none was skipped, and the simulator
  exited with 0.
- `make synth` synthesizes the default Olivares-LPM build for ASAP7 at
  3,125 ps at the slow corner and writes cells and flops per unit and the
  worst setup slack to `build/synth/summary.txt`. `make synth-rpl` does the
  same for Olivares-RPL, with its RAMs mapped to macros, and also lists the
  macros (`build/synth_rpl/summary.txt`). `make synth-rpl-tx` and
  `make synth-rpl-rx` take its transmit and receive paths alone.
  `make synth-mtl` synthesizes the default Olivares-MTL build, reports it
  against its logic budget and fails on negative slack, and
  `make synth-mtl-req` (or `-regs`, `-tx`, `-rx`, `-hazard`, `-cpl`) takes
  one unit alone. `make synth-port` synthesizes the three blocks joined as
  one port and reports the paths between them. It fails when a path from
  the driving block's own flops leaves it after the time that the interface
  specifications give at that boundary. These targets run outside
  CI.
- `make coverage` runs the same runs on Verilator with line and branch
  coverage and the checkers' assertions, merges them and writes
  `build/coverage/coverage.txt`. The runs of Olivares-MTL are left out, so
  that block is not measured. It fails when either block is below 90 %
  of lines or of branches over its own files (`rtl/olv_lpm*.v`,
  `rtl/olv_rpl*.v`), and when a cover point is never hit: a
  `cover property` of the block's checkers or a `bench.cover` name of the
  block's testbenches, which each run writes to `covers.txt` in its
  folder. The stack bench's runs count towards the lines and branches of
  both blocks, while its own `record()` points are listed apart and have
  no target. Files below 90 % are listed with their lines not reached.
  Code and cover points excluded from the count, each with the reason why
  nothing can reach it, are in `dv/coverage_exclusions.txt`. The Verilator
  builds share a compiler cache (`ccache`, when installed) so that the
  Verilator runtime is compiled once.
- `make formal` runs every SymbiYosys job of `dv/formal` in parallel and
  prints one line per proof with its engine and depth. A failed,
  undecided or missing proof, or a missing tool, fails the target.
- `make model` runs the Murphi models of the three blocks (rumur, outside
  CI), with the copies of the Olivares-MTL models that leave a rule out and
  must fail. `make model-ablate` takes each protection rule of the
  Olivares-RPL model out of a copy and checks that the copy fails, or
  passes where the interface specification says so (about 15 minutes).
- `make pnr-rpl-gate` and `make pnr-rpl-xstart` synthesize the shipped
  Olivares-RPL build and run two gate-level checks on the netlist, with the
  RAM macro models: a pair test with corrupt and dropped flits on two
  netlists, and the release from reset with every flop unknown
  (`dv/gate/olv_rpl_xstart_tb.sv`). Both start from unknown flops and
  macro words, took under a minute together on two cores and run outside
  CI.
- `make pnr` takes the default build of Olivares-LPM and the shipped build
  of Olivares-RPL through synthesis and layout and checks the results (see
  each block's Layout section). `make pnr-rpl` runs the Olivares-RPL steps
  alone. Both run outside CI.
- `make mutants` applies each planted fault of `dv/mutants/mutants.tsv` to a
  copy of the committed project and runs its named test there, one
  simulator run at a time per job, the first run of every fault ahead of
  any second one. A fault is killed when a run fails, and its remaining
  runs are then not started (the log of the fault says how many). A fault
  survives only after every run of its test passed. The target fails on a
  fault that is neither killed nor listed in `dv/mutants/accepted.tsv` with
  a passing equivalence proof or, for at most two rows, a waiver with its
  reason (`dv/mutants/survivors.rst`). The proofs start first, because they
  are the longest jobs.

`.ci/run` runs these steps side by side in one
`make -k -j N --output-sync=target`, where N is the number of cores. The
runners of `test`, `coverage`, `formal` and `mutants` take every simulator
run, Verilator build, proof and planted-fault run from make's job slots, so
that N jobs run at a time in all, and make prints the output of each step
whole when the step ends. A failing step fails CI, and the other steps
still run to their end.

`.ci/run` on a clean clone with an empty HOME passed on 8 cores, its make
line ending after 1,103 s (18 minutes), within the aim of half an hour,
with another simulation job on the machine for its first few minutes. The
longest single jobs are the planted-fault proofs of m76 (415 s) and m45
(247 s), the planted-fault step took 725 s in all, and the test step's runs
1,025 s.
An earlier measure with two jobs in place of N, before the Olivares-RPL
proofs and Olivares-MTL were added, took 52 minutes, so a 2-core machine
would pass CI's two-hour limit but not the half-hour aim.

`TOP=olv_lpm_regs` (or another unit) runs `lint` and `elab` on that unit
alone. Every output goes under `build/` (`BUILD=dir` moves it).

Both `test` and `coverage` go through `dv/regress.py`. To debug one run,
select it by name and run it on Verilator with waves, which land in
`waves.fst` in the run's folder under `build/test`:

```
make test ONLY='^test_l1_default_w40_s2$' SIM=verilator WAVES=1
```

`COCOTB_TEST_FILTER=crossed_l1_requests` in the environment keeps one test
case of the module.

Python 3.11 with cocotb 2.1.0 and cocotbext-apb 1.1.0 is needed for the
tests; `.ci/run` installs them, with `make`, `g++` and `ccache` from Debian, and
stops if Verilator, slang, Yosys, SymbiYosys or its solvers are missing.
`make model` needs Debian's `rumur`, and `make pnr` the OpenROAD flow
scripts with the ASAP7 platform (`FLOW_HOME`). The tools behind the simulator and synthesis,
their versions and how they are called are described in `tools/README.rst`.

## Test lists

A line of `dv/tests.list` or `dv/unit/NAME/tests.list` reads

```
MODULE  TOP  LANE_W  BUILD  SEED  [known]
```

where `BUILD` is `default`, `no_l0s`, `no_x2` or `no_residency`, or two of
them as `A/B` for the two ports of the pair testbench, or one of the
Olivares-RPL builds `rpl`, `rpl_vc1`, `rpl_vc3`, `rpl_vc4`, `rpl_small` and
`rpl_rx256` or the Olivares-MTL builds `mtl` and `mtl_small`, whose lines
take `-` for `LANE_W`, or `stack` for the stack bench, or `mtl_stack` for the
stack bench of two ports with all three blocks. The builds `rpl_macro`,
`rpl_small_macro`, `rpl_rx256_macro` and `stack_macro` are `rpl`,
`rpl_small`, `rpl_rx256` and `stack` with the RAM wrappers' macro mappings
of `syn/` and the macro models of `dv/models` in place of the behavioural
wrappers. A unit bench folder
holds its cocotb module, the list and any HDL wrapper it needs. The run gets
the top parameters that its top declares, and the environment variables
`OLV_SEED`, `OLV_LANE_W` and `OLV_BUILD`. A line marked `known` is a listed
known issue: its failures are reported but do not fail the target. The run
is named `MODULE_BUILD_wLANE_W_sSEED` (`test_width_default_w40_s1`), or
`MODULE_BUILD_sSEED` for Olivares-RPL and Olivares-MTL
(`test_rpl_traffic_rpl_s1`), which is what `ONLY` matches. `make coverage`
runs every line of every list but those of Olivares-MTL, the unit benches
included. Each run compiles the bound checkers of its own blocks.
