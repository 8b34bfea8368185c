# Olivares-RPL synthesis: gatesyn with tools/synth_rpl.tcl, ASAP7 RVT cells
# and the platform's RAM macros at the slow corner

ASAP7_MACRO_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_RPL_MACRO_LIBS = \
	$(ASAP7_MACRO_LIB_DIR)/fakeram7_256x256.lib \
	$(ASAP7_MACRO_LIB_DIR)/fakeram7_64x256.lib \
	$(ASAP7_MACRO_LIB_DIR)/fakeregfile_128x64.lib \
	$(ASAP7_MACRO_LIB_DIR)/fakeregfile_64x64.lib
SYNTH_RPL = gatesyn tools/synth_rpl.tcl
SYNTH_RPL_REPORT = python3 tools/synth_rpl_report.py
