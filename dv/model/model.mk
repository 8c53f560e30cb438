BUILD ?= build
MODEL_SRC := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CAPTURE ?= 1
MODEL_CFLAGS := -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -I$(MODEL_SRC) -DALS_MODEL_CAPTURE=$(MODEL_CAPTURE)
MODEL_C := $(MODEL_SRC)/als_model.c $(MODEL_SRC)/als_model_eq.c $(MODEL_SRC)/als_model_itr.c \
           $(MODEL_SRC)/als_model_frm.c $(MODEL_SRC)/als_model_det.c $(MODEL_SRC)/als_model_out.c \
           $(MODEL_SRC)/als_model_csr.c $(MODEL_SRC)/als_model_nnp.c
MODEL_H := $(MODEL_SRC)/als_model.h $(MODEL_SRC)/als_model_int.h

.PHONY: test-model

$(MODEL_BUILD):
	mkdir -p $@

$(MODEL_BUILD)/test_model: $(MODEL_SRC)/test_model.c $(MODEL_C) $(MODEL_SRC)/als_chan.c $(MODEL_H) \
                           $(MODEL_SRC)/als_chan.h | $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^) -lm

$(MODEL_BUILD)/libals_model.so: $(MODEL_C) $(MODEL_H) | $(MODEL_BUILD)
	$(CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(filter %.c,$^) -lm

test-model: $(MODEL_BUILD)/test_model
	dv/scripts/run_check.sh $(MODEL_BUILD)/test_model.log $(MODEL_BUILD)/test_model dv/tests/cases/bank_default.txt \
	  dv/tests/cases/nnp_bank.txt
