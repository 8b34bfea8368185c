# Olivares-LPM, Olivares-RPL and Olivares-MTL build, lint and test targets

BUILD ?= build
JOBS ?= $(shell nproc)
TOP ?= olv_lpm

include tools/tools.mk

# shipped builds and their file lists
BUILDS = default no_l0s no_x2 no_res
FILE_LIST_default = rtl/olv_lpm.f
FILE_LIST_no_l0s = rtl/olv_lpm_no_l0s.f
FILE_LIST_no_x2 = rtl/olv_lpm_no_x2.f
FILE_LIST_no_res = rtl/olv_lpm_no_res.f

# Olivares-RPL: the shipped build and five test builds
RPL_BUILDS = rpl rpl_vc1 rpl_vc3 rpl_vc4 rpl_small rpl_rx256
FILE_LIST_rpl = rtl/olv_rpl.f
FILE_LIST_rpl_vc1 = rtl/olv_rpl_vc1.f
FILE_LIST_rpl_vc3 = rtl/olv_rpl_vc3.f
FILE_LIST_rpl_vc4 = rtl/olv_rpl_vc4.f
FILE_LIST_rpl_small = rtl/olv_rpl_small.f
FILE_LIST_rpl_rx256 = rtl/olv_rpl_rx256.f

# Olivares-MTL: the shipped build and the small test build
MTL_BUILDS = mtl mtl_small
FILE_LIST_mtl = rtl/olv_mtl.f
FILE_LIST_mtl_small = rtl/olv_mtl_small.f

BLOCK_OF = $(if $(filter rpl%,$(1)),rpl,$(if $(filter mtl%,$(1)),mtl,lpm))
BLOCK_TOP = olv_$(call BLOCK_OF,$(1))
LINT_WAIVERS = rtl/olv_$(call BLOCK_OF,$(1))_lint.vlt

# A unit named by TOP is checked alone in its block's default build,
# because the build parameters belong to the block's top.
ifeq ($(TOP),olv_lpm)
CHECK_BUILDS = $(BUILDS) $(RPL_BUILDS) $(MTL_BUILDS)
CHECK_TOP = $(call BLOCK_TOP,$(1))
else ifneq ($(filter olv_rpl%,$(TOP)),)
CHECK_BUILDS = rpl
CHECK_TOP = $(TOP)
else ifneq ($(filter olv_mtl%,$(TOP)),)
CHECK_BUILDS = mtl
CHECK_TOP = $(TOP)
else
CHECK_BUILDS = default
CHECK_TOP = $(TOP)
endif

# the shipped builds that synthesis reads in the elaboration check
ELAB_BUILDS = $(filter-out rpl_vc1 rpl_vc3 rpl_vc4 rpl_small rpl_rx256,$(CHECK_BUILDS))

.PHONY: all lint elab test coverage synth model model-ablate mutants formal clean
ALL_BUILDS = $(BUILDS) $(RPL_BUILDS) $(MTL_BUILDS)
.PHONY: $(addprefix lint-,$(ALL_BUILDS)) $(addprefix elab-,$(ALL_BUILDS)) lint-format

all: lint elab test

# lint: Verilator and slang on every shipped build and the Olivares-RPL and
# Olivares-MTL test builds, and the formatter's check of every RTL and
# synthesis view
lint: $(addprefix lint-,$(CHECK_BUILDS)) lint-format

$(addprefix lint-,$(ALL_BUILDS)): lint-%:
	verilator --lint-only -Wall $(call LINT_WAIVERS,$*) -f $(FILE_LIST_$*) --top-module $(call CHECK_TOP,$*)
	slang --quiet -Werror -f $(FILE_LIST_$*) --top $(call CHECK_TOP,$*)

