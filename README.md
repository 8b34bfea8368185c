# Olivares-LPM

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

## Features

What has been run and passes today:

- APB3 register file with every register of the interface specification
  (section Registers), interrupt status and enable, 16-bit saturating error
  counters and 32-bit residency counters, tested in its own bench
  (`dv/unit/regs`) on all four shipped builds.
- A C header for software, `sw/olv_lpm_regs.h`, whose offsets and reset
  values that bench reads back through APB.

The link itself (training, width change, L0s, L1) is being brought up and is
not yet claimed here.

## Results

Synthesis of the default build for ASAP7 (RVT cells, slow corner, 3,125 ps),
measured by `make synth`:

| Item | Measured | Target |
|---|---|---|
| Default build | 26,454 cells, 8,935 flops | under 30,000 cells |
| Control units (regs, activity, power, width, retrain) | 4,171 cells, 754 flops | under 6,000 cells and 900 flops |
| Register file with its counters | 2,048 cells, 435 flops | |
| Worst setup slack | +449 ps | 0 ps or more |

These figures change with every RTL change; `build/synth/summary.txt` holds
the latest run.

## Builds

| Build | File list | Top parameters |
|---|---|---|
| default | `rtl/olv_lpm.f` | every option in |
| without L0s | `rtl/olv_lpm_no_l0s.f` | `HAS_L0S=0` |
| without x2 | `rtl/olv_lpm_no_x2.f` | `HAS_X2=0` |
| without residency counters | `rtl/olv_lpm_no_res.f` | `HAS_RESIDENCY=0` |

Each file list names every RTL file, with paths from the repository root, and
sets its build's top parameter with `-G`, which the lint tools, the simulator
and synthesis all take. Read a list with `-f` from the repository root.

## Running the checks

```
make lint elab test
```

- `make lint` runs Verilator (`--lint-only -Wall`) and slang on each build.
  Waivers, each with its reason, are in `rtl/olv_lpm_lint.vlt`.
- `make elab` has synthesis read each build and refuse latches, combinational
  loops, undriven and multiply driven nets.
- `make test` runs every line of `dv/tests.list` and of each
  `dv/unit/*/tests.list` on the simulator in parallel, with the bound
  checkers of `dv/checkers` compiled in, and ends with one line
  `N passed, N failed`.
- `make synth` synthesizes the default build for ASAP7 at 3,125 ps at the
  slow corner and writes cells and flops per unit and the worst setup slack
  to `build/synth/summary.txt`.
- `make coverage` runs the top-level tests on Verilator with line coverage
  and reports line and branch coverage of each RTL file against 90 %.
  Exclusions, each with its reason, go in `dv/coverage_exclusions.txt`.
- `make model` runs the Murphi protocol models.

`TOP=olv_lpm_regs` (or another unit) runs `lint` and `elab` on that unit
alone. Every output goes under `build/` (`BUILD=dir` moves it).

Python 3.11 with cocotb 2.1.0 and cocotbext-apb 1.1.0 is needed for the
tests; `.ci/run` installs them. The tools behind the simulator and synthesis,
their versions and how they are called are described in `tools/README.rst`.

## Test lists

A line of `dv/tests.list` or `dv/unit/NAME/tests.list` reads

```
MODULE  TOP  LANE_W  BUILD  SEED  [known]
```

where `BUILD` is `default`, `no_l0s`, `no_x2` or `no_residency`, or two of
them as `A/B` for the two ports of the pair testbench. A unit bench folder
holds its cocotb module, the list and any HDL wrapper it needs. The run gets
the top parameters that its top declares, and the environment variables
`OLV_SEED`, `OLV_LANE_W` and `OLV_BUILD`. A line marked `known` is a listed
known issue: its failures are reported but do not fail the target.
