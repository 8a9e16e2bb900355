# Layout with the OpenROAD flow scripts, run by laypnr, from the synthesis netlist

PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 4
PNR_CONFIG = syn/layout/config.mk
PNR_REPORT = syn/layout/layout_report.py
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile

# name, top, netlist
# The flow runs in the build folder, which then holds its logs, reports and
# results. The report script runs even when the flow fails, so that the figures
# reached so far are printed, and its own checks decide the target.
define pnr_run
	@test -x "$(PNR_EXE)" || { echo "missing tool: laypnr" >&2; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "no flow scripts in FLOW_HOME" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)/pnr-$(1)
	flow=0; \
	(cd $(BUILD_DIR)/pnr-$(1) && $(PNR_FLOW) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
		OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
		LAYOUT_NAME=$(1) LAYOUT_TOP=$(2) LAYOUT_NETLIST=$(abspath $(3)) \
		finish > flow.log 2>&1) || flow=1; \
	python3 $(PNR_REPORT) $(BUILD_DIR)/pnr-$(1) $(1) > $(BUILD_DIR)/pnr-$(1)/summary.txt; \
	report=$$?; \
	cat $(BUILD_DIR)/pnr-$(1)/summary.txt; \
	test $$flow -eq 0 || { tail -n 30 $(BUILD_DIR)/pnr-$(1)/flow.log >&2; echo "layout flow failed" >&2; exit 1; }; \
	exit $$report
endef

.PHONY: pnr pnr-large pnr-small pnr-unit

# one build at a time, as each takes most of the machine
pnr:
	$(MAKE) pnr-small
	$(MAKE) pnr-large

pnr-large pnr-small: pnr-%: synth-%
	$(call pnr_run,$*,gha_top,$(BUILD_DIR)/synth-$*/gha_top.v)

pnr-unit: synth-unit
	$(call pnr_run,$(UNIT),$(UNIT),$(BUILD_DIR)/synth-$(UNIT)/$(UNIT).v)