# A file that the formatter would change is listed, and fails the target.
FORMAT_FILES = $(wildcard rtl/*.v rtl/*.vh syn/*.v)

lint-format:
	@failed=0; for file in $(FORMAT_FILES); do \
		verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file"; failed=1; }; \
	done; \
	[ $$failed = 0 ] && echo "formatted: $(words $(FORMAT_FILES)) files"

# elab: synthesis reads each shipped build and refuses latches, loops,
# undriven and multiply driven nets
elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(ELAB_CHECK) --top $(call CHECK_TOP,$*) -f $(FILE_LIST_$*)

elab-rpl:
	$(ELAB_CHECK_RPL) --top $(call CHECK_TOP,rpl) -f $(FILE_LIST_rpl)

$(addprefix elab-,$(MTL_BUILDS)): elab-%:
	$(ELAB_CHECK_MTL) --top $(call CHECK_TOP,$*) -f $(FILE_LIST_$*)

# test: every run of dv/tests.list and dv/unit/*/tests.list, on the simulator
# or with SIM=verilator on Verilator (ONLY=REGEX keeps the runs whose name
# matches, WAVES=1 writes waves.fst in each run folder on Verilator)
SIM ?= simulator

test:
	python3 dv/regress.py --out $(BUILD)/test --jobs $(JOBS) --sim $(SIM) --command "$(SIM_COCOTB)" \
		--only "$(ONLY)" $(if $(WAVES),--waves)

# coverage: the same runs on Verilator with line, branch and cover-point
# coverage, against 90 % of lines and of branches
coverage:
	python3 dv/regress.py --out $(BUILD)/coverage --jobs $(JOBS) --sim verilator --coverage --only "$(ONLY)"

# synth: the default build for ASAP7 at 3,125 ps, slow corner
SYNTH_DIR = $(BUILD)/synth

synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH) $(FILE_LIST_default) syn/olv_lpm.sdc $(SYNTH_DIR) $(SYNTH_THREADS) $(TOP) $(SYNTH_LIBS) \
		> $(SYNTH_DIR)/synth.log 2>&1 || (tail -20 $(SYNTH_DIR)/synth.log; exit 1)
	$(SYNTH_REPORT) $(SYNTH_DIR)

# synth-rpl: the Olivares-RPL default build for ASAP7 at 3,125 ps, slow
# corner, with its RAMs as macros; synth-rpl-tx and synth-rpl-rx take the
# transmit and receive paths alone
SYNTH_RPL_TOP_rpl = olv_rpl
SYNTH_RPL_TOP_rpl_tx = olv_rpl_tx
SYNTH_RPL_TOP_rpl_rx = olv_rpl_rx_path

.PHONY: synth-rpl synth-rpl-tx synth-rpl-rx

synth-rpl synth-rpl-tx synth-rpl-rx: synth-%:
	rm -rf $(BUILD)/synth_$(subst -,_,$*)
	mkdir -p $(BUILD)/synth_$(subst -,_,$*)
	$(SYNTH_RPL) $(FILE_LIST_rpl) syn/olv_rpl.sdc $(BUILD)/synth_$(subst -,_,$*) $(SYNTH_THREADS) \
		$(SYNTH_RPL_TOP_$(subst -,_,$*)) $(SYNTH_LIBS) $(SYNTH_RPL_MACRO_LIBS) \
		> $(BUILD)/synth_$(subst -,_,$*)/synth.log 2>&1 || (tail -20 $(BUILD)/synth_$(subst -,_,$*)/synth.log; exit 1)
	$(SYNTH_RPL_REPORT) $(BUILD)/synth_$(subst -,_,$*) $(SYNTH_RPL_TOP_$(subst -,_,$*))

# synth-mtl: the Olivares-MTL default build for ASAP7 at 3,125 ps, slow
# corner, each unit kept as a module; synth-mtl-req and the like take one
# unit alone
MTL_UNITS = regs req tx rx hazard cpl
SYNTH_MTL_TOP_mtl = olv_mtl
$(foreach unit,$(MTL_UNITS),$(eval SYNTH_MTL_TOP_mtl_$(unit) = olv_mtl_$(unit)))

.PHONY: synth-mtl $(addprefix synth-mtl-,$(MTL_UNITS))

