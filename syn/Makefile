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

.PHONY: synth gate-netlist

# Full-size timing by hierarchy. A flat netlist of the whole block does not
# fit the timer, and one synthesis of it takes hours, so every module below
# is synthesized as its own top and timed alone with the boundary budget of
# constraint.sdc. Its timing model then stands for it, as a black box, in the
# synthesis and timing of its parent. The top is synthesized at NUM_SC with
# all of them as black boxes and its units kept as hierarchy. The runs stop
# at the netlist, because the flow's database step flattens the design.
SYNTH_MODULES ?= mh_eq_mult mh_eq_sum mh_eq_sc mh_eq_adapt_delay mh_eq_adapt_error \
	mh_eq_adapt_stats mh_eq_adapt_control mh_eq_adapt_align mh_eq_adapt_tap mh_eq_adapt_coef \
	mh_eq_adapt_sc mh_eq_adapt_degen mh_fo_derotator mh_fo_detector mh_fo_loop mh_bps_lane \
	mh_bps_argmin mh_bps_sc mh_align_sc mh_wavg_sc mh_wavg_weights mh_slice_sc
# modules with a NUM_SC parameter
SYNTH_SIZED ?= mh_eq_adapt_degen mh_wavg_weights
# black boxes inside each module, whose models its timing needs
mh_eq_sc_PARTS = mh_eq_mult mh_eq_sum
mh_eq_adapt_coef_PARTS = mh_eq_adapt_tap
mh_eq_adapt_sc_PARTS = mh_eq_adapt_delay mh_eq_adapt_error mh_eq_adapt_stats mh_eq_adapt_control \
	mh_eq_adapt_align mh_eq_adapt_coef
mh_bps_sc_PARTS = mh_bps_lane mh_bps_argmin
$(DESIGN)_PARTS = $(filter-out $(mh_eq_sc_PARTS) $(mh_eq_adapt_coef_PARTS) $(mh_eq_adapt_sc_PARTS) \
	$(mh_bps_sc_PARTS),$(SYNTH_MODULES))
# units of the top that keep their own hierarchy for the report
SYNTH_UNITS ?= mh_eq mh_eq_adapt mh_fo mh_bps mh_align mh_wavg mh_slice mh_csr
SYNTH_JOBS ?= 3
# the longest runs start first, the top with them because it needs no model
SYNTH_FIRST = $(patsubst %,$(SYNTH_DIR)/%.v,mh_bps_lane mh_eq_adapt_delay mh_eq_adapt_coef mh_bps_sc)

SYNTH_DIR = $(BUILD)/flow
REPORT_DIR = $(BUILD)/reports
MODEL_DIR = $(BUILD)/models
SYNTH_SOURCES = $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(FILE_LIST) | sed 's|^rtl/|$(REPO_DIR)/rtl/|') \
	$(SYN_DIR)/config.mk $(SYN_DIR)/canonicalize.tcl $(SYN_DIR)/constraint.sdc
