# Data buffer unit test, small and large build
BUILD_DIR ?= build
DBUF_SEEDS ?= 1 2 3

.PHONY: test-unit-dbuf
test-unit-dbuf:
	mkdir -p $(BUILD_DIR)/unit_dbuf
	for seed in $(DBUF_SEEDS); do \
	  $(SIM) $(SIM_FILELIST) dv/unit/dbuf/dbuf.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_dbuf \
	    $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_dbuf/small_$$seed.log 2>&1 || exit 1; \
	  $(SIM) $(SIM_FILELIST) dv/unit/dbuf/dbuf.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_dbuf \
	    $(SIM_DEFINE)GHA_LARGE $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_dbuf/large_$$seed.log 2>&1 || exit 1; \
	done
	@echo "test-unit-dbuf: passed"
