UNIT_TESTS := unit_slice unit_slice_gap unit_align_wavg unit_csr unit_ram

# The unit tests run for three seconds at most, so their C++ is not optimized. This saves more
# build time than the runs lose.
UNIT_OPT_FAST ?= -O0

# modules are not inlined, as in the top-level testbench, to keep the generated C++ small
UNIT_FLAGS := --binary --timing --assert -O3 -fno-inline --timescale 1ns/1ps -Wno-fatal -Werror-USERERROR \
              --x-initial unique --x-assign unique -j $(JOBS) -LDFLAGS -lm -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) \
              $(VERILATOR_EXTRA)

unit_slice_TOP := tb_slice
unit_slice_F := dv/unit/slice/slice.f
unit_slice_NUM_SC := 2
unit_slice_gap_TOP := tb_slice
unit_slice_gap_F := dv/unit/slice/slice.f
unit_slice_gap_NUM_SC := 2
unit_slice_gap_ARGS := -GGAP_SLIP_CASE=1
unit_align_wavg_TOP := tb_align_wavg
unit_align_wavg_F := dv/unit/align_wavg/align_wavg.f
unit_align_wavg_NUM_SC := 3
unit_csr_TOP := tb_csr
unit_csr_F := dv/unit/csr/csr.f
unit_csr_NUM_SC := 1
unit_ram_TOP := tb_ram
unit_ram_F := dv/unit/ram/ram.f

.SECONDEXPANSION:
.PRECIOUS: $(UNIT_DIR)/%/Vtb

$(UNIT_DIR)/%/Vtb: $(RTL_SRCS) $$(shell cat $$($$*_F)) $(TB_MODEL_LIB) $(wildcard $(CHECKERS_F))
	@mkdir -p $(dir $@)
	@rm -f $@
	verilator $(UNIT_FLAGS) $(TB_COV_FLAGS) --top-module $($*_TOP) $(if $($*_NUM_SC),-GNUM_SC=$($*_NUM_SC)) $($*_ARGS) -f $(RTL_F) $(TB_CHECKERS) \
	  -f $($*_F) $(abspath $(TB_MODEL_LIB)) -Mdir $(dir $@)obj -o $(abspath $@)

$(UNIT_DIR)/%.result: $(UNIT_DIR)/%/Vtb tb-always
	@rm -f $(@:.result=.dat)
	@$< $(TB_RUN_FLAGS) $(TB_COV_RUN) > $(UNIT_DIR)/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^$* PASSED" $(UNIT_DIR)/$*.log; then \
	  echo "$* passed" > $@; else echo "$* failed" > $@; fi; \
	grep -E "^$* (PASSED|FAILED)" $(UNIT_DIR)/$*.log || echo "$* FAILED without a result line"

.PHONY: unit

unit: $(addprefix $(UNIT_DIR)/,$(addsuffix .result,$(UNIT_TESTS)))
