# Snoop filter unit testbench, both builds

BUILD_DIR ?= build
SF_SEED ?= 1
SF_FILES = dv/unit/sf/sf.f
SF_SIM = $(SIM) $(SIM_FILELIST) $(SF_FILES) $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_gha_sf \
	$(SIM_SEED) $(SF_SEED)

.PHONY: test-unit-sf test-unit-sf-large test-unit-sf-small

test-unit-sf: test-unit-sf-large test-unit-sf-small

test-unit-sf-large:
	mkdir -p $(BUILD_DIR)/unit/sf
	$(SF_SIM) > $(BUILD_DIR)/unit/sf/large.log 2>&1 || { tail -n 40 $(BUILD_DIR)/unit/sf/large.log; exit 1; }
	grep "tb_gha_sf:" $(BUILD_DIR)/unit/sf/large.log

test-unit-sf-small:
	mkdir -p $(BUILD_DIR)/unit/sf
	$(SF_SIM) $(SIM_DEFINE)GHA_SMALL > $(BUILD_DIR)/unit/sf/small.log 2>&1 || \
		{ tail -n 40 $(BUILD_DIR)/unit/sf/small.log; exit 1; }
	grep "tb_gha_sf:" $(BUILD_DIR)/unit/sf/small.log
