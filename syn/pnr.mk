# layout units as top:NUM_SC, with - for a top without the parameter
PNR_UNITS ?= \
	mh_csr_layout:1 \
	mh_eq_mult:- \
	mh_eq_sum:- \
	mh_bps_lane:- \
	mh_fo_loop:- \
	mh_fo_angle:- \
	mh_eq_adapt_delay:- \
	mh_eq_adapt_error:- \
	mh_eq_adapt_stats:- \
	mh_eq_adapt_control:- \
	mh_eq_adapt_align:- \
	mh_eq_adapt_tap:- \
	mh_fo_derotator:- \
	mh_fo_detector:- \
	mh_wavg_layout:2 \
	mh_slice_sc:- \
	mh_align_sc:-
UNIT_NUM_SC ?= -
GATE_RESET_CYCLES ?= 16
GATE_CHECK_CYCLES ?= 2000
# outputs read from a memory without reset, which the gate-level check lets stay x until written
mh_align_sc_MEMORY_OUTPUTS = out_tag out_data
mh_eq_adapt_delay_MEMORY_OUTPUTS = window

STDCELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACRO_MODELS = $(wildcard $(REPO_DIR)/rtl/macros/*.sv)

# a unit's size is part of its folder name, because the flow does not rebuild on a changed parameter
UNIT_DIR = $(BUILD)/$(DESIGN)$(if $(filter-out -,$(UNIT_NUM_SC)),_$(UNIT_NUM_SC))
UNIT_PARAMS = $(if $(filter-out -,$(UNIT_NUM_SC)),NUM_SC $(UNIT_NUM_SC))
UNIT_RUN = $(FLOW) WORK_HOME=$(UNIT_DIR) DESIGN=$(DESIGN) FILE_LIST=$(UNIT_DIR)/unit.f \
	TOP_PARAMS="$(UNIT_PARAMS)"
UNIT_RESULTS = $(UNIT_DIR)/results/asap7/$(DESIGN)/base

.PHONY: pnr pnr-unit pnr-synth pnr-gate pnr-summary

# every unit is laid out before the summary judges them all
pnr:
	@for unit in $(PNR_UNITS); do \
		IFS=: read -r design num_sc <<< "$$unit"; \
		$(MAKE) --no-print-directory pnr-unit BUILD=$(BUILD) DESIGN=$$design UNIT_NUM_SC=$$num_sc \
			|| echo "pnr: $$design did not finish"; \
	done
	$(MAKE) --no-print-directory pnr-summary BUILD=$(BUILD)

pnr-summary:
	python3 $(SYN_DIR)/pnr_summary.py $(BUILD) $(subst :,_,$(subst :-,,$(PNR_UNITS)))

# the unit's own file list, with its layout wrapper where it has one
$(UNIT_DIR)/unit.f: $(REPO_DIR)/rtl/mh_cpr.f $(wildcard $(SYN_DIR)/units/$(DESIGN).sv) FORCE
	@mkdir -p $(UNIT_DIR)
	{ cat $(REPO_DIR)/rtl/mh_cpr.f; $(if $(wildcard $(SYN_DIR)/units/$(DESIGN).sv),echo $(SYN_DIR)/units/$(DESIGN).sv;) } > $@.new
	cmp -s $@.new $@ || mv $@.new $@
	rm -f $@.new

.PHONY: FORCE
FORCE:

pnr-synth: $(UNIT_DIR)/unit.f
	nice $(UNIT_RUN) synth

pnr-unit: $(UNIT_DIR)/unit.f
	DESIGN=$(DESIGN) UNIT_NUM_SC=$(UNIT_NUM_SC) FILE_LIST=$(UNIT_DIR)/unit.f REPO_DIR=$(REPO_DIR) \
	UNIT_DIR=$(UNIT_DIR) yosys -q -l $(UNIT_DIR)/reference.log -c $(SYN_DIR)/unit.tcl
	nice $(UNIT_RUN) finish
	nice $(UNIT_RUN) run RUN_SCRIPT=$(SYN_DIR)/signoff.tcl RUN_LOG_NAME_STEM=signoff
	$(MAKE) --no-print-directory pnr-gate BUILD=$(BUILD) DESIGN=$(DESIGN) UNIT_NUM_SC=$(UNIT_NUM_SC)

# the gate-level check of a routed unit, which can be repeated alone
pnr-gate:
	@mkdir -p $(UNIT_DIR)/gate
	tclsh $(SYN_DIR)/gate_tb.tcl $(UNIT_DIR)/reference.json $(DESIGN) $(UNIT_DIR)/gate/gate_tb.v \
		$(GATE_RESET_CYCLES) $(GATE_CHECK_CYCLES) "$($(DESIGN)_MEMORY_OUTPUTS)"
	iverilog -g2012 -o $(UNIT_DIR)/gate/gate_tb.vvp $(UNIT_DIR)/gate/gate_tb.v \
		$(UNIT_RESULTS)/6_final.v $(UNIT_DIR)/reference.v $(STDCELL_MODELS) $(MACRO_MODELS)
	vvp -n $(UNIT_DIR)/gate/gate_tb.vvp | tee $(UNIT_DIR)/gate/gate.log
	python3 $(SYN_DIR)/pnr_summary.py $(BUILD) $(notdir $(UNIT_DIR))
