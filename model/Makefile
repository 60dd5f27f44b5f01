# =============================================================================
# Makefile
# Murphi model checks with rumur
# =============================================================================

BUILD   ?= ../build/model
LIMIT   ?= 300
THREADS ?= 0
MODELS  := snd_msg snd_tag

# THREADS 0 lets the checker take one thread per hardware thread
RUMUR      := rumur
RUMUR_OPTS := --deadlock-detection stuttering --threads $(THREADS)
CC         := gcc
CFLAGS     := -std=c11 -O2 -mcx16
LDLIBS     := -lpthread

.PHONY: model clean

model: $(addprefix check-,$(MODELS))

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_OPTS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# Fails on an error, a deadlock, a time-out or a cover never hit
check-%: $(BUILD)/%
	@start=$$(date +%s); \
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	echo "$*: $$(grep "states, " $(BUILD)/$*.log | tr -s " \t" " ") wall $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -eq 124 ]; then echo "$*: time-out after $(LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  sed -n "/error trace/,/End of the error trace/p" $(BUILD)/$*.log | grep -v "^	 thread" | head -n 200; \
	  echo "$*: FAILED, log in $(BUILD)/$*.log"; exit 1; fi; \
	if grep "hit 0 times" $(BUILD)/$*.log; then echo "$*: cover never hit"; exit 1; fi

clean:
	rm -rf $(BUILD)
