# Debug unit: a testbench of the unit alone on both builds, then its top-level tests on the small
# build, one after another, stopping at the first failure. The debug unit's mutant rows run this
# target.
BUILD_DIR ?= build
DBG_UNIT_TESTS ?= dbg_registers dbg_internal_groups dbg_trace_latency dbg_events dbg_random_programs
DBG_SEEDS ?= 1 2

dbg_sim = $(SIM) $(SIM_FILELIST) dv/unit/dbg/dbg.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_dbg

.PHONY: test-unit-dbg test-unit-dbg-alone
test-unit-dbg-alone:
	mkdir -p $(BUILD_DIR)/unit_dbg
	for seed in $(DBG_SEEDS); do \
	  $(dbg_sim) $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_dbg/small_$$seed.log 2>&1 || exit 1; \
	  $(dbg_sim) $(SIM_DEFINE)GHA_LARGE $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_dbg/large_$$seed.log 2>&1 || exit 1; \
	done
	@echo "test-unit-dbg-alone: passed"

test-unit-dbg: test-unit-dbg-alone
	for test in $(DBG_UNIT_TESTS); do \
	  $(MAKE) --no-print-directory -f Makefile BUILD_DIR=$(BUILD_DIR) BUILD=small \
	    test-top-one TEST=$$test > /dev/null || exit 1; \
	done
	@echo "test-unit-dbg: passed"
