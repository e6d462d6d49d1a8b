# ===========================================================================
# Makefile
# Protocol models, checked with rumur
# ===========================================================================

SHELL      := /bin/bash
BUILD      ?= ../build/model
RUMUR      ?= rumur
CC         ?= cc
MODEL_CC   := -O2 -mcx16
TIME_LIMIT ?= 300

# ---------------------------------------------------------------------------
# Runs
# ---------------------------------------------------------------------------

# name : model file : constant overrides, joined by +
PASS_RUNS := \
  decision:decision: \
  decision_reassign3:decision:CREDIT_LIMIT=1+MAX_REASSIGN=3 \
  slot_pipe:slot_pipe: \
  slot_pipe_tokens3:slot_pipe:TOKENS=3+SKIPS=false

# name : model file : constant overrides : text the failure must show, with
# underscores for spaces
FAIL_RUNS := \
  decision_no_epoch:decision:CHECK_EPOCH=false:not_made_for \
  decision_no_l1id:decision:CHECK_L1ID=false:not_made_for \
  decision_no_generation:decision:CHECK_GEN=false+MAX_REASSIGN=2:not_made_for \
  decision_generation_wrap:decision:MAX_REASSIGN=4:not_made_for \
  decision_no_fallback:decision:FORCE_IF_NONE=false:deadlock|liveness \
  decision_sweep_all:decision:SWEEP_FRESH=false:read_of_undefined_value \
  slot_pipe_no_forward_c:slot_pipe:FORWARD_C=false:opens_a_slot|page_chain|closed_twice \
  slot_pipe_no_forward_w:slot_pipe:FORWARD_W=false:opens_a_slot|page_chain|closed_twice \
  slot_pipe_no_ageing:slot_pipe:AGEING=false:compare_window

# ---------------------------------------------------------------------------
# Steps of one run
# ---------------------------------------------------------------------------

# $1 name, $2 model, $3 overrides: write the variant, generate, compile
define build_run
	@mkdir -p $(BUILD)
	@cp $(2).m $(BUILD)/$(1).m
	@for pair in $(subst +, ,$(3)); do \
	  name=$${pair%%=*}; value=$${pair#*=}; \
	  grep -Eq "^  $$name +: " $(BUILD)/$(1).m \
	    || { echo "model: $(1): no constant $$name"; exit 1; }; \
	  sed -Ei "s/^(  $$name +: ).*;/\1$$value;/" $(BUILD)/$(1).m; \
	done
	@$(RUMUR) --quiet --output $(BUILD)/$(1).c $(BUILD)/$(1).m
	@$(CC) $(MODEL_CC) -o $(BUILD)/$(1) $(BUILD)/$(1).c -lpthread
endef

# $1 name: run under the time limit, status in $(BUILD)/$1.rc, wall and
# CPU seconds in $(BUILD)/$1.seconds
define exec_run
	@TIMEFORMAT='%0R s, %0U s CPU'; \
	{ time timeout $(TIME_LIMIT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1; \
	  echo $$? > $(BUILD)/$(1).rc; } 2> $(BUILD)/$(1).seconds
endef

# ---------------------------------------------------------------------------
# Targets
# ---------------------------------------------------------------------------

PASS_NAMES := $(foreach r,$(PASS_RUNS),$(word 1,$(subst :, ,$(r))))
FAIL_NAMES := $(foreach r,$(FAIL_RUNS),$(word 1,$(subst :, ,$(r))))

.PHONY: model tools clean $(PASS_NAMES) $(FAIL_NAMES)

model: $(PASS_NAMES) $(FAIL_NAMES)
	@echo "model: $(words $(PASS_NAMES)) runs passed, $(words $(FAIL_NAMES)) design variants failed as expected"

tools:
	@command -v $(RUMUR) > /dev/null \
	  || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@command -v $(CC) > /dev/null \
	  || { echo "model: $(CC) not found"; exit 1; }

define pass_rule
$(word 1,$(subst :, ,$(1))): tools
	$$(call build_run,$(word 1,$(subst :, ,$(1))),$(word 2,$(subst :, ,$(1))),$(word 3,$(subst :, ,$(1))))
	$$(call exec_run,$(word 1,$(subst :, ,$(1))))
	@name=$(word 1,$(subst :, ,$(1))); log=$(BUILD)/$$$$name.log; \
	rc=$$$$(cat $(BUILD)/$$$$name.rc); \
	if [ $$$$rc -eq 124 ]; then \
	  echo "model: $$$$name cut off after $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$$$rc -ne 0 ] || ! grep -q "No error found" $$$$log; then \
	  grep -A2 "error trace for the error" $$$$log | tail -1; \
	  echo "model: $$$$name FAILED, trace in $$$$log"; exit 1; fi; \
	states=$$$$(grep -Eo "[0-9]+ states" $$$$log | tail -1); \
	echo "model: $$$$name passed, $$$$states, $$$$(cat $(BUILD)/$$$$name.seconds)"
endef

define fail_rule
$(word 1,$(subst :, ,$(1))): tools
	$$(call build_run,$(word 1,$(subst :, ,$(1))),$(word 2,$(subst :, ,$(1))),$(word 3,$(subst :, ,$(1))))
	$$(call exec_run,$(word 1,$(subst :, ,$(1))))
	@name=$(word 1,$(subst :, ,$(1))); log=$(BUILD)/$$$$name.log; \
	rc=$$$$(cat $(BUILD)/$$$$name.rc); \
	if [ $$$$rc -eq 124 ]; then \
	  echo "model: $$$$name cut off after $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$$$rc -eq 0 ] || ! grep -Eq "$(subst _, ,$(word 4,$(subst :, ,$(1))))" $$$$log; then \
	  echo "model: $$$$name did not fail as expected, log in $$$$log"; exit 1; fi; \
	echo "model: $$$$name failed as expected ($(subst _, ,$(word 4,$(subst :, ,$(1)))))"
endef

$(foreach r,$(PASS_RUNS),$(eval $(call pass_rule,$(r))))
$(foreach r,$(FAIL_RUNS),$(eval $(call fail_rule,$(r))))

clean:
	rm -rf $(BUILD)
