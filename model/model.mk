# Murphi models of the coherence protocol, checked by rumur (make model)

BUILD_DIR ?= build
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_RUNS := gha_protocol gha_protocol_one_line gha_pipeline_one_set gha_atomics gha_stash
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

.PHONY: model model-full model-stash
model: $(MODEL_RUNS:%=$(MODEL_BUILD)/%.verifier)
	$(call model_run,$(MODEL_RUNS))

model-stash: $(MODEL_BUILD)/gha_stash.verifier
	$(call model_run,gha_stash)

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

# Faulty copies of the atomics and stash models, each of which rumur must fail with the message
# that the copy's .expect file names. A fault that passes, or fails for another reason, fails the
# target. The search runs on one thread, so that the first failure found is the same in every run.
ATOMICS_FAULTS := sharer_answer_skipped owner_answer_skipped passing_member_writes \
	execute_before_read owner_atomic_refused failed_read_written
STASH_FAULTS := final_before_write_b declined_before_entry pull_beside_own_request \
	two_snoops_one_job data_before_entry shared_stash_grants_e

.PHONY: model-faults model-faults-stash
model-faults: MODEL_FAULTS = $(ATOMICS_FAULTS) $(STASH_FAULTS)
model-faults-stash: MODEL_FAULTS = $(STASH_FAULTS)

model-faults model-faults-stash: model/gha_atomics.m model/atomics_faults.py model/gha_stash.m \
		model/stash_faults.py
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: rumur not found (Debian package rumur)" >&2; exit 1; }
	python3 model/atomics_faults.py model/gha_atomics.m $(MODEL_BUILD)/faults
	python3 model/stash_faults.py model/gha_stash.m $(MODEL_BUILD)/faults
	@for fault in $(MODEL_FAULTS); do \
	  base=$(MODEL_BUILD)/faults/$$fault; \
	  $(RUMUR) --threads 1 --quiet --output $$base.c $$base.m && \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$base.verifier $$base.c -lpthread || exit 1; \
	  if $$base.verifier > $$base.log 2>&1 || grep -q "No error found" $$base.log; then \
	    echo "model-faults: $$fault was not caught" >&2; exit 1; \
	  fi; \
	  if ! grep -qF -f $$base.expect $$base.log; then \
	    grep -v "states explored" $$base.log | head -n 20; \
	    echo "model-faults: $$fault failed without: $$(cat $$base.expect)" >&2; exit 1; \
	  fi; \
	  echo "model-faults: $$fault caught: $$(cat $$base.expect)"; \
	done
