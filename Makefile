BUILD ?= build
NUM_SC ?= 8
JOBS ?= 2

RTL_F := rtl/mh_cpr.f
CHECKERS_F := rtl/mh_cpr_checkers.f
RTL_SRCS := $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(RTL_F))

.PHONY: all ci lint test elab mutants formal coverage synth pnr clean

all: lint test elab

# lint and elab run side by side, because each is mostly one thread
ci:
	$(MAKE) --no-print-directory -j $(JOBS) lint elab
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory mutants
	$(MAKE) --no-print-directory formal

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

FORMAL_PROPERTIES := csr:idle csr:wait csr:marker wavg_weights:sum wavg_weights:zero

formal:
	@sh dv/formal/run.sh $(BUILD)/formal $(FORMAL_PROPERTIES)

# Coverage has its own build, so the CI binary stays free of counters.
# Bound checkers are excluded from the figure because they are verification
# code placed under rtl/ only to be bound into the design.
COV_DIR := $(BUILD)/cov
COV_BIN := $(COV_DIR)/Vtb_top
COV_MIN := 90

$(COV_BIN): $(RTL_SRCS) $(TB_SRCS) $(TB_MODEL_LIB) $(wildcard $(CHECKERS_F))
	@mkdir -p $(COV_DIR)
	@rm -f $@
	verilator $(TB_FLAGS) --coverage-line --coverage-user -CFLAGS -fno-inline \
	  -MAKEFLAGS OPT_SLOW=-O0 -f $(RTL_F) $(TB_CHECKERS) -f $(TB_F) $(abspath $(TB_MODEL_LIB)) \
	  -Mdir $(COV_DIR)/obj -o $(abspath $(COV_BIN))

coverage: $(COV_BIN)
	@rm -f $(COV_DIR)/*.dat
	@for test in $(TESTS); do \
	  $(COV_BIN) +TEST=$$test $(TB_RUN_FLAGS) +verilator+coverage+file+$(COV_DIR)/$$test.dat \
	    > $(COV_DIR)/$$test.log 2>&1; \
	  grep -qE "^$$test PASSED" $(COV_DIR)/$$test.log || echo "coverage: $$test did not pass"; \
	done
	@verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/*.dat
	@awk -v min=$(COV_MIN) -f dv/formal/coverage.awk $(COV_DIR)/coverage.info

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr

clean:
	rm -rf $(BUILD)
