BUILD ?= $(error BUILD must be given as an absolute path)
REPO_DIR := $(abspath ..)
SYN_DIR := $(CURDIR)

DESIGN ?= mh_cpr
NUM_SC ?= 8
FILE_LIST ?= $(REPO_DIR)/rtl/mh_cpr.f
NUM_CORES ?= 2

SHELL := bash
.SHELLFLAGS := -eo pipefail -c

FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_DIR)/config.mk NUM_CORES=$(NUM_CORES)

.PHONY: synth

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

include $(SYN_DIR)/pnr.mk
