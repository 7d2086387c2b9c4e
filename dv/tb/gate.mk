GATE_NUM_SC := 1
GATE_DIR := $(BUILD)/gls
GATE_NETLIST := $(GATE_DIR)/mh_cpr_gate.v
GATE_SIM_NETLIST := $(GATE_DIR)/mh_cpr_gate_sim.v
GATE_CONFIG := $(GATE_DIR)/mh_cpr_gate.vlt
GATE_BIN := $(GATE_DIR)/tb/Vtb_top
GATE_TESTS ?= t_smoke t_ports
GATE_RESET_CLOCKS ?= 16
GATE_CHECK_CLOCKS ?= 200

MACRO_MODELS := $(wildcard rtl/macros/*.sv)

# the bound checkers, cover collectors and coefficient probe look inside the RTL
GATE_TB_SRCS := rtl/mh_pkg.sv $(filter-out dv/tb/mh_tb_adapt_probe.sv dv/tb/mh_tb_cover.sv \
                dv/tb/mh_tb_cover_apb.sv,$(TB_SRCS))

# Each synthesized module is its own hierarchical block, built once however often it is
# instantiated. The netlist's C++ is compiled without optimization, because its compile time,
# not the test, is the longest step. Every block's own Verilator run reads the testbench and
# with it the whole netlist, so the build needs far more memory than one block.
GATE_COMMON_FLAGS := --binary --timing --assert -O3 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                     -Werror-USERERROR --x-initial unique --x-assign unique -DMH_GATE_LEVEL --top-module tb_top \
                     -j $(JOBS) -LDFLAGS -lm $(VERILATOR_EXTRA)
GATE_TB_FLAGS := $(GATE_COMMON_FLAGS) --hierarchical -GNUM_SC=$(GATE_NUM_SC) -MAKEFLAGS OPT_FAST=-O0 \
                 -MAKEFLAGS OPT_SLOW=-O0

.PHONY: gls gls-netlist gls-tests gls-reset gls-rtl

# Every step runs and is timed, so that one failure does not hide another.
gls:
	@status=0; \
	for step in gls-netlist gls-tests gls-reset; do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || status=1; \
	  echo "gls: $$step took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

gls-netlist:
	$(MAKE) --no-print-directory -C syn gate-netlist BUILD=$(abspath $(GATE_DIR)) NUM_SC=$(GATE_NUM_SC) \
	  SYNTH_JOBS=$(JOBS)

$(GATE_BIN): $(GATE_SIM_NETLIST) $(GATE_CONFIG) $(GATE_TB_SRCS) $(MACRO_MODELS) $(TB_MODEL_LIB)
	@mkdir -p $(dir $@)
	@rm -f $@
	@start=$$(date +%s); \
	nice verilator $(GATE_TB_FLAGS) $(GATE_CONFIG) $(MACRO_MODELS) $(GATE_SIM_NETLIST) $(GATE_TB_SRCS) \
	  $(abspath $(TB_MODEL_LIB)) -Mdir $(dir $@)obj -o $(abspath $@) > $(GATE_DIR)/tb/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/tb/build.log; exit 1; }; \
	echo "gls: testbench build took $$(( $$(date +%s) - start )) s"

$(GATE_DIR)/tb/%.result: $(GATE_BIN) tb-always
	@start=$$(date +%s); \
	$(GATE_BIN) +TEST=$* $(TB_RUN_FLAGS) > $(GATE_DIR)/tb/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^$* PASSED" $(GATE_DIR)/tb/$*.log; then \
	  echo "$* passed" > $@; else echo "$* failed" > $@; fi; \
	grep -E "^$* (PASSED|FAILED)" $(GATE_DIR)/tb/$*.log || echo "$* FAILED without a result line"; \
	echo "gls: $* ran for $$(( $$(date +%s) - start )) s"

gls-tests: $(addprefix $(GATE_DIR)/tb/,$(addsuffix .result,$(GATE_TESTS)))
	@! grep -l failed $^

# The simulation netlist starts from x in Icarus, and every control output must be known from
# the first clock after both resets are released. The PDK's cell models would need about twice
# the memory in Icarus.
gls-reset: $(GATE_SIM_NETLIST)
	@mkdir -p $(GATE_DIR)/reset
	nice iverilog -g2012 -Ptb_gate_reset.RESET_CLOCKS=$(GATE_RESET_CLOCKS) \
	  -Ptb_gate_reset.CHECK_CLOCKS=$(GATE_CHECK_CLOCKS) \
	  -o $(GATE_DIR)/reset/tb_gate_reset.vvp rtl/mh_pkg.sv dv/tb/tb_gate_reset.sv $(GATE_SIM_NETLIST) \
	  $(MACRO_MODELS)
	nice vvp -n $(GATE_DIR)/reset/tb_gate_reset.vvp | tee $(GATE_DIR)/reset/reset.log
	@grep -q "^reset check: pass" $(GATE_DIR)/reset/reset.log

# The same port-only testbench on the RTL, which it instantiates at the default NUM_SC, to
# check the testbench without a netlist. GATE_RTL_F can name a file list with a changed unit.
GATE_RTL_F ?= $(RTL_F)
GATE_RTL_DIR := $(BUILD)/gls_rtl

gls-rtl: $(TB_MODEL_LIB)
	@mkdir -p $(GATE_RTL_DIR)
	nice verilator $(GATE_COMMON_FLAGS) -fno-inline -MAKEFLAGS OPT_FAST=$(OPT_FAST) \
	  -f $(GATE_RTL_F) $(filter-out rtl/mh_pkg.sv,$(GATE_TB_SRCS)) $(abspath $(TB_MODEL_LIB)) \
	  -Mdir $(GATE_RTL_DIR)/obj -o $(abspath $(GATE_RTL_DIR))/Vtb_top > $(GATE_RTL_DIR)/build.log 2>&1 \
	  || { tail -20 $(GATE_RTL_DIR)/build.log; exit 1; }
	@status=0; \
	for test in $(GATE_TESTS); do \
	  $(GATE_RTL_DIR)/Vtb_top +TEST=$$test $(TB_RUN_FLAGS) > $(GATE_RTL_DIR)/$$test.log 2>&1 \
	    && grep -q "^$$test PASSED" $(GATE_RTL_DIR)/$$test.log || status=1; \
	  grep -E "^$$test (PASSED|FAILED)" $(GATE_RTL_DIR)/$$test.log || echo "$$test FAILED without a result line"; \
	done; \
	exit $$status
