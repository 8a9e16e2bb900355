# Gate-level simulation of the small build's netlist with Poppy

# Point GLS_NETLIST at the routed netlist of the layout flow.
GLS_NETLIST ?= $(BUILD_DIR)/synth-small/gha_top.v
GLS_OUT ?= $(BUILD_DIR)/gls
GLS_BUILD = small

# RVT cell models with their timing off; tap, fill and decap cells are empty
GLS_CELL_DIR = $(ASAP7_DIR)/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_THREADS ?= 2
GLS_SIM_OPTIONS = -nospecify --timescale 1ns/10ps --threads $(GLS_THREADS)

# The bind file and the RTL checkers reach into RTL hierarchy that a flat netlist lacks.
GLS_TB_FILES = $(filter-out %/gha_tb_bind.sv %/gha_tb_ram_shadow.sv,$(DV_TB_FILES))
GLS_DEFINES = GHA_TB_GLS GHA_TB_NO_SF_SHADOW

GLS_TESTS = smoke random_traffic

# simulator command line: $(1) test
gls_sim = $(SIM) $(GLS_SIM_OPTIONS) $(SIM_INCDIR) rtl/include $(SIM_INCDIR) $(DV_TB_DIR) \
	$(addprefix $(SIM_DEFINE),$(GLS_DEFINES)) $(SIM_FILELIST) rtl/gha_$(GLS_BUILD)_params.f \
	$(GLS_NETLIST) $(GLS_CELLS) $(RTL_MODELS) $(GLS_TB_FILES) $(DV_CASE_DIR)/$(1).sv \
	$(SIM_TOP) gha_tb $(SIM_SEED) $(call dv_seed,$(1))

.PHONY: gls $(addprefix gls-,$(GLS_TESTS))

# One run writes PASS or FAIL into its result file; the target fails unless all pass.
$(addprefix gls-,$(GLS_TESTS)): gls-%:
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST)" >&2; exit 1; }
	@test -f $(firstword $(GLS_CELLS)) || { echo "no cell models in $(GLS_CELL_DIR)" >&2; exit 1; }
	@mkdir -p $(GLS_OUT)
	@start=$$(date +%s); \
	if $(call gls_sim,$*) > $(GLS_OUT)/$*.log 2>&1 && grep -q "^TEST PASSED" $(GLS_OUT)/$*.log \
		&& grep -q "^control outputs known in [1-9]" $(GLS_OUT)/$*.log; then \
		result=PASS; \
	else \
		result=FAIL; \
	fi; \
	echo "$$result $$(($$(date +%s) - start))" > $(GLS_OUT)/$*.result; \
	echo "$$result $* on $(GLS_NETLIST) ($$(($$(date +%s) - start)) s, log $(GLS_OUT)/$*.log)"; \
	grep -h "^control outputs known\|^requests " $(GLS_OUT)/$*.log || true; \
	[ $$result = PASS ]

gls:
	@failed=0; \
	for test in $(GLS_TESTS); do \
		$(MAKE) --no-print-directory gls-$$test || failed=$$((failed + 1)); \
	done; \
	echo "$$failed of $(words $(GLS_TESTS)) gate-level runs failed"; \
	[ $$failed -eq 0 ]
