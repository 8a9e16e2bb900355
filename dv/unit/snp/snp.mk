# Snoop fan-out unit test, small and large build
BUILD_DIR ?= build
SNP_SEEDS ?= 1 2

.PHONY: test-unit-snp
test-unit-snp:
	mkdir -p $(BUILD_DIR)/unit_snp
	for seed in $(SNP_SEEDS); do \
	  $(SIM) $(SIM_FILELIST) dv/unit/snp/snp.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_snp \
	    $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_snp/small_$$seed.log 2>&1 || exit 1; \
	  $(SIM) $(SIM_FILELIST) dv/unit/snp/snp.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_snp \
	    $(SIM_DEFINE)GHA_LARGE $(SIM_SEED) $$seed > $(BUILD_DIR)/unit_snp/large_$$seed.log 2>&1 || exit 1; \
	done
	@echo "test-unit-snp: passed"