synth-mtl $(addprefix synth-mtl-,$(MTL_UNITS)): synth-%:
	rm -rf $(BUILD)/synth_$(subst -,_,$*)
	mkdir -p $(BUILD)/synth_$(subst -,_,$*)
	$(SYNTH_MTL) "$(FILE_LIST_mtl)" syn/olv_mtl.sdc $(BUILD)/synth_$(subst -,_,$*) $(SYNTH_THREADS) \
		$(SYNTH_MTL_TOP_$(subst -,_,$*)) $(SYNTH_LIBS) \
		> $(BUILD)/synth_$(subst -,_,$*)/synth.log 2>&1 || (tail -20 $(BUILD)/synth_$(subst -,_,$*)/synth.log; exit 1)
	$(SYNTH_MTL_REPORT) $(BUILD)/synth_$(subst -,_,$*) $(SYNTH_MTL_TOP_$(subst -,_,$*))

# synth-port: one port, Olivares-MTL over Olivares-RPL over Olivares-LPM
# joined by name in syn/olv_port.v, with the RPL's RAMs as macros. Besides
# the units, the summary gives the paths that cross between the blocks.
SYNTH_PORT_DIR = $(BUILD)/synth_port

.PHONY: synth-port

synth-port:
	rm -rf $(SYNTH_PORT_DIR)
	mkdir -p $(SYNTH_PORT_DIR)
	$(SYNTH_MTL) "$(FILE_LIST_mtl) $(FILE_LIST_rpl) $(FILE_LIST_default)" syn/olv_port.sdc $(SYNTH_PORT_DIR) \
		$(SYNTH_THREADS) olv_port $(SYNTH_LIBS) $(SYNTH_RPL_MACRO_LIBS) \
		> $(SYNTH_PORT_DIR)/synth.log 2>&1 || (tail -20 $(SYNTH_PORT_DIR)/synth.log; exit 1)
	$(SYNTH_MTL_REPORT) $(SYNTH_PORT_DIR) olv_port

# pnr: the Olivares-LPM default build through synthesis and layout at both
# corners, then the sign-off summary, equivalence of the routed netlist with
# the RTL, one pair test on the synthesized netlist, and the reset check from
# an unknown start on the synthesized and the routed netlist, and beside them
# the Olivares-RPL steps of pnr-rpl. Every check runs even when another
# fails, and the target fails if any does.
PNR_DIR = $(BUILD)/pnr
PNR_NETLIST = $(PNR_DIR)/synth/olv_lpm_synth.v
PNR_ROUTED = $(PNR_DIR)/layout/results/asap7/olv_lpm/base/6_final.v
GATE_TEST = test_width 'upshift_lock_and_skew/start=2$$' 4

.PHONY: pnr pnr-synth pnr-layout pnr-signoff pnr-equivalence pnr-gate pnr-xstart

pnr:
	$(MAKE) --no-print-directory -k pnr-signoff pnr-equivalence pnr-gate pnr-compare pnr-xstart \
		pnr-rpl-signoff pnr-rpl-equivalence pnr-rpl-gate pnr-rpl-xstart

pnr-synth:
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth
	SYNTH_STAGES=$(abspath $(PNR_DIR)/synth/stages) \
		$(SYNTH) $(FILE_LIST_default) syn/olv_lpm.sdc $(PNR_DIR)/synth $(PNR_SYNTH_THREADS) olv_lpm $(SYNTH_LIBS) \
		> $(PNR_DIR)/synth/synth.log 2>&1 || (tail -20 $(PNR_DIR)/synth/synth.log; exit 1)
	$(SYNTH_REPORT) $(PNR_DIR)/synth

pnr-layout: pnr-synth
	$(LAYOUT) $(PNR_NETLIST) syn/config.mk $(PNR_DIR)/layout

pnr-signoff: pnr-layout
	python3 syn/layout_summary.py $(PNR_DIR)/layout olv_lpm

pnr-equivalence: pnr-layout
	$(EQUIVALENCE) olv_lpm $(FILE_LIST_default) $(PNR_ROUTED) $(PNR_DIR)/synth/stages $(PNR_DIR)/equivalence $(SYNTH_LIBS)

pnr-gate: pnr-synth
	$(GATE_SIM) pair $(PNR_NETLIST) $(PNR_DIR)/gate $(GATE_TEST)

pnr-xstart: pnr-layout
	$(GATE_SIM) xstart $(PNR_NETLIST) $(PNR_DIR)/xstart_synth
	$(GATE_SIM) xstart $(PNR_ROUTED) $(PNR_DIR)/xstart_routed

