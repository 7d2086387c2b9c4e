UNIT_TESTS := unit_slice
UNIT_DIR := $(BUILD)/unit
UNIT_NUM_SC := 2
UNIT_FLAGS := --binary --timing --assert -O3 --timescale 1ns/1ps -Wno-fatal -Werror-USERERROR \
              --x-initial unique --x-assign unique -GNUM_SC=$(UNIT_NUM_SC) -j $(JOBS) -LDFLAGS -lm

$(UNIT_DIR)/unit_slice/Vtb_slice: $(RTL_SRCS) $(shell cat dv/unit/slice/slice.f) $(TB_MODEL_LIB) $(wildcard $(CHECKERS_F))
	@mkdir -p $(dir $@)
	verilator $(UNIT_FLAGS) --top-module tb_slice -f $(RTL_F) $(TB_CHECKERS) -f dv/unit/slice/slice.f \
	  $(abspath $(TB_MODEL_LIB)) -Mdir $(dir $@)obj -o $(abspath $@)

$(UNIT_DIR)/unit_slice.result: $(UNIT_DIR)/unit_slice/Vtb_slice tb-always
	@$< $(TB_RUN_FLAGS) > $(UNIT_DIR)/unit_slice.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^unit_slice PASSED" $(UNIT_DIR)/unit_slice.log; then \
	  echo "unit_slice passed" > $@; else echo "unit_slice failed" > $@; fi; \
	grep -E "^unit_slice (PASSED|FAILED)" $(UNIT_DIR)/unit_slice.log || echo "unit_slice FAILED without a result line"

.PHONY: unit

unit: $(addprefix $(UNIT_DIR)/,$(addsuffix .result,$(UNIT_TESTS)))
