# Murphi models of the link protocol

BUILD ?= ../build/spec
MODELS := width l1 train rpl
LIMIT := 300

RUMUR ?= rumur
CC := gcc
CFLAGS := -O2 -mcx16

BINS := $(addprefix $(BUILD)/,$(addsuffix .bin,$(MODELS)))

.PHONY: all clean ablate
.SECONDARY:

# Every model runs on each call. A model passes only if it finishes inside
# the limit and reports no error.
all: $(BINS)
	@status=0; \
	for m in $(MODELS); do \
	  if timeout $(LIMIT) $(BUILD)/$$m.bin > $(BUILD)/$$m.log 2>&1 \
	     && grep -q "No error found" $(BUILD)/$$m.log; then \
	    echo "$$m: pass, $$(grep -A2 'State Space Explored' $(BUILD)/$$m.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	  else \
	    echo "$$m: FAIL (error, or past $(LIMIT) s), see $(BUILD)/$$m.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --deadlock-detection stuck --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)

# Each protection rule of the replay model taken out of a copy
ablate:
	sh rpl_ablate.sh $(BUILD)/ablate
