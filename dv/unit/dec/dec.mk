# Coherence decision unit test: exhaustive small build, random large build
BUILD_DIR ?= build
DEC_SEEDS ?= 1 2

.PHONY: test-unit-dec
test-unit-dec:
	mkdir -p $(BUILD_DIR)/unit_dec
	for seed in $(DEC_SEEDS); do \
	  $(SIM) $(SIM_FILELIST) dv/unit/dec/dec.f $(SIM_INCDIR) rtl/include $(SIM_INCDIR) dv/unit/dec \
	    $(SIM_TOP) tb_dec $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_dec/small_$$seed.log 2>&1 || exit 1; \
	  $(SIM) $(SIM_FILELIST) dv/unit/dec/dec.f $(SIM_INCDIR) rtl/include $(SIM_INCDIR) dv/unit/dec \
	    $(SIM_DEFINE)GHA_LARGE $(SIM_TOP) tb_dec $(SIM_SEED) $$seed \
	    > $(BUILD_DIR)/unit_dec/large_$$seed.log 2>&1 || exit 1; \
	done
	@echo "test-unit-dec: passed"
