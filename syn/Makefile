BUILD ?= $(error BUILD must be given as an absolute path)
REPO_DIR := $(abspath ..)
SYN_DIR := $(CURDIR)

DESIGN ?= mh_cpr
NUM_SC ?= 8
FILE_LIST ?= $(REPO_DIR)/rtl/mh_cpr.f
NUM_CORES ?= 2

# layout units as module:instance path in mh_cpr:NUM_SC
PNR_UNITS ?= \
	mh_csr:u_csr:1 \
	mh_fo:u_fo:1 \
	mh_eq_adapt_sc:u_eq_adapt.g_sc[0].u_sc:1 \
	mh_eq_sc:u_eq.g_sc[0].u_sc:1 \
	mh_bps_sc:u_bps.g_sc[0].u_sc:1 \
	mh_align_sc:u_align.g_sc[0].u_sc:1 \
	mh_wavg:u_wavg:2 \
	mh_slice_sc:u_slice.g_sc[0].u_sc:1
UNIT_PATH ?=
TOP_ARGS ?=
GATE_RESET_CYCLES ?= 16
GATE_CHECK_CYCLES ?= 500

SHELL := bash
.SHELLFLAGS := -eo pipefail -c

FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk NUM_CORES=$(NUM_CORES)
STDCELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACRO_MODELS = $(wildcard $(REPO_DIR)/rtl/mh_fakeregfile_*.sv)

.PHONY: synth pnr pnr-unit

# Full-size timing by hierarchy. Each module below is kept as its own
# hierarchy in synthesis and timed alone, bottom up, with the modules before
# it bound to their timing models. The top is then timed with all of them as
# models. A module timed alone gets the top's boundary delays as a budget,
# and the paths across its boundary are timed in the run of its parent.
# Without the keep list the flow flattens a module whose own logic is small.
# The flow stops at the netlist, because its database step flattens the
# design, which does not fit in memory at full size.
SYNTH_MODULES ?= mh_eq_mult mh_eq_sum mh_eq_sc mh_bps_argmin mh_bps_sc mh_fo_derotator mh_fo_detector \
	mh_align_sc mh_wavg_sc mh_slice_sc mh_eq_adapt_sc

SYNTH_DIR = $(BUILD)/flow
SYNTH_RUN = $(FLOW) WORK_HOME=$(SYNTH_DIR) DESIGN=$(DESIGN) NUM_SC=$(NUM_SC) \
	FILE_LIST=$(FILE_LIST) TOP_PARAMS="NUM_SC $(NUM_SC)" SYNTH_KEEP_MODULES="$(SYNTH_MODULES)"
SYNTH_NETLIST = $(SYNTH_DIR)/results/asap7/$(DESIGN)/base/1_2_yosys.v
STA_RUN = NETLIST=$(SYNTH_NETLIST) SDC_FILE=$(SYN_DIR)/constraint.sdc MODEL_DIR=$(BUILD)/models \
	STA_LIB_FILES="$$($(SYNTH_RUN) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	nice sta -no_splash -exit $(SYN_DIR)/sta.tcl

synth:
	@mkdir -p $(BUILD)/reports $(BUILD)/models
	rm -f $(BUILD)/reports/*.rpt $(BUILD)/models/*.lib
	$(SYNTH_RUN) $(SYNTH_NETLIST)
	cp $(SYNTH_DIR)/reports/asap7/$(DESIGN)/base/synth_stat.txt $(BUILD)/reports/synth_stat.txt
	models=""; \
	for module in $(SYNTH_MODULES); do \
		echo "sta: $$module"; \
		DESIGN=$$module MODELS="$$models" TIMING_REPORT=$(BUILD)/reports/$$module.rpt \
		MODEL_FILE=$(BUILD)/models/$$module.lib \
		$(STA_RUN) > $(BUILD)/reports/$$module.log 2>&1 || { tail -5 $(BUILD)/reports/$$module.log; exit 1; }; \
		models="$$models $$module"; \
	done
	echo "sta: $(DESIGN)"
	DESIGN=$(DESIGN) MODELS="$(SYNTH_MODULES)" TIMING_REPORT=$(BUILD)/reports/$(DESIGN).rpt \
	$(STA_RUN) > $(BUILD)/reports/$(DESIGN).log 2>&1 || { tail -5 $(BUILD)/reports/$(DESIGN).log; exit 1; }
	tclsh $(SYN_DIR)/report.tcl $(BUILD)/reports $(DESIGN) "$(SYNTH_MODULES)" $(BUILD)/reports/summary.txt \
		"$(DESIGN) at NUM_SC = $(NUM_SC), slow corner, 2222 ps, timed by hierarchy"
	@cat $(BUILD)/reports/summary.txt

# unit by unit layout
pnr:
	@for unit in $(PNR_UNITS); do \
		IFS=: read -r design path num_sc <<< "$$unit"; \
		$(MAKE) --no-print-directory pnr-unit BUILD=$(BUILD) \
			DESIGN=$$design UNIT_PATH="$$path" NUM_SC=$$num_sc || exit 1; \
	done

UNIT_DIR = $(BUILD)/$(DESIGN)
UNIT_RUN = $(FLOW) WORK_HOME=$(UNIT_DIR) DESIGN=$(DESIGN) FILE_LIST=$(UNIT_DIR)/unit.f TOP_PARAMS=
UNIT_RESULTS = $(UNIT_DIR)/results/asap7/$(DESIGN)/base

pnr-unit:
	@mkdir -p $(UNIT_DIR)/gate $(UNIT_DIR)/elaborated
	DESIGN=$(DESIGN) UNIT_PATH="$(UNIT_PATH)" NUM_SC=$(NUM_SC) TOP_ARGS="$(TOP_ARGS)" \
	FILE_LIST=$(FILE_LIST) REPO_DIR=$(REPO_DIR) UNIT_DIR=$(UNIT_DIR)/elaborated \
	yosys -q -l $(UNIT_DIR)/unit.log -c $(SYN_DIR)/unit.tcl
	# copy only what changed, so an unchanged unit does not restart its layout
	for file in unit.v reference.v reference.json; do \
		cmp -s $(UNIT_DIR)/elaborated/$$file $(UNIT_DIR)/$$file || cp $(UNIT_DIR)/elaborated/$$file $(UNIT_DIR)/$$file; \
	done
	echo $(UNIT_DIR)/unit.v > $(UNIT_DIR)/unit.f
	$(UNIT_RUN) finish
	$(UNIT_RUN) run RUN_SCRIPT=$(SYN_DIR)/signoff.tcl RUN_LOG_NAME_STEM=signoff
	tclsh $(SYN_DIR)/gate_tb.tcl $(UNIT_DIR)/reference.json $(DESIGN) $(UNIT_DIR)/gate/gate_tb.v \
		$(GATE_RESET_CYCLES) $(GATE_CHECK_CYCLES)
	iverilog -g2012 -o $(UNIT_DIR)/gate/gate_tb.vvp $(UNIT_DIR)/gate/gate_tb.v \
		$(UNIT_RESULTS)/1_2_yosys.v $(UNIT_DIR)/reference.v $(STDCELL_MODELS) $(MACRO_MODELS)
	vvp -n $(UNIT_DIR)/gate/gate_tb.vvp | tee $(UNIT_DIR)/gate/gate.log
	grep -q "^gate check: pass" $(UNIT_DIR)/gate/gate.log
