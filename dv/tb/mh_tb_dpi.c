#include "mh_model.h"

int mh_tb_model_lag(void) { return MH_MODEL_LAG; }
