# Murphi models of the map protocol (make model, outside CI)

MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/model
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300

MODELS := map_msg map_pipe

# The message model is searched to a depth of 20 rules to stay inside the
# time limit; the pipeline model is searched in full.
map_msg_FLAGS := --deadlock-detection stuck --bound 20
map_pipe_FLAGS := --deadlock-detection stuck

map_msg_RULES := PinUntilCopyDone FailedEntryKeepsPins EraseWaitsForReads \
  DiscardCasInTrim UncJournaled ReplaceDiscardWaits ReplaceHeldForReads \
  ReplaceHeldUntilUnmapped
map_pipe_RULES := SameEntryBypass EvictIdleWayOnly FillAfterWriteBack

.PHONY: model model-rules $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

# Build and run one model; any error, counterexample or time-out fails
define model_run
	mkdir -p $(MODEL_BUILD)
	$(RUMUR) $($(1)_FLAGS) $(2) -o $(MODEL_BUILD)/$(3).c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(3) $(MODEL_BUILD)/$(3).c -lpthread
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(3) > $(MODEL_BUILD)/$(3).log 2>&1; \
	  status=$$?; tail -n 3 $(MODEL_BUILD)/$(3).log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$(3).log; then \
	    echo "$(3): FAILED (exit $$status), see $(MODEL_BUILD)/$(3).log"; exit 1; fi
	@echo "$(3): passed"
endef

model-map_msg model-map_pipe: model-%:
	$(call model_run,$*,$(MODEL_DIR)/$*.m,$*)

# Clear each protocol rule in a copy and expect the model to fail. A
# time-out or a run without a counterexample fails the target.
model-rules:
	@mkdir -p $(MODEL_BUILD)/rules
	@fail=0; \
	for model in $(MODELS); do \
	  rules="$(map_msg_RULES)"; flags="$(map_msg_FLAGS)"; \
	  if [ $$model = map_pipe ]; then rules="$(map_pipe_RULES)"; flags="$(map_pipe_FLAGS)"; fi; \
	  for rule in $$rules; do \
	    out=$(MODEL_BUILD)/rules/$$model-$$rule; \
	    sed "s/^  $$rule: true;/  $$rule: false;/" $(MODEL_DIR)/$$model.m > $$out.m; \
	    if cmp -s $$out.m $(MODEL_DIR)/$$model.m; then echo "$$model $$rule: rule not found"; fail=1; continue; fi; \
	    $(RUMUR) $$flags $$out.m -o $$out.c && \
	    $(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread || { fail=1; continue; }; \
	    timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1; status=$$?; \
	    if [ $$status -eq 1 ] && grep -q "error(s) found" $$out.log; then \
	      echo "$$model $$rule: counterexample, $$(grep -m1 -A2 'error trace for' $$out.log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	    else \
	      echo "$$model $$rule: no counterexample (exit $$status)"; fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail
