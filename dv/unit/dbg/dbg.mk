# Debug unit: its top-level tests on the small build, one after another, stopping at the first
# failure. The debug unit's mutant rows run this target.
BUILD_DIR ?= build
DBG_UNIT_TESTS ?= dbg_registers dbg_internal_groups dbg_trace_latency dbg_events dbg_random_programs

.PHONY: test-unit-dbg
test-unit-dbg:
	for test in $(DBG_UNIT_TESTS); do \
	  $(MAKE) --no-print-directory -f Makefile BUILD_DIR=$(BUILD_DIR) BUILD=small \
	    test-top-one TEST=$$test > /dev/null || exit 1; \
	done
	@echo "test-unit-dbg: passed"
