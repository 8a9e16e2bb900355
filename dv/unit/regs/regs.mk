# Register block and event counter unit test, small and large build
BUILD_DIR ?= build
REGS_SEEDS ?= 1 2

# The narrow counter build wraps its low half every 16 events. The long run counts cycles
# across the full 24-bit low half (about 17 million cycles, a few seconds).
regs_sim = $(SIM) $(SIM_FILELIST) dv/unit/regs/regs.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_regs

.PHONY: test-unit-regs
test-unit-regs:
	mkdir -p $(BUILD_DIR)/unit_regs
	for seed in $(REGS_SEEDS); do \
	  $(regs_sim) $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_regs/small_$$seed.log 2>&1 || exit 1; \
	  $(regs_sim) $(SIM_DEFINE)GHA_LARGE $(SIM_SEED) $$seed \
	    > $(BUILD_DIR)/unit_regs/large_$$seed.log 2>&1 || exit 1; \
	  $(regs_sim) $(SIM_DEFINE)TB_EVC_LOW_W=4 $(SIM_SEED) $$seed \
	    > $(BUILD_DIR)/unit_regs/small_narrow_$$seed.log 2>&1 || exit 1; \
	  $(regs_sim) $(SIM_DEFINE)GHA_LARGE $(SIM_DEFINE)TB_EVC_LOW_W=4 $(SIM_SEED) $$seed \
	    > $(BUILD_DIR)/unit_regs/large_narrow_$$seed.log 2>&1 || exit 1; \
	done
	$(regs_sim) $(SIM_DEFINE)GHA_LARGE $(SIM_DEFINE)TB_LONG_CARRY $(SIM_SEED) 1 \
	  > $(BUILD_DIR)/unit_regs/large_long.log 2>&1
	@echo "test-unit-regs: passed"