SYNTH_LIB_FILES = $(shell $(FLOW) DESIGN=$(DESIGN) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
COMMIT = $(shell git -C $(REPO_DIR) describe --always --dirty)

.SECONDEXPANSION:

synth:
	@mkdir -p $(SYNTH_DIR) $(REPORT_DIR) $(MODEL_DIR)
	$(MAKE) --no-print-directory -j $(SYNTH_JOBS) BUILD=$(BUILD) NUM_SC=$(NUM_SC) \
		$(SYNTH_DIR)/$(DESIGN).v $(SYNTH_FIRST) $(SYNTH_REPORTS)
	tclsh $(SYN_DIR)/report.tcl $(REPORT_DIR) $(DESIGN) "$(SYNTH_MODULES)" $(REPORT_DIR)/summary.txt \
		"$(DESIGN) at NUM_SC = $(NUM_SC) on $(COMMIT), slow corner, 2222 ps, timed by hierarchy"
	@cat $(REPORT_DIR)/summary.txt

# one flow run per module, started afresh so that no stale step is reused
SYNTH_NETLISTS = $(patsubst %,$(SYNTH_DIR)/%.v,$(SYNTH_MODULES) $(DESIGN))
SYNTH_REPORTS = $(patsubst %,$(REPORT_DIR)/%.rpt,$(SYNTH_MODULES) $(DESIGN))

# The size reaches the flow only as a parameter, which make does not track. The top and the
# sized modules therefore depend on a stamp named by the size, and making the stamp removes that
# of any other size, which also rebuilds them on a return to an earlier size.
SYNTH_SIZE_STAMP = $(SYNTH_DIR)/num_sc_$(NUM_SC)

$(SYNTH_SIZE_STAMP):
	@mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/num_sc_*
	touch $@

$(patsubst %,$(SYNTH_DIR)/%.v,$(DESIGN) $(SYNTH_SIZED)): $(SYNTH_SIZE_STAMP)

$(SYNTH_NETLISTS): $(SYNTH_DIR)/%.v: $(SYNTH_SOURCES)
	rm -rf $(SYNTH_DIR)/$*
	nice $(FLOW) WORK_HOME=$(SYNTH_DIR)/$* DESIGN=$* FILE_LIST=$(FILE_LIST) \
		TOP_PARAMS="$(if $(filter $*,$(DESIGN) $(SYNTH_SIZED)),NUM_SC $(NUM_SC))" \
		SYNTH_HIERARCHICAL=$(if $(filter $*,$(DESIGN)),1,0) \
		SYNTH_KEEP_MODULES="$(if $(filter $*,$(DESIGN)),$(SYNTH_UNITS))" \
		SYNTH_BLACKBOXES="$(filter-out $*,$(SYNTH_MODULES))" \
		$(SYNTH_DIR)/$*/results/asap7/$*/base/1_2_yosys.v > $(SYNTH_DIR)/$*.log 2>&1 \
		|| { tail -20 $(SYNTH_DIR)/$*.log; exit 1; }
	cp $(SYNTH_DIR)/$*/results/asap7/$*/base/1_2_yosys.v $@

# a module's report comes with its timing model
$(SYNTH_REPORTS): $(REPORT_DIR)/%.rpt: $(SYNTH_DIR)/%.v $$(addprefix $(REPORT_DIR)/,$$(addsuffix .rpt,$$($$*_PARTS))) \
		$(SYN_DIR)/sta.tcl $(SYN_DIR)/constraint.sdc
	rm -f $(REPORT_DIR)/$*.rpt $(MODEL_DIR)/$*.lib
	DESIGN=$* NETLIST=$(SYNTH_DIR)/$*.v MODELS="$($*_PARTS)" MODEL_DIR=$(MODEL_DIR) \
	SDC_FILE=$(SYN_DIR)/constraint.sdc STA_LIB_FILES="$(SYNTH_LIB_FILES)" \
	TIMING_REPORT=$(REPORT_DIR)/$*.rpt $(if $(filter $*,$(DESIGN)),,MODEL_FILE=$(MODEL_DIR)/$*.lib) \
		nice sta -no_splash -exit $(SYN_DIR)/sta.tcl > $(REPORT_DIR)/$*.log 2>&1 \
		|| { tail -20 $(REPORT_DIR)/$*.log; exit 1; }

# Gate-level netlist of the whole design, from the module runs of synth at this NUM_SC and
# the top, joined into one hierarchical file. A black box keeps the parameters of its RTL
# instance, which its own netlist does not have, so they are removed. Yosys checks that every
# black box has its netlist with the same port widths, which depend on NUM_SC in the sized
# modules, counts the cells and writes the simulation netlist, whose cells are the logic of
# their Liberty functions. The cell check compares those with the PDK's models. Each module
# is a hierarchical block for Verilator, so it is built once.
GATE_NETLIST = $(BUILD)/$(DESIGN)_gate.v
GATE_SIM_NETLIST = $(BUILD)/$(DESIGN)_gate_sim.v
GATE_REPORT = $(BUILD)/$(DESIGN)_gate_cells.txt
GATE_CONFIG = $(BUILD)/$(DESIGN)_gate.vlt

gate-netlist:
	@mkdir -p $(SYNTH_DIR) $(BUILD)/cells
	$(MAKE) --no-print-directory -j $(SYNTH_JOBS) BUILD=$(BUILD) NUM_SC=$(NUM_SC) \
		$(SYNTH_DIR)/$(DESIGN).v $(SYNTH_FIRST) $(SYNTH_NETLISTS)
	cat $(SYNTH_NETLISTS) | perl -0pe 's/(\n\s*(?:$(subst $(eval) ,|,$(SYNTH_MODULES)))) #\((?:[^()]|\([^()]*\))*\)/$$1/g' \
		> $(GATE_NETLIST)
	DESIGN=$(DESIGN) NETLIST=$(GATE_NETLIST) LIB_FILES="$(SYNTH_LIB_FILES)" REPORT=$(GATE_REPORT) \
	SIM_NETLIST=$(GATE_SIM_NETLIST) CELL_MODELS=$(BUILD)/cells/liberty.v \
		nice yosys -q -e "Resizing cell port" -l $(BUILD)/$(DESIGN)_gate.log -c $(SYN_DIR)/gate_netlist.tcl
	{ echo '`verilator_config'; for module in $(SYNTH_MODULES); do echo "hier_block -module \"$$module\""; done; } \
		> $(GATE_CONFIG)
	python3 $(SYN_DIR)/cell_check.py --liberty-models $(BUILD)/cells/liberty.v --report $(GATE_REPORT) \
		--work $(BUILD)/cells $(STDCELL_MODELS)
	@grep -A 3 "design hierarchy" $(GATE_REPORT) || true

include $(SYN_DIR)/pnr.mk
