# Murphi models of the coherence protocol, checked by rumur (make model)

BUILD_DIR ?= build
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_RUNS := gha_protocol gha_protocol_one_line gha_pipeline_one_set gha_atomics
MODEL_FULL_RUNS := gha_pipeline

define model_verifier
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: rumur not found (Debian package rumur)" >&2; exit 1; }
	@mkdir -p $(@D)
	$(RUMUR) --quiet --output $(@:.verifier=.c) $<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(@:.verifier=.c) -lpthread
endef

model_run = @for run in $(1); do \
	  echo "model: running $$run"; \
	  if ! $(MODEL_BUILD)/$$run.verifier > $(MODEL_BUILD)/$$run.log 2>&1 \
	     || ! grep -q "No error found" $(MODEL_BUILD)/$$run.log; then \
	    tail -n 80 $(MODEL_BUILD)/$$run.log; echo "model: $$run failed" >&2; exit 1; \
	  fi; \
	  grep "rules fired in" $(MODEL_BUILD)/$$run.log; \
	done

.PHONY: model model-full
model: $(MODEL_RUNS:%=$(MODEL_BUILD)/%.verifier)
	$(call model_run,$(MODEL_RUNS))

# The pipeline model with both sets takes more than five minutes of CPU time, so make model runs it
# with set 0 alone and this target runs it whole.
model-full: $(MODEL_FULL_RUNS:%=$(MODEL_BUILD)/%.verifier)
	$(call model_run,$(MODEL_FULL_RUNS))

$(MODEL_BUILD)/%.verifier: model/%.m
	$(model_verifier)

# One line and three open requests, so that three caches meet on the line.
$(MODEL_BUILD)/gha_protocol_one_line.m: model/gha_protocol.m
	@mkdir -p $(@D)
	sed -e 's/NUM_LINES: 2;/NUM_LINES: 1;/' -e 's/MAX_OPEN: 2;/MAX_OPEN: 3;/' \
	    -e '/cover "recall/d' $< > $@

$(MODEL_BUILD)/gha_protocol_one_line.verifier: $(MODEL_BUILD)/gha_protocol_one_line.m
	$(model_verifier)

# Lines 0 and 1 only, so set 1 stays empty and its cover goes.
$(MODEL_BUILD)/gha_pipeline_one_set.m: model/gha_pipeline.m
	@mkdir -p $(@D)
	sed -e 's/NUM_LINES: 3;/NUM_LINES: 2;/' \
	    -e '/^cover "both sets in the pipeline"/,/endexists endexists;$$/d' $< > $@

$(MODEL_BUILD)/gha_pipeline_one_set.verifier: $(MODEL_BUILD)/gha_pipeline_one_set.m
	$(model_verifier)
