# Galago-HA build and check targets

include tools/tools.mk

BUILD_DIR ?= build
BUILDS = large small
RTL_INCDIR = rtl/include
# simulation models of the RAM macros; synthesis takes the macros from the PDK
RTL_MODELS = $(sort $(wildcard rtl/lib/models/*.v))

export BUILD_DIR

.PHONY: all ci ci-checks ci-runs ci-summary lint test elab model clean $(addprefix lint-verilator-,$(BUILDS)) \
	$(addprefix lint-slang-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

include tools/synth.mk
include tools/pnr.mk
include tools/eq.mk

# lint: Verilator and slang on each shipped build, waivers in rtl/lint/waivers.vlt
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	verilator --lint-only -Wall --top-module gha_top -I$(RTL_INCDIR) \
		rtl/lint/waivers.vlt -f rtl/gha_$*_synth.f $(RTL_MODELS)

# Waived slang warnings: unused (reported by Verilator with its own waivers), and
# arith-op-mismatch and sign-conversion, raised where integer loop variables and
# constants meet sized vectors in index arithmetic and constant functions.
SLANG_WAIVERS = -Wno-unused -Wno-arith-op-mismatch -Wno-sign-conversion

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	slang --top gha_top -I $(RTL_INCDIR) -Weverything $(SLANG_WAIVERS) -f rtl/gha_$*_synth.f \
		$(RTL_MODELS) --error-limit 50

# elab: the synthesis reader takes the whole design and refuses latches,
# combinational loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p $(BUILD_DIR)/elab-$*
	$(ELAB_CHECK) $(ELAB_TOP) gha_top $(foreach model,$(RTL_MODELS),$(ELAB_TRUSTED) $(model)) \
		$(ELAB_FILELIST) rtl/gha_$*_synth.f

test: test-unit test-top

include dv/unit/units.mk
include dv/dv.mk
include tools/gls.mk
include model/model.mk
include dv/mutants/mutants.mk
include formal/formal.mk

# The proofs run first and alone, because their time limit is wall-clock and a proof that shares
# its core with other jobs can run past it. Every other check then shares one job pool of a job a
# core, which the mutant rows take their slots from, and the jobs that take longest come first.
# Each top-level run is made once, in the simulator or under Verilator with coverage (dv/dv.mk),
# and the test summary counts the results of both. Every stage runs to its end, and CI fails if
# any of them failed.
CI_JOBS ?= $(shell nproc)

ci:
	@$(MAKE) --no-print-directory formal; formal=$$?; \
	rm -f $(DV_OUT)/*/*.result $(COV_OUT)/*/*.dat $(COV_OUT)/*/*.result; \
	$(MAKE) --no-print-directory -k -j $(CI_JOBS) --output-sync=target ci-checks; checks=$$?; \
	$(MAKE) --no-print-directory ci-summary; summary=$$?; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$formal -eq 0 ] && [ $$checks -eq 0 ] && [ $$summary -eq 0 ] && [ $$report -eq 0 ]

ci-checks: ci-runs mutants $(COV_UNIT_DATA) test-unit-rest lint elab

# the coverage binaries first, then every top-level run
ci-runs: $(COV_TOP_BINARIES) $(CI_RUNS)

ci-summary:
	@$(call dv_summary,$(CI_RESULTS))

clean:
	rm -rf $(BUILD_DIR)
