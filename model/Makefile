# ============================================================================
# Makefile  Model checking of the spare-request mailbox
# ============================================================================

BUILD       ?= ../build/model
MODELS      := mailbox_msg alloc_pipe
RUMUR       ?= rumur
MODEL_CC    ?= cc
MODEL_FLAGS := -std=c11 -O2 -mcx16
RUMUR_FLAGS := --deadlock-detection stuck --pack-state off
TIME_LIMIT  ?= 300

# Rule switches that are set false to reproduce each counterexample, with the
# message that the checker must report for it
SWITCHES_mailbox_msg := COUNT_BOOT_RECORDS MATCH_TAG STORE_ANSWER POOL_KEEPS_RESERVE
SWITCHES_alloc_pipe  := STALL_SAME_CLUSTER
EXPECT_COUNT_BOOT_RECORDS := every grant reaches its cache once
EXPECT_MATCH_TAG          := answer accepted for another request
EXPECT_STORE_ANSWER       := every grant reaches its cache once
EXPECT_POOL_KEEPS_RESERVE := reservation backed
EXPECT_STALL_SAME_CLUSTER := unused quota total matches the table

.PHONY: all model counterexamples rumur clean
.SECONDARY:

all: model

model: $(MODELS:%=$(BUILD)/%.run)

rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { apt-get update && apt-get install -y rumur; }

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | rumur $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m | rumur
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(MODEL_CC) $(MODEL_FLAGS) -o $@ $< -lpthread

# A model passes only if it finishes within the limit and reports no error.
$(BUILD)/%.run: $(BUILD)/%.bin FORCE
	@echo "checking $*"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -A2 "State Space Explored" $(BUILD)/$*.log | tail -1; \
	if [ $$status -eq 124 ]; then echo "FAIL $*: no result within $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -m1 -B1 -A1 "failed\|deadlock\|rror" $(BUILD)/$*.log; \
	  echo "FAIL $*: see $(BUILD)/$*.log"; exit 1; fi; \
	echo "PASS $* in $$((end - start)) s"

# Each switch set false must make the checker report its counterexample.
counterexamples: $(foreach m,$(MODELS),$(SWITCHES_$(m):%=$(BUILD)/$(m)-%.cex))

define counterexample_rule
$(BUILD)/$(1)-$(2).m: $(1).m | $(BUILD)
	sed 's/^\(  $(2) *:\) true;/\1 false;/' $$< > $$@
	grep -q '^  $(2) *: false;' $$@

$(BUILD)/$(1)-$(2).cex: $(BUILD)/$(1)-$(2).bin FORCE
	@timeout $(TIME_LIMIT) $$< > $(BUILD)/$(1)-$(2).log 2>&1; \
	if grep -q "$$(EXPECT_$(2))" $(BUILD)/$(1)-$(2).log; then \
	  echo "PASS $(1) with $(2) false: $$(EXPECT_$(2))"; \
	else \
	  echo "FAIL $(1) with $(2) false: expected counterexample not reported"; exit 1; fi
endef
$(foreach m,$(MODELS),$(foreach s,$(SWITCHES_$(m)),$(eval $(call counterexample_rule,$(m),$(s)))))

FORCE:

clean:
	rm -rf $(BUILD)
