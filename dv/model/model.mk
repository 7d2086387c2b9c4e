MODEL_DIR := dv/model
MODEL_SRCS := $(MODEL_DIR)/mh_regs.c $(MODEL_DIR)/mh_fixed.c $(MODEL_DIR)/mh_chain.c \
              $(MODEL_DIR)/mh_chan.c $(MODEL_DIR)/mh_double.c \
              $(MODEL_DIR)/mh_pilot.c $(MODEL_DIR)/mh_unit.c \
              $(MODEL_DIR)/mh_wavg.c $(MODEL_DIR)/mh_wavg_double.c $(MODEL_DIR)/mh_adapt.c \
              $(MODEL_DIR)/mh_adapt_double.c
MODEL_HDRS := $(MODEL_DIR)/mh_model.h $(MODEL_DIR)/mh_model_int.h $(MODEL_DIR)/mh_adapt.h
MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra

$(BUILD)/model/mh_model_test: $(MODEL_SRCS) $(MODEL_DIR)/mh_model_test.c $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	gcc $(MODEL_CFLAGS) -I$(MODEL_DIR) $(MODEL_SRCS) $(MODEL_DIR)/mh_model_test.c -lm -o $@

.PHONY: model-test

model-test: $(BUILD)/model/mh_model_test
	$(BUILD)/model/mh_model_test

$(BUILD)/model/mh_accuracy: $(MODEL_SRCS) $(MODEL_DIR)/mh_accuracy.c $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	gcc $(MODEL_CFLAGS) -I$(MODEL_DIR) $(MODEL_SRCS) $(MODEL_DIR)/mh_accuracy.c -lm -o $@

.PHONY: accuracy

# The full run takes several minutes, so it is not part of make test.
accuracy: $(BUILD)/model/mh_accuracy
	@$(BUILD)/model/mh_accuracy $(ACCURACY_ARGS) > $(BUILD)/model/accuracy.log 2>&1; status=$$?; \
	cat $(BUILD)/model/accuracy.log; exit $$status
