ADAPT_TESTS := t_regs t_cma t_auto_switch t_dd_offset t_degenerate t_leakage t_coef_load_adapt \
               t_resets_adapt t_resets_degenerate t_adapt_delay t_reference_late t_reseed_wait t_reseed_unlocked

TESTS += $(ADAPT_TESTS)
TB_C_SRCS += dv/tb/mh_tb_regs_dpi.c
TB_C_SRCS += dv/unit/eq_adapt/mh_eq_adapt_unit.c

unit_eq_adapt_TOP := tb_eq_adapt
unit_eq_adapt_F := dv/unit/eq_adapt/eq_adapt.f
unit_eq_adapt_NUM_SC := 2

test-results: $(UNIT_DIR)/unit_eq_adapt.result
