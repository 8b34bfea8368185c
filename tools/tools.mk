# Simulator and synthesis commands, included by the top-level Makefile

# simulator: Poppy, one cocotb run folder at a time
SIM_COCOTB = bash tools/sim_cocotb.sh

# design-rule read of the whole design by gatesyn; the clock-gate wrapper is
# a black box there because its latch is the intended cell
ELAB_CHECK = gatesyn lint --rules chip --no-latches --blackbox olv_lpm_clock_gate
ELAB_CHECK_RPL = gatesyn lint --rules chip --no-latches --blackbox olv_rpl_clock_gate
ELAB_CHECK_MTL = gatesyn lint --rules chip --no-latches --blackbox olv_mtl_clock_gate

# synthesis: gatesyn with tools/synth.tcl, ASAP7 RVT cells at the slow corner
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_THREADS ?= 8
SYNTH = gatesyn tools/synth.tcl
SYNTH_REPORT = python3 tools/synth_report.py

include tools/pnr.mk

# Olivares-RPL synthesis
include tools/synth_rpl.mk

# Olivares-MTL and the stacked port, by the same script and summary
SYNTH_MTL = $(SYNTH_RPL)
SYNTH_MTL_REPORT = $(SYNTH_RPL_REPORT)