# pnr-rpl: the Olivares-RPL shipped build through synthesis with its RAMs as
# macros, layout at both corners, the sign-off summary, equivalence of the
# synthesized netlist with the macro-mapped RTL and of the routed netlist
# with the synthesized one, then at gate level with the RAM macro models one
# pair test with corrupt and dropped flits on two synthesized netlists, and
# the reset check from unknown flops on the synthesized and the routed
# netlist
PNR_RPL_DIR = $(BUILD)/pnr_rpl
PNR_RPL_NETLIST = $(PNR_RPL_DIR)/synth/olv_rpl_synth.v
PNR_RPL_ROUTED = $(PNR_RPL_DIR)/layout/results/asap7/olv_rpl/base/6_final.v

.PHONY: pnr-rpl pnr-rpl-synth pnr-rpl-layout pnr-rpl-signoff pnr-rpl-equivalence pnr-rpl-gate pnr-rpl-xstart

pnr-rpl:
	$(MAKE) --no-print-directory -k pnr-rpl-signoff pnr-rpl-equivalence pnr-rpl-gate pnr-rpl-xstart

pnr-rpl-synth:
	rm -rf $(PNR_RPL_DIR)
	mkdir -p $(PNR_RPL_DIR)/synth
	SYNTH_STAGES=$(abspath $(PNR_RPL_DIR)/synth/stages) \
		$(SYNTH_RPL) $(FILE_LIST_rpl) syn/olv_rpl.sdc $(PNR_RPL_DIR)/synth $(PNR_SYNTH_THREADS) olv_rpl \
		$(SYNTH_LIBS) $(SYNTH_RPL_MACRO_LIBS) \
		> $(PNR_RPL_DIR)/synth/synth.log 2>&1 || (tail -20 $(PNR_RPL_DIR)/synth/synth.log; exit 1)
	$(SYNTH_RPL_REPORT) $(PNR_RPL_DIR)/synth olv_rpl

pnr-rpl-layout: pnr-rpl-synth
	$(LAYOUT) $(PNR_RPL_NETLIST) syn/olv_rpl_config.mk $(PNR_RPL_DIR)/layout

pnr-rpl-signoff: pnr-rpl-layout
	python3 syn/layout_summary.py $(PNR_RPL_DIR)/layout olv_rpl

pnr-rpl-equivalence: pnr-rpl-layout
	$(EQUIVALENCE_RPL) olv_rpl $(FILE_LIST_rpl) $(PNR_RPL_NETLIST) $(PNR_RPL_DIR)/synth/stages $(PNR_RPL_DIR)/equivalence \
		$(SYNTH_LIBS) $(SYNTH_RPL_MACRO_LIBS)
	$(EQUIVALENCE_NETLISTS_RPL) olv_rpl $(PNR_RPL_NETLIST) $(PNR_RPL_ROUTED) $(PNR_RPL_DIR)/equivalence_routed \
		$(SYNTH_LIBS) $(SYNTH_RPL_MACRO_LIBS)

RPL_GATE_TEST = test_rpl_perf 'corrupt_recovery$$' 1

pnr-rpl-gate: pnr-rpl-synth
	$(GATE_SIM) rpl-pair $(PNR_RPL_NETLIST) $(PNR_RPL_DIR)/gate $(RPL_GATE_TEST)

pnr-rpl-xstart: pnr-rpl-layout
	$(GATE_SIM) rpl-xstart $(PNR_RPL_NETLIST) $(PNR_RPL_DIR)/xstart_synth
	$(GATE_SIM) rpl-xstart $(PNR_RPL_ROUTED) $(PNR_RPL_DIR)/xstart_routed

model:
	$(MAKE) -C model

# model-ablate: each protection rule of the Olivares-RPL model taken out of
# a copy, which must then fail as listed (outside CI)
model-ablate:
	$(MAKE) -C model ablate

# mutants: every planted fault of dv/mutants/mutants.tsv, each on a copy of
# the committed project, run against its named test
mutants:
	python3 dv/mutants/run.py --out $(BUILD)/mutants --jobs $(JOBS)

# formal: the proofs of dv/formal, in parallel, one line per proof
formal:
	python3 dv/formal/run.py --out $(BUILD)/formal --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
