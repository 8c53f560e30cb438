CHAN_SRC := dv/model
CHAN_BUILD := $(BUILD)/chan
CHAN_CFLAGS := -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -I$(CHAN_SRC)
CHAN_LIBS := -lm

.PHONY: test-chan twin-loop twin-ber

$(CHAN_BUILD):
	mkdir -p $@

$(CHAN_BUILD)/test_chan: $(CHAN_SRC)/test_chan.c $(CHAN_SRC)/als_chan.c $(CHAN_SRC)/als_chan.h | $(CHAN_BUILD)
	$(CC) $(CHAN_CFLAGS) -o $@ $(filter %.c,$^) $(CHAN_LIBS)

$(CHAN_BUILD)/libals_chan.so: $(CHAN_SRC)/als_chan.c $(CHAN_SRC)/als_chan.h | $(CHAN_BUILD)
	$(CC) $(CHAN_CFLAGS) -fPIC -shared -o $@ $(filter %.c,$^) $(CHAN_LIBS)

$(CHAN_BUILD)/run_twin: $(CHAN_SRC)/run_twin.c $(CHAN_SRC)/als_twin.c $(CHAN_SRC)/als_chan.c \
                        $(CHAN_SRC)/als_twin.h $(CHAN_SRC)/als_chan.h | $(CHAN_BUILD)
	$(CC) $(CHAN_CFLAGS) -o $@ $(filter %.c,$^) $(CHAN_LIBS)

test-chan: $(CHAN_BUILD)/test_chan
	$(CHAN_BUILD)/test_chan

twin-loop: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin loop dv/tests/cases/bank_default.txt

twin-ber: $(CHAN_BUILD)/run_twin
	$(CHAN_BUILD)/run_twin ber dv/tests/cases/bank_default.txt noiseless 26 24 22
