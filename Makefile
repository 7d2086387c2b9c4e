BUILD ?= build
NUM_SC ?= 8
JOBS ?= 2

RTL_F := rtl/mh_cpr.f
CHECKERS_F := rtl/mh_cpr_checkers.f
RTL_SRCS := $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(RTL_F))

.PHONY: all ci lint-elab-tests lint test elab mutants formal coverage coverage-tests coverage-report synth \
        pnr clean

all: lint test elab

# Lint, elab and the coverage build with its test runs share the job slots, because lint, elab
# and the Verilator front end are mostly one thread. The coverage build gives the test verdicts,
# so the testbench is built once. Every step runs and its time is printed, and any failure fails
# the target at the end.
# The mutants run outside CI for now, because the equivalence proof of one row on the changed
# frequency detector outlasts the time budget of the run.
CI_STEPS := lint-elab-tests coverage-report formal

ci:
	@status=0; \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || status=1; \
	  echo "ci: $$step took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

lint-elab-tests:
	@$(MAKE) --no-print-directory -k -j $(JOBS) lint elab coverage-tests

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

FORMAL_PROPERTIES := align:skew latency:lanes csr:idle csr:wait csr:marker wavg_weights:sum \
                     wavg_weights:zero wavg:interval slice_pilot:residual slice_pilot:slip \
                     slice_pilot:hold slice_pilot:sequence latency:allowed latency:start

formal:
	@JOBS=$(JOBS) sh dv/formal/run.sh $(BUILD)/formal $(FORMAL_PROPERTIES)

# The coverage build runs every test of make test and the unit testbenches, with the same
# verdicts. Bound checkers are left out of the figure because they are verification code that
# sits under rtl/ only to be bound into the design.
COV_DIR := $(BUILD)/cov
COV_MIN := 90
COV_EXCLUSIONS := dv/tb/coverage_exclusions.tsv

coverage:
	@$(MAKE) --no-print-directory -j $(JOBS) coverage-tests; status=$$?; \
	$(MAKE) --no-print-directory coverage-report && test $$status -eq 0

coverage-tests:
	@$(MAKE) --no-print-directory COVERAGE=1 test-results

# Every test of the lists must have left its coverage file, so that a test that crashed cannot
# drop out of the figure.
COV_FILES = $(addprefix $(COV_DIR)/tb/,$(addsuffix .dat,$(TESTS))) \
            $(addprefix $(COV_DIR)/unit/,$(addsuffix .dat,$(UNIT_TESTS)))

coverage-report:
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/coverage.info $(COV_DIR)/report.txt
	@for file in $(COV_FILES); do \
	  test -f $$file || { echo "coverage: $$file is missing"; exit 1; }; \
	done
	@python3 scripts/coverage.py --merged $(COV_DIR)/merged.dat --info $(COV_DIR)/coverage.info \
	  --exclusions $(COV_EXCLUSIONS) --minimum $(COV_MIN) $(COV_FILES) > $(COV_DIR)/report.txt; \
	status=$$?; \
	grep -v "^  " $(COV_DIR)/report.txt; grep -E "NOT COVERED|excluded" $(COV_DIR)/report.txt; \
	echo "coverage: every bin count is in $(COV_DIR)/report.txt"; \
	exit $$status

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr

clean:
	rm -rf $(BUILD)
