TESTS := t_smoke t_channel t_random t_valid_gaps t_latency t_commit_skew t_coef_load \
         t_fo_lock t_fo_lock_gaps t_lock_band_low t_fo_delay t_reacquire t_resets t_apb \
         t_quadrant_start t_quadrant_disagree t_phase_wrap t_slip_one t_max_skew_tilt t_sc_dies \
         t_reference_dies t_handover t_all_fail t_restore t_restore_pi4 t_fresh_drop t_fresh_reference \
         t_skew_reference t_pilot_gap t_fo_wander t_load_max_skew t_mass_skew t_mass_skew_fail \
         t_pilot_pause_acquire t_pilot_noise_return t_pilot_pullin t_mass_skew_ramp t_restore_burst t_load_all

TB_F := dv/tb/tb.f

# COVERAGE=1 builds the same testbenches with line and user coverage in a folder of their own.
# Each test then leaves its coverage file next to its verdict, so that one run gives both. The
# constructors, which declare every counter, are compiled at -O0. The rest keeps the inlining of
# -O1, because without it the small Verilator helpers become calls and the tests run four times
# slower for no shorter build.
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
TB_DIR := $(BUILD)/cov/tb
UNIT_DIR := $(BUILD)/cov/unit
TB_COV_FLAGS := --coverage-line --coverage-user -MAKEFLAGS OPT_SLOW=-O0
TB_COV_RUN = +verilator+coverage+file+$(@:.result=.dat)
else
TB_DIR := $(BUILD)/tb
UNIT_DIR := $(BUILD)/unit
TB_COV_FLAGS :=
TB_COV_RUN =
endif
TB_BIN := $(TB_DIR)/Vtb_top
TB_SRCS := $(shell sed -e 's/\s*\/\/.*//' -e '/^\s*$$/d' $(TB_F))
TB_CHECKERS := $(if $(wildcard $(CHECKERS_F)),-f $(CHECKERS_F))
TB_RUN_FLAGS := +verilator+rand+reset+2
TB_MODEL_LIB := $(TB_DIR)/libmh_model.a
TB_C_SRCS := dv/tb/mh_tb_dpi.c
include dv/tb/adapt.mk

# Warnings stay visible but do not stop the build, because a mutant can add a width warning
# and would then count as not built. The lint target checks the RTL with -Wall.
# The generated C++ is compiled at -O1 rather than the default -Os. At NUM_SC = 8 this saves
# about a fifth of the build, which dominates the CI time, and the tests run no slower. The
# mutant runs lower it to -O0, because there the build is most of the time.
# Inlining is turned off in Verilator so that the eight subcarriers share one C++ class per
# module. This shrinks the generated C++ at NUM_SC = 8 from about 106 MB to 64 MB.
OPT_FAST ?= -O1
VERILATOR_EXTRA ?=

# Every testbench build compiles the Verilator runtime again, so it goes through ccache where the
# machine has it.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

TB_FLAGS := --binary --timing --assert -O3 -fno-inline --timescale 1ns/1ps -Wno-fatal -Werror-USERERROR \
            --x-initial unique --x-assign unique \
            --top-module tb_top -GNUM_SC=$(NUM_SC) -j $(JOBS) \
            -LDFLAGS -lm -MAKEFLAGS OPT_FAST=$(OPT_FAST) $(VERILATOR_EXTRA)

.PHONY: tb test test-results tb-always

tb: $(TB_BIN)

