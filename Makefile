# ============================================================================
# Makefile : lint, test, coverage, formal, mutant, target and sign-off runs
# ============================================================================
BUILD    ?= build
JOBS     ?= $(shell nproc)
PYTHON   ?= python3
export TMPDIR ?= /tmp
export PDK_ROOT ?= /opt/pdk
export FLOW_HOME ?= /opt/orfs/flow

SIM_F    := rtl/nvu_top.f
IHP_F    := rtl/nvu_top_ihp.f

.PHONY: all ci lint test coverage elab formal mutants target synth pnr netlist clean

all: lint test elab

ci:
	bash dv/ci.sh

# ----------------------------------------------------------------------------
# Lint, every shipped build
# ----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -Irtl/include -f $(SIM_F) --top-module nvu_top
	verilator --lint-only -Wall -Irtl/include syn/ihp_waivers.vlt -f $(IHP_F) -f syn/ihp_models.f --top-module nvu_top
	slang -q -Irtl/include -f $(SIM_F) --top nvu_top
	slang -q -Irtl/include -f $(IHP_F) -f syn/ihp_models.f --top nvu_top
	$(PYTHON) sw/gen_regs_h.py --check

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS)

# Accuracy targets over 400 frames and the per-mode figures, outside CI
target:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/target --jobs $(JOBS) --list dv/tests/target.list

# Line, branch and cover points from the data that the last test run wrote
coverage:
	$(PYTHON) dv/coverage.py --build $(BUILD)/test --out $(BUILD)/coverage

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
formal:
	mkdir -p $(BUILD)/formal
	for proof in dv/formal/*/*.sby; do \
	  name=$$(basename $$proof .sby); \
	  sby -f -d $(BUILD)/formal/$$name $$proof || exit 1; \
	done

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# Copies reuse the unchanged objects of the test run
mutants:
	$(PYTHON) dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) --reference $(BUILD)/test

# ----------------------------------------------------------------------------
# Synthesis and pre-placement timing, outside CI
# ----------------------------------------------------------------------------
SYN_DIR ?= $(if $(filter /%,$(BUILD)),$(BUILD)/synth,/tmp/nvu_synth)
SYN_OUT := $(SYN_DIR)/results/ihp-sg13g2/nvu/base

synth:
	mkdir -p $(SYN_DIR)
	cd $(SYN_DIR) && env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_HIERARCHICAL=1 synth
	DESIGN_NAME=nvu_top NVU_NETLIST=$(SYN_OUT)/1_2_yosys.v NVU_SDC=$(CURDIR)/syn/constraints.sdc \
	  NVU_PLATFORM_DIR=$(FLOW_HOME)/platforms/ihp-sg13g2 \
	  NVU_SRAM_DIR=$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib \
	  openroad -no_splash -exit syn/sta.tcl > $(SYN_DIR)/synth_report.txt; \
	  status=$$?; grep -v '^\[INFO' $(SYN_DIR)/synth_report.txt; exit $$status

# ----------------------------------------------------------------------------
# Layout unit by unit, outside CI
# ----------------------------------------------------------------------------
PNR_DIR   ?= $(if $(filter /%,$(BUILD)),$(BUILD)/pnr,/tmp/nvu_pnr)
# Largest first, so the parallel runs end together. nvu_fp, nvu_cfo and nvu_sfd by their
# sub-modules and their own logic, and the own logic of nvu_top.
PNR_UNITS ?= nvu_cir nvu_dem nvu_sfd_proj nvu_sts nvu_rfe nvu_acq nvu_fp_refine nvu_sfd_det \
             nvu_cfo_res nvu_cfo_fit nvu_top_own nvu_fp_search nvu_fp_own nvu_cfo_loop nvu_fp_refer \
             nvu_fp_chain nvu_fp_sts_search nvu_cfo_term nvu_host nvu_sfd_soft nvu_sfd_ctrl \
             nvu_fp_trust nvu_seq nvu_cfo_drift nvu_tx nvu_sfd_own nvu_cfo_own nvu_sfd_win \
             nvu_sfd_rec nvu_sfd_lead nvu_cfo_time
PNR_JOBS  ?= $(shell n=$$(nproc); echo $$(( (n + 2) / 3 )))
PNR_CORES ?= $(shell n=$$(( $$(nproc) / $(PNR_JOBS) )); echo $$(( n > 0 ? n : 1 )))

# The runs go on past a failed one, and the report reads every folder. The flow status is kept
# in a file, because a failed recipe line would stop make before the report.
pnr:
	mkdir -p $(PNR_DIR)
	rm -f $(PNR_DIR)/flow_failed
	$(MAKE) -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || touch $(PNR_DIR)/flow_failed
	$(PYTHON) syn/pnr_report.py --out $(PNR_DIR)/layout.rst $(addprefix $(PNR_DIR)/,$(PNR_UNITS))
	test ! -e $(PNR_DIR)/flow_failed

# Units with a reduced size in config.mk run at that size
PNR_FLOW = env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NVU_TOP=$* NVU_REDUCED=1

# The commit goes into the folder only once the flow has finished, so an unfinished run has none.
# Every run starts from an empty folder, because the flow's make rules do not see a changed
# variable of config.mk and would keep the results of an earlier run under the new commit.
pnr-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	git describe --always --dirty > $(PNR_DIR)/$*/commit.start
	cd $(PNR_DIR)/$* && $(PNR_FLOW) -s print-VERILOG_TOP_PARAMS > size
	cd $(PNR_DIR)/$* && $(PNR_FLOW) -s print-DESIGN_NAME print-SYNTH_BLACKBOXES > top
	cd $(PNR_DIR)/$* && $(PNR_FLOW) NUM_CORES=$(PNR_CORES) finish
	mv $(PNR_DIR)/$*/commit.start $(PNR_DIR)/$*/commit

# ----------------------------------------------------------------------------
# Unit netlists in a top-level test and from X, outside CI
# ----------------------------------------------------------------------------
NET_DIR      ?= $(if $(filter /%,$(BUILD)),$(BUILD)/netlist,/tmp/nvu_netlist)
NVU_NET_FROM ?=

# With NVU_NET_FROM set to the netlist of make synth, the units are taken from it
netlist:
	NVU_NET_FROM='$(NVU_NET_FROM)' sh syn/netlist.sh $(NET_DIR)

clean:
	rm -rf $(BUILD)
