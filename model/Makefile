# Murphi models of the link protocol

BUILD ?= ../build/spec
MODELS := width l1 train rpl mtl_issue mtl
LIMIT := 300

RUMUR ?= rumur
CC := gcc
CFLAGS := -O2 -mcx16

BINS := $(addprefix $(BUILD)/,$(addsuffix .bin,$(MODELS)))

# Copies of the Olivares-MTL models with other constants, as
# name:model:edits. EXPECT_name is the error a copy must report, or pass.
COPIES := issue_no_retire_drop:mtl_issue:LOAD_DROPS_RETIRE=false \
          issue_no_issue_compare:mtl_issue:LOAD_SEES_ISSUE=false \
          issue_no_mem_idle:mtl_issue:MEM_IDLE_RULE=false \
          mtl_order:mtl:REQS=2,NTAG=2,TIMEOUTS=0,FLUSHES=0,RESETS=0 \
          mtl_m1:mtl:REQS=3,REQS_B=3,NTAG=3,SCRIPT=true,TIMEOUTS=0,FLUSHES=0,RESETS=0 \
          mtl_m1_one_credit:mtl:REQS=3,REQS_B=3,NTAG=3,SCRIPT=true,TIMEOUTS=0,FLUSHES=0,RESETS=0,TWO_CREDIT_RULE=false
EXPECT_issue_no_retire_drop := conflict bit of a free entry
EXPECT_issue_no_issue_compare := conflict bit missing in the issue stage
EXPECT_issue_no_mem_idle := response of a request from before the reset taken
EXPECT_mtl_order := pass
EXPECT_mtl_m1 := pass
EXPECT_mtl_m1_one_credit := deadlock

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
	$(foreach c,$(COPIES),$(call copy,$(word 1,$(subst :, ,$(c))),$(word 2,$(subst :, ,$(c))),$(subst $(comma), ,$(word 3,$(subst :, ,$(c)))))) \
	exit $$status

comma := ,

# A copy passes when it builds, ends inside the limit and reports what is
# expected of it. Each edit must hit exactly one line of the model.
define copy
copy=$(BUILD)/$(1); \
if ! cp $(2).m $$copy.m; then status=1; fi; \
for edit in $(3); do \
  name=$${edit%%=*}; value=$${edit#*=}; \
  if [ "$$(grep -c "^  $$name: .*;" $$copy.m)" != 1 ]; then \
    echo "$(1): FAIL, no single line for $$name"; status=1; \
  fi; \
  sed -i "s/^  $$name: .*;/  $$name: $$value;/" $$copy.m; \
done; \
if ! $(RUMUR) --threads 1 --deadlock-detection stuck --output $$copy.c $$copy.m > $$copy.rumur 2>&1 \
   || ! $(CC) $(CFLAGS) -o $$copy.bin $$copy.c -lpthread; then \
  echo "$(1): FAIL, copy does not build"; status=1; \
else \
  timeout $(LIMIT) $$copy.bin > $$copy.log 2>&1; \
  states=$$(grep -A2 'State Space Explored' $$copy.log | tail -1 | sed 's/^[[:space:]]*//'); \
  if [ "$(EXPECT_$(1))" = pass ] && grep -q "No error found" $$copy.log; then \
    echo "$(1) ($(3)): pass, $$states"; \
  elif [ "$(EXPECT_$(1))" != pass ] && grep -A2 'error trace for' $$copy.log | grep -q '$(EXPECT_$(1))'; then \
    echo "$(1) ($(3)): fails as expected, $(EXPECT_$(1)), $$states"; \
  else \
    echo "$(1) ($(3)): FAIL, expected $(EXPECT_$(1)), see $$copy.log"; status=1; \
  fi; \
fi;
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
