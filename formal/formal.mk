# formal: SymbiYosys proofs at small sizes, one .sby file a proof
#
# Every proof is unbounded (PDR on the bit-level model). sby exits non-zero on a failed, undecided
# or timed-out proof, so any of those fails the target.

BUILD_DIR ?= build
FORMAL_DIR = $(BUILD_DIR)/formal
FORMAL_PROOFS = gha_fifo gha_ingress gha_sf

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: formal/%.sby
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	sby -f --prefix $(abspath $(FORMAL_DIR))/$* $< > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	grep -h "DONE" $(FORMAL_DIR)/$*.log; \
	echo "formal $*: unbounded proof, $$(( $$(date +%s) - start )) s, exit $$rc"; \
	exit $$rc
