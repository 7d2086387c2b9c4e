ADAPT_TESTS := t_regs

TESTS += $(ADAPT_TESTS)
TB_C_SRCS += dv/tb/mh_tb_regs_dpi.c