# The model is C99 (complex arithmetic), so it is compiled with the C compiler into a library
# rather than handed to Verilator, whose makefile would compile it as C++.
$(TB_MODEL_LIB): $(MODEL_SRCS) $(TB_C_SRCS) $(wildcard dv/model/*.h)
	@rm -rf $(TB_DIR)/model $@
	@mkdir -p $(TB_DIR)/model
	cd $(TB_DIR)/model && $(CC) $(or $(MODEL_CFLAGS),-O2) -I$(abspath dv/model) -c $(abspath $(MODEL_SRCS) $(TB_C_SRCS))
	ar rcs $@ $(TB_DIR)/model/*.o

# The binary is removed first because Verilator's own makefile does not relink it when only
# the model library has changed.
$(TB_BIN): $(RTL_SRCS) $(TB_SRCS) $(TB_MODEL_LIB) $(wildcard $(CHECKERS_F))
	@mkdir -p $(TB_DIR)
	@rm -f $@
	verilator $(TB_FLAGS) $(TB_COV_FLAGS) -f $(RTL_F) $(TB_CHECKERS) -f $(TB_F) $(abspath $(TB_MODEL_LIB)) \
	  -Mdir $(TB_DIR)/obj -o $(abspath $(TB_BIN))

# Each test writes its verdict to a file and the recipe itself succeeds, so that one
# failing test does not stop the others under make -k or -j. A failed test that ended normally
# adds its error count and the count of every kind (step:3 other:1). A crash leaves no counts.
$(TB_DIR)/%.result: $(TB_BIN) tb-always
	@rm -f $(@:.result=.dat)
	@$(TB_BIN) +TEST=$* $(TB_RUN_FLAGS) $(TB_COV_RUN) > $(TB_DIR)/$*.log 2>&1; status=$$?; \
	counts=$$(sed -n 's/^$* FAILED with \([0-9][0-9]*\) errors by kind: \([a-z][a-z]* [0-9][0-9]*\(, [a-z][a-z]* [0-9][0-9]*\)*\)$$/\1 \2/p' \
	          $(TB_DIR)/$*.log | sed 's/\([a-z][a-z]*\) \([0-9][0-9]*\)/\1:\2/g; s/,//g'); \
	if [ $$status -eq 0 ] && grep -q "^$* PASSED" $(TB_DIR)/$*.log; then \
	  echo "$* passed" > $@; \
	elif [ $$status -eq 0 ] && [ -n "$$counts" ] && [ $$(echo "$$counts" | wc -l) -eq 1 ]; then \
	  echo "$* failed $$counts" > $@; \
	else \
	  echo "$* failed" > $@; \
	fi; \
	grep -E "^$* (PASSED|FAILED)" $(TB_DIR)/$*.log || echo "$* FAILED without a result line"

$(TB_DIR)/model_selftest.result: $(BUILD)/model/mh_model_test tb-always
	@mkdir -p $(TB_DIR)
	@$(BUILD)/model/mh_model_test > $(TB_DIR)/model_selftest.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^PASSED: 0 failures" $(TB_DIR)/model_selftest.log; then \
	  echo "model_selftest passed" > $@; echo "model_selftest PASSED"; \
	else \
	  echo "model_selftest failed" > $@; echo "model_selftest FAILED: $$(grep -m 1 '^FAIL ' $(TB_DIR)/model_selftest.log || tail -n 1 $(TB_DIR)/model_selftest.log)"; \
	fi

include dv/unit/unit.mk

# The tests run JOBS at a time, because at NUM_SC = 8 their run time is a third of the CI budget.
test:
	@$(MAKE) --no-print-directory -j $(JOBS) test-results

# Each entry of KNOWN_FAILING names a test and a kind of error (t_random:step) and stands in the
# known issues of the README. A listed test is waived only when it has errors and every one of
# them is of a kind listed for it, so any other error, a crash or a result line without counts
# fails the target. Errors without a kind count as other, which is never listed. A listed test
# that passes is reported, so the list can be shortened.
KNOWN_FAILING := t_random:step t_all_fail:step t_valid_gaps:step t_fo_lock_gaps:step t_reacquire:step \
                 t_load_all:decisions

# The top-level testbench build comes first and the longest tests start first, so that none of
# them is left running alone at the end. LONG_TESTS is in the order of their processor time in
# the coverage build, longest first, and every test of 13 s or more belongs in it. The
# model self-test builds its own binary and can wait.
LONG_TESTS := t_fo_lock t_fo_lock_gaps t_fo_wander t_leakage t_resets t_resets_degenerate t_resets_adapt \
              t_reseed_unlocked t_lock_band_low t_reseed_wait
TEST_ORDER = $(filter $(TESTS),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(TESTS))

test-results: $(addprefix $(TB_DIR)/,$(addsuffix .result,$(TEST_ORDER))) \
              $(addprefix $(UNIT_DIR)/,$(addsuffix .result,$(UNIT_TESTS))) $(TB_DIR)/model_selftest.result
	@$(foreach entry,$(KNOWN_FAILING),$(if $(filter-out other,$(word 2,$(subst :, ,$(entry)))),,\
	  $(error KNOWN_FAILING entry $(entry) is not test:kind with a kind other than other)))
	@passed=0; failed=0; known=0; \
	for result in $^; do \
	  name=; verdict=; errors=; kinds=; \
	  read name verdict errors kinds < $$result; \
	  listed=$$(for entry in $(KNOWN_FAILING); do echo $$entry; done | sed -n "s/^$$name://p" | paste -sd ' ' -); \
	  waived=0; \
	  if [ -n "$$listed" ] && [ "$$verdict" = failed ] && echo "$$errors" | grep -qE '^[1-9][0-9]*$$' && [ -n "$$kinds" ]; then \
	    waived=1; sum=0; \
	    for token in $$kinds; do \
	      if echo "$$token" | grep -qE '^[a-z]+:[1-9][0-9]*$$' && echo " $$listed " | grep -q " $${token%%:*} "; then \
	        sum=$$((sum + $${token#*:})); \
	      else \
	        waived=0; \
	      fi; \
	    done; \
	    [ $$sum -eq $$errors ] || waived=0; \
	  fi; \
	  if [ "$$verdict" = passed ] && [ -z "$$errors" ]; then \
	    passed=$$((passed + 1)); [ -z "$$listed" ] || echo "$$name passes but is listed as a known issue"; \
	  elif [ $$waived -eq 1 ]; then \
	    known=$$((known + 1)); echo "$$name failed as a known issue, $$errors errors, $$kinds"; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$listed" ] && [ -n "$$kinds" ]; then \
	      echo "$$name is a known issue for $$listed only but had $$errors errors, $$kinds"; \
	    elif [ -n "$$listed" ]; then \
	      echo "$$name is a known issue for $$listed only but left no error counts"; \
	    elif [ "$$verdict" != failed ]; then \
	      echo "$$result holds no verdict"; \
	    fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$known failed as known issues, $$failed failed"; test $$failed -eq 0

# make random-seeds runs t_random over RANDOM_SEEDS at each size of RANDOM_SIZES, outside make test
# and make ci. Each size is built once in a folder of its own, the runs share JOBS slots, and the
# table gives every seed's largest common-phase step, its events, what of them was measured and
# its verdict.
RANDOM_SEEDS ?= $(shell seq 1 20)
RANDOM_SIZES ?= 8 2
RANDOM_DIR := $(BUILD)/random

.PHONY: random-seeds

random-seeds:
	@for size in $(RANDOM_SIZES); do \
	  $(MAKE) --no-print-directory BUILD=$(RANDOM_DIR)/n$$size NUM_SC=$$size COVERAGE=0 tb || exit 1; \
	done
	@for size in $(RANDOM_SIZES); do for seed in $(RANDOM_SEEDS); do echo $$size $$seed; done; done | \
	  xargs -P $(JOBS) -n 2 sh -c '$(RANDOM_DIR)/n$$0/tb/Vtb_top +TEST=t_random +SEED=$$1 $(TB_RUN_FLAGS) \
	    > $(RANDOM_DIR)/n$$0/seed$$1.log 2>&1; true'
	@status=0; printf "%-6s %-5s %-7s %-10s %-8s %-10s %-12s %s\n" NUM_SC seed verdict "step LSB" events measured "unmeasured" "locked words"; \
	for size in $(RANDOM_SIZES); do for seed in $(RANDOM_SEEDS); do \
	  log=$(RANDOM_DIR)/n$$size/seed$$seed.log; \
	  verdict=$$(grep -q "^t_random PASSED" $$log && echo passed || echo failed); \
	  [ $$verdict = passed ] || status=1; \
	  step=$$(sed -n 's/.*largest common phase step \([0-9]*\) LSB/\1/p' $$log); \
	  events=$$(sed -n 's/.*weight checks, \([0-9]*\) drops.*/\1/p' $$log); \
	  measured=$$(sed -n 's/.*drops, restores or handovers, \([0-9]*\) measured, \([0-9]*\) held.*/\1\/\2/p' $$log); \
	  unmeasured=$$(sed -n 's/.*: \([0-9]*\) chains without a baseline, \([0-9]*\) without a rule.*, \([0-9]*\) closed at.*/\1\/\2\/\3/p' $$log); \
	  lock=$$(sed -n 's/.*locked on \([0-9]*\) of words.*/\1/p' $$log | paste -sd/ -); \
	  printf "%-6s %-5s %-7s %-10s %-8s %-10s %-12s %s\n" $$size $$seed $$verdict "$${step:--}" "$${events:--}" "$${measured:--}" "$${unmeasured:--}" "$${lock:--}"; \
	done; done; \
	echo "every log is in $(RANDOM_DIR)/n<NUM_SC>/seed<seed>.log"; exit $$status

tb-always:
