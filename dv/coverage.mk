# Line and branch coverage of the RTL under Verilator, included by dv/dv.mk

COV_OUT = $(BUILD_DIR)/coverage
COV_EXCLUSIONS = dv/coverage/exclusions.vlt
COV_MIN = 90
COV_JOBS ?= $(shell nproc)
# under a make that has a job pool the runs share it, else they get COV_JOBS of their own
cov_pool = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(COV_JOBS))

COV_SOURCES = $(wildcard rtl/*.f rtl/core/*.v rtl/lib/*.v rtl/lib/models/*.v rtl/checkers/*.sv rtl/checkers/*.vh \
	rtl/include/*.vh $(DV_TB_DIR)/*)

COV_VERILATOR_FLAGS = --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style -Irtl/include -I$(DV_TB_DIR) $(COV_EXCLUSIONS)

# C++ optimization. The top-level binaries are compiled at -Og, which runs a case one and a half to
# three times as fast as -O0 for little more compile time. -O1 runs no faster and takes nearly three
# times as long to compile, because Verilator inlines the tasks of a case into the process that runs
# it, and the optimizer spends most of its time on these huge functions. The unit testbenches stay
# at -O0, where the runs are short beside the compile. Routines that Verilator marks as slow (setup)
# are compiled without optimization in every binary.
COV_TOP_CXX_OPT = -MAKEFLAGS OPT_FAST=-Og
COV_UNIT_CXX_OPT = -MAKEFLAGS OPT_FAST=-O0

# Top-level runs: every test on its coverage build (dv_cov_builds) with every seed, as stems such
# as small/random_recall.seed37.
COV_TOP_RUNS = $(foreach t,$(DV_ORDER),$(foreach b,$(call dv_cov_builds,$(t)),$(addprefix $(b)/,$(call dv_ci_runs,$(t)))))
COV_BUILDS = $(sort $(foreach r,$(COV_TOP_RUNS),$(call dv_stem_build,$(r))))

# Every case is a module named gha_tb_test. One binary a build and set of testbench defines
# (DV_DEFINES_<test>) holds every case that runs on it, each renamed, behind a gha_tb_test that
# runs the one named by +test. The binary of a test is in a folder named after its defines, or
# plain.
empty =
space = $(empty) $(empty)
cov_variant = $(or $(subst $(space),+,$(strip $(DV_DEFINES_$(1)))),plain)
cov_cases = $(foreach t,$(DV_TESTS),$(if $(and $(filter $(1),$(call dv_cov_builds,$(t))),$(filter $(2),$(call cov_variant,$(t)))),$(t)))
cov_build_variants = $(sort $(foreach t,$(call cov_cases,$(1),%),$(call cov_variant,$(t))))
# the plain binaries hold the most cases, so they are built first
COV_VARIANTS = $(foreach b,$(COV_BUILDS),$(addprefix $(b)/,$(filter plain,$(call cov_build_variants,$(b))))) \
	$(foreach b,$(COV_BUILDS),$(addprefix $(b)/,$(filter-out plain,$(call cov_build_variants,$(b)))))

# unit runs: file list, top, defines and plusargs of each
COV_UNIT_RUNS = sf_large sf_small snp_small snp_large dbuf_small dbuf_large regs_small regs_large \
	regs_narrow regs_small_narrow trk_small trk_large trk_recall bie dec_small dec_large
cov_unit_f = dv/unit/$(word 1,$(subst _, ,$(1)))/$(word 1,$(subst _, ,$(1))).f
COV_UNIT_TOP_sf = tb_gha_sf
COV_UNIT_TOP_snp = tb_snp
COV_UNIT_TOP_dbuf = tb_dbuf
COV_UNIT_TOP_regs = tb_regs
COV_UNIT_TOP_trk = tb_trk
COV_UNIT_TOP_bie = tb_bie
COV_UNIT_TOP_dec = tb_dec
COV_UNIT_F_bie = dv/unit/trk/bie.f
COV_UNIT_ARGS_sf_small = +define+GHA_SMALL
COV_UNIT_ARGS_snp_large = +define+GHA_LARGE
COV_UNIT_ARGS_dbuf_large = +define+GHA_LARGE
COV_UNIT_ARGS_regs_large = +define+GHA_LARGE
COV_UNIT_ARGS_regs_narrow = +define+GHA_LARGE +define+TB_EVC_LOW_W=4
COV_UNIT_ARGS_regs_small_narrow = +define+TB_EVC_LOW_W=4
COV_UNIT_ARGS_trk_large = +define+TB_LARGE
COV_UNIT_ARGS_dec_small = -Idv/unit/dec
COV_UNIT_ARGS_dec_large = -Idv/unit/dec +define+GHA_LARGE
COV_UNIT_PLUSARGS_trk_large = +requests=1500
COV_UNIT_PLUSARGS_trk_recall = +recall=100 +rc_delay=400 +delay=15 +arrive=10 +requests=1500 +sweep=0 \
	+min_shared_recalls=1 +bank=0 +stash=0
COV_UNIT_SEED_trk_recall = 11
# runs that take the binary of another, built from the same sources and defines
COV_UNIT_BIN_trk_recall = trk_small
cov_unit_bin = $(or $(COV_UNIT_BIN_$(1)),$(1))
cov_unit_name = $(word 1,$(subst _, ,$(1)))
# pass line of every unit testbench
COV_UNIT_PASS = [1-9][0-9]* passed, 0 failed$$|^TEST PASSED$$

COV_TOP_DATA = $(patsubst %,$(COV_OUT)/%.dat,$(COV_TOP_RUNS))
COV_UNIT_DATA = $(foreach u,$(COV_UNIT_RUNS),$(COV_OUT)/unit/$(u).dat)
COV_TOP_BINARIES = $(patsubst %,$(COV_OUT)/%/obj/gha_tb,$(COV_VARIANTS))

.PHONY: coverage coverage-runs coverage-report

# keep the unit binaries, which make would take for intermediate files
.SECONDARY: $(foreach u,$(COV_UNIT_RUNS),$(COV_OUT)/unit/$(call cov_unit_bin,$(u))/obj/tb)

# The runs go in parallel in a make of their own, so that a plain "make coverage" uses every core.
coverage:
	@rm -f $(COV_OUT)/*/*.dat $(COV_OUT)/*/*.result
	@$(MAKE) --no-print-directory -k $(cov_pool) coverage-runs; runs=$$?; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$runs -eq 0 ] && [ $$report -eq 0 ]

# the top-level builds take longest, so they start first
coverage-runs: $(COV_TOP_BINARIES) $(COV_TOP_DATA) $(COV_UNIT_DATA)

# The binaries are rebuilt when the split of the tests changes, since that changes their cases.
COV_TOP_INPUTS = $(COV_EXCLUSIONS) $(COV_SOURCES) dv/coverage/gha_cover.sv dv/coverage/cases.sh dv/dv.mk \
	dv/coverage.mk

# $(1) build, $(2) binary folder, $(3) extra Verilator arguments
cov_top_build = \
	echo "coverage: building the $(1) testbench in $(2)"; \
	$(VERILATOR) $(COV_VERILATOR_FLAGS) $(COV_TOP_CXX_OPT) -j $(COV_JOBS) --top-module gha_tb -Mdir $(2)/obj -o gha_tb \
		-f rtl/gha_$(1).f $(DV_TB_FILES) dv/coverage/gha_cover.sv $(3) > $(2)/build.log 2>&1 || \
		{ tail -n 20 $(2)/build.log; exit 1; }

# A run passes when it ends by $finish with TEST PASSED and no error line. Its result is kept for
# the report and the test summary, which count the figures of passing runs only and fail on any
# failure that the known-issue list does not name.
# $(1) build, $(2) run (TEST or TEST.seedN), $(3) binary
cov_top_run = \
	if $(3) +test=$(call dv_stem_test,$(2)) +verilator+seed+$(call dv_stem_seed,$(1)/$(2)) \
		$(if $(filter $(call dv_stem_test,$(2)),$(DV_RANDOM_INIT_TESTS)),+verilator+rand+reset+2) \
		+verilator+coverage+file+$(COV_OUT)/$(1)/$(2).dat > $(COV_OUT)/$(1)/$(2).log 2>&1 && \
		grep -q "^TEST PASSED" $(COV_OUT)/$(1)/$(2).log && ! grep -Eq "^ERROR|%Error" $(COV_OUT)/$(1)/$(2).log; then \
		echo PASS > $(COV_OUT)/$(1)/$(2).result; echo "coverage: PASS $(1) $(2)"; \
	else \
		echo FAIL > $(COV_OUT)/$(1)/$(2).result; echo "coverage: FAIL $(1) $(2) (log $(COV_OUT)/$(1)/$(2).log)"; \
	fi; \
	touch $(COV_OUT)/$(1)/$(2).dat

# Binary and runs of one build and set of defines. The cases file is written in the recipe of the
# build, not by a rule of its own, so that make starts the top-level builds before any unit build.
# $(1) build, $(2) defines joined by +, or plain
define cov_top_rules
$(COV_OUT)/$(1)/$(2)/obj/gha_tb: $(COV_TOP_INPUTS) $(patsubst %,$(DV_CASE_DIR)/%.sv,$(call cov_cases,$(1),$(2)))
	@mkdir -p $(COV_OUT)/$(1)/$(2)/obj
	@sh dv/coverage/cases.sh $(DV_CASE_DIR) $(call cov_cases,$(1),$(2)) > $(COV_OUT)/$(1)/$(2)/gha_tb_cases.sv
	@$$(call cov_top_build,$(1),$(COV_OUT)/$(1)/$(2),$(addprefix +define+,$(filter-out plain,$(subst +, ,$(2)))) $(COV_OUT)/$(1)/$(2)/gha_tb_cases.sv)

$(foreach t,$(call cov_cases,$(1),$(2)),$(patsubst %,$(COV_OUT)/$(1)/%.dat,$(call dv_ci_runs,$(t)))): \
		$(COV_OUT)/$(1)/%.dat: $(COV_OUT)/$(1)/$(2)/obj/gha_tb
	@$$(call cov_top_run,$(1),$$*,$$<)
endef
$(foreach v,$(COV_VARIANTS),$(eval $(call cov_top_rules,$(call dv_stem_build,$(v)),$(notdir $(v)))))

$(COV_OUT)/unit/%/obj/tb: $(COV_EXCLUSIONS) $(COV_SOURCES) $(wildcard dv/unit/*/*)
	@mkdir -p $(dir $@)
	@echo "coverage: building unit run $*"
	@$(VERILATOR) $(COV_VERILATOR_FLAGS) $(COV_UNIT_CXX_OPT) -j 2 --top-module $(COV_UNIT_TOP_$(call cov_unit_name,$*)) \
		$(COV_UNIT_ARGS_$*) -Mdir $(dir $@) -o tb \
		-f $(or $(COV_UNIT_F_$*),$(call cov_unit_f,$*)) > $(COV_OUT)/unit/$*/build.log 2>&1 || \
		{ tail -n 20 $(COV_OUT)/unit/$*/build.log; exit 1; }

# A unit run passes when it exits with status 0, prints its pass line and no error.
# $(1) unit run, $(2) binary
cov_unit_run = \
	if $(2) +verilator+seed+$(or $(COV_UNIT_SEED_$(1)),1) $(COV_UNIT_PLUSARGS_$(1)) \
		+verilator+coverage+file+$(COV_OUT)/unit/$(1).dat > $(COV_OUT)/unit/$(1).log 2>&1 && \
		grep -Eq "$(COV_UNIT_PASS)" $(COV_OUT)/unit/$(1).log && ! grep -q "%Error" $(COV_OUT)/unit/$(1).log; then \
		echo PASS > $(COV_OUT)/unit/$(1).result; echo "coverage: PASS unit $(1)"; \
	else \
		echo FAIL > $(COV_OUT)/unit/$(1).result; echo "coverage: FAIL unit $(1)"; \
	fi; \
	touch $(COV_OUT)/unit/$(1).dat

$(foreach u,$(COV_UNIT_RUNS),$(eval $(COV_OUT)/unit/$(u).dat: $(COV_OUT)/unit/$(call cov_unit_bin,$(u))/obj/tb ; \
	@$$(call cov_unit_run,$(u),$$<)))

# The report expects the top-level runs of COV_TOP_RUNS and the unit runs, and fails on a
# missing one.
coverage-report:
	@COV_MIN=$(COV_MIN) KNOWN_ISSUES=$(DV_KNOWN_ISSUES) COV_RUNS="$(COV_TOP_RUNS)" COV_UNITS="$(COV_UNIT_RUNS)" \
		COV_POINTS=dv/coverage/gha_cover.sv python3 dv/coverage/report.py $(COV_OUT) $(COV_BUILDS)
