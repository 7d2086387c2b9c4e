BUILD ?= build
NUM_SC ?= 8
JOBS ?= 2

RTL_F := rtl/mh_cpr.f
CHECKERS_F := rtl/mh_cpr_checkers.f
RTL_SRCS := $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(RTL_F))

.PHONY: all ci lint test elab mutants synth pnr clean

all: lint test elab

ci: lint test elab mutants

include dv/model/model.mk
include dv/tb/tb.mk

lint:
	verilator --lint-only -Wall -f $(RTL_F) --top-module mh_cpr -GNUM_SC=$(NUM_SC)
	verilator --lint-only -Wall -f $(RTL_F) -f $(CHECKERS_F) --top-module mh_cpr -GNUM_SC=$(NUM_SC)
	slang -f $(RTL_F) --top mh_cpr -G NUM_SC=$(NUM_SC)
	slang -f $(RTL_F) -f $(CHECKERS_F) --top mh_cpr -G NUM_SC=$(NUM_SC)
	@echo "lint: pass"

elab:
	@mkdir -p $(BUILD)/elab
	NUM_SC=$(NUM_SC) ELAB_BUILD=$(BUILD)/elab yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: pass"

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr

clean:
	rm -rf $(BUILD)
