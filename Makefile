BUILD ?= build
NUM_SC ?= 8
JOBS ?= 2

RTL_F := rtl/mh_cpr.f
CHECKERS_F := rtl/mh_cpr_checkers.f
RTL_SRCS := $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(RTL_F))

.PHONY: all ci lint-elab-tests lint test elab mutants formal coverage coverage-tests coverage-report synth \
        pnr clean

all: lint test elab

# The coverage build gives the test verdicts, so the testbench is built once. It and the tests
# after it are the longest chain, and lint, elab and the unit builds fill the other job slot.
# Every step runs and its time is printed, and any failure fails the target at the end.
CI_STEPS := lint-elab-tests coverage-report formal-mutants

ci:
	@status=0; \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || status=1; \
	  echo "ci: $$step took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

lint-elab-tests:
	@$(MAKE) --no-print-directory -k -j $(JOBS) coverage-tests lint elab

include dv/model/model.mk
include dv/tb/tb.mk
include dv/tb/gate.mk

LINT_STEPS := lint-verilator lint-verilator-checkers lint-slang lint-slang-checkers

.PHONY: $(LINT_STEPS)

lint: $(LINT_STEPS)
	@echo "lint: pass"

lint-verilator:
	verilator --lint-only -Wall -f $(RTL_F) --top-module mh_cpr -GNUM_SC=$(NUM_SC)

lint-verilator-checkers:
	verilator --lint-only -Wall -f $(RTL_F) -f $(CHECKERS_F) --top-module mh_cpr -GNUM_SC=$(NUM_SC)

lint-slang:
	slang -f $(RTL_F) --top mh_cpr -G NUM_SC=$(NUM_SC)

lint-slang-checkers:
	slang -f $(RTL_F) -f $(CHECKERS_F) --top mh_cpr -G NUM_SC=$(NUM_SC)

elab:
	@mkdir -p $(BUILD)/elab
	NUM_SC=$(NUM_SC) ELAB_BUILD=$(BUILD)/elab yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: pass"

# ROWS=3,7,12 or UNITS=mh_wavg,mh_slice run a subset of the table. The + hands make's job
# slots to the script, which then shares them with the proofs in formal-mutants.
mutants:
	+python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) --rows "$(ROWS)" --units "$(UNITS)"

# the longest proofs start first
FORMAL_PROPERTIES := align:skew wavg_weights:sum wavg_weights:zero latency:lanes latency:start \
                     latency:allowed csr:idle csr:wait csr:marker wavg:interval wavg:anchor slice_pilot:residual \
                     slice_pilot:slip slice_pilot:hold slice_pilot:sequence slice_pilot:drop \
                     slice_pilot:exit slice_pilot:keep slice_pilot:report
FORMAL_DIR := $(BUILD)/formal
FORMAL_RUNS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .run,$(subst :,.,$(FORMAL_PROPERTIES))))

.PHONY: formal-proofs formal-always formal-mutants

formal:
	@rm -f $(FORMAL_DIR)/*.status
	@$(MAKE) --no-print-directory -k -j $(JOBS) formal-proofs
	@sh dv/formal/run.sh --check $(FORMAL_DIR) $(FORMAL_PROPERTIES)

formal-proofs: $(FORMAL_RUNS)

# Each proof leaves its status file, which --check reads, so the target file is never made and
# every proof runs again.
$(FORMAL_DIR)/%.run: formal-always
	@mkdir -p $(FORMAL_DIR)
	@sh dv/formal/run.sh --one $(FORMAL_DIR) $(subst .,:,$*)

formal-always:

# The mutants and the proofs share the job slots, so that the long proof of align.skew runs
# beside the mutant builds and no slot waits for the last of either. The mutants come first
# because their baseline builds gate most of their rows.
formal-mutants:
	@rm -f $(FORMAL_DIR)/*.status
	@$(MAKE) --no-print-directory -k -j $(JOBS) mutants formal-proofs; status=$$?; \
	sh dv/formal/run.sh --check $(FORMAL_DIR) $(FORMAL_PROPERTIES) && test $$status -eq 0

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
