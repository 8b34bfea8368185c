# Layout, equivalence and gate-level commands, included by tools.mk

# synthesis for layout: the same script, with its inner stages kept for
# eqcheck and four threads
PNR_SYNTH_THREADS ?= 4

# layout: the OpenROAD flow run on laypnr
LAYOUT = bash tools/layout.sh

# equivalence of a netlist with the RTL, by eqcheck. Olivares-RPL's
# synthesized netlist is proved with its CRC trees apart, and its routed
# netlist against the synthesized one register by register.
EQUIVALENCE = bash tools/equivalence.sh
EQUIVALENCE_RPL = EQUIVALENCE_BUDGET=7200 EQUIVALENCE_THREADS=4 EQUIVALENCE_BOXES=olv_rpl_crc bash tools/equivalence.sh
EQUIVALENCE_NETLISTS_RPL = EQUIVALENCE_BUDGET=7200 EQUIVALENCE_THREADS=4 bash tools/equivalence_netlists.sh

# gate-level runs on Poppy with the ASAP7 cell models
GATE_SIM = bash tools/gate_sim.sh

# RTL against the synthesized netlist on Poppy, every output of both ports in
# every cycle of one full-width pair test with width changes and L0s
GATE_COMPARE = bash tools/gate_compare.sh
COMPARE_TEST = test_l0s l0s_across_width_changes 3

# This file is included ahead of the Makefile's own rules, and a rule here
# would become the default goal, so the goal from before is put back.
pnr_default_goal := $(.DEFAULT_GOAL)

.PHONY: pnr-compare

pnr-compare: pnr-synth
	$(GATE_COMPARE) $(PNR_NETLIST) $(PNR_DIR)/compare $(COMPARE_TEST)

.DEFAULT_GOAL := $(pnr_default_goal)
