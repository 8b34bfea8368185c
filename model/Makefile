# Murphi models of the link protocol

BUILD ?= ../build/spec
MODELS := width l1 train rpl mtl_issue
LIMIT := 300

RUMUR ?= rumur
CC := gcc
CFLAGS := -O2 -mcx16

BINS := $(addprefix $(BUILD)/,$(addsuffix .bin,$(MODELS)))

# Copies with one rule of an Olivares-MTL model turned off, each with the
# error it must report: model:constant and the message
FAILING := mtl_issue:LOAD_DROPS_RETIRE mtl_issue:LOAD_SEES_ISSUE \
           mtl_issue:MEM_IDLE_RULE
ERROR_mtl_issue_LOAD_DROPS_RETIRE := conflict bit of a free entry
ERROR_mtl_issue_LOAD_SEES_ISSUE := conflict bit missing in the issue stage
ERROR_mtl_issue_MEM_IDLE_RULE := response of a request from before the reset taken

# The Olivares-MTL models are held to their limit on one thread.
$(BUILD)/mtl%.c: THREADS := --threads 1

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
	$(foreach v,$(FAILING),$(call failing,$(word 1,$(subst :, ,$(v))),$(word 2,$(subst :, ,$(v))));) \
	exit $$status

# A copy passes when it builds, ends inside the limit and reports the
# error expected of it.
define failing
copy=$(BUILD)/$(1)_no_$(2); \
if [ "$$(grep -c '^  $(2): true;' $(1).m)" != 1 ]; then \
  echo "$(1) without $(2): FAIL, no single line for $(2)"; status=1; \
elif ! sed 's/^  $(2): true;/  $(2): false;/' $(1).m > $$copy.m \
     || ! $(RUMUR) --threads 1 --deadlock-detection stuck --output $$copy.c $$copy.m > $$copy.rumur 2>&1 \
     || ! $(CC) $(CFLAGS) -o $$copy.bin $$copy.c -lpthread; then \
  echo "$(1) without $(2): FAIL, copy does not build"; status=1; \
elif timeout $(LIMIT) $$copy.bin > $$copy.log 2>&1; \
     grep -A2 'error trace for' $$copy.log | grep -q '$(ERROR_$(1)_$(2))'; then \
  echo "$(1) without $(2): fails as expected, $(ERROR_$(1)_$(2))"; \
else \
  echo "$(1) without $(2): FAIL, expected \"$(ERROR_$(1)_$(2))\", see $$copy.log"; status=1; \
fi
endef

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(THREADS) --deadlock-detection stuck --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)

# Each protection rule of the replay model taken out of a copy
ablate:
	sh rpl_ablate.sh $(BUILD)/ablate
