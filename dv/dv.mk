# Top-level tests of the home agent, included by the top Makefile

DV_TB_DIR = dv/tb
DV_CASE_DIR = dv/tests/cases
DV_OUT = $(BUILD_DIR)/dv
DV_BUILDS = large small
DV_KNOWN_ISSUES = dv/known_issues.txt

DV_TB_FILES = $(addprefix $(DV_TB_DIR)/, \
	gha_tb_pkg.sv \
	gha_tb_ram_shadow.sv \
	gha_tb_bind.sv \
	gha_tb_inclusion_check.sv \
	gha_tb_mesh_port.sv \
	gha_tb_axi_mem.sv \
	gha_tb_apb_master.sv \
	gha_tb_dbg.sv \
	gha_tb_twin.sv \
	gha_tb.sv)

DV_TESTS = $(sort $(basename $(notdir $(wildcard $(DV_CASE_DIR)/*.sv))))
DV_FIGURE_TESTS = latency_figure throughput_cold throughput_full throughput_full_sf hot_line hot_line_modified dbg_trace_latency \
	atomic_hot_counter stash_latency stash_stream stash_slow_target
DV_RANDOM_INIT_TESTS = random_init

# unlisted snoop fields, stray beats of a stash target, the hot line under requester delays
DV_FIGURE_TESTS += hot_line_delays
DV_SEED_snoop_fields = 211
DV_SEED_stash_stray_data = 223
DV_SEED_hot_line_delays = 227
DV_SEED_write_full_wildcard = 229

# fixed seed of each test; tests not listed run with seed 1
DV_SEED_random_traffic = 11
DV_SEED_random_contention = 23
DV_SEED_random_recall = 37
DV_SEED_random_init = 41
DV_SEED_reset_mid_traffic = 53
DV_SEED_axi_backpressure = 59
DV_SEED_axi_backpressure_pool = 59
DV_SEED_what_if_traffic = 61
DV_SEED_hot_line_mixed = 67
DV_SEED_dbg_random_programs = 61
DV_SEED_dbg_trace = 67
DV_SEED_dbg_non_intrusion = 71
DV_SEED_dbg_non_intrusion_atomics = 79
DV_SEED_dbg_events = 73
DV_SEED_random_stash = 151
DV_SEED_stash_reset_traffic = 157
DV_SEED_stash_random_bcast = 163
DV_SEED_stash_random_ways = 173
DV_SEED_stash_random_throttle = 181
DV_SEED_stash_reset_mid_flow = 193
DV_SEED_stash_dbg_non_intrusion = 197
DV_SEED_atomic_owner_read_error = 211
DV_SEED_wildcard_write_unique = 223
DV_SEED_wildcard_lost_line = 227
DV_SEED_wildcard_full_set = 229
DV_SEED_wildcard_full_set_mix = 233
dv_seed = $(or $(DV_SEED_$(1)),1)

# testbench defines of a test: the second home of the cycle-identity check
DV_DEFINES_dbg_non_intrusion = GHA_TB_TWIN
DV_DEFINES_dbg_non_intrusion_atomics = GHA_TB_TWIN
DV_DEFINES_stash_dbg_non_intrusion = GHA_TB_TWIN

# tests that run on several fixed seeds, each its own result (TEST.seedN)
DV_SEEDS_random_recall = 37 1 2 3 4 5 6 7 8 9
DV_SEEDS_dom_exit_traffic = 61 67 71
DV_SEEDS_random_atomics = 83 89 97 101
DV_SEEDS_atomic_recall_mix = 103 107 109 113
DV_SEEDS_atomic_contention = 127 131 137 139
DV_SEEDS_stash_random_bcast = 163 167
DV_SEEDS_stash_random_ways = 173 179
DV_SEEDS_stash_random_throttle = 181 191

TEST ?= smoke
BUILD ?= large
SEED ?= $(call dv_seed,$(TEST))

# simulator command line: $(1) build, $(2) test, $(3) seed
dv_sim = $(SIM) $(SIM_INCDIR) rtl/include $(SIM_INCDIR) $(DV_TB_DIR) \
	$(SIM_FILELIST) rtl/gha_$(1).f $(DV_TB_FILES) $(DV_CASE_DIR)/$(2).sv \
	$(if $(filter $(2),$(DV_RANDOM_INIT_TESTS)),$(call SIM_RANDOM_INIT,$(3),gha_top)) \
	$(addprefix $(SIM_DEFINE),$(DV_DEFINES_$(2))) \
	$(SIM_TOP) gha_tb $(SIM_SEED) $(3)

# runs of a test, TEST or TEST.seedN for each of its seeds
dv_runs = $(if $(DV_SEEDS_$(1)),$(addprefix $(1).seed,$(DV_SEEDS_$(1))),$(1))
dv_results = $(patsubst %,$(DV_OUT)/$(1)/%.result,$(call dv_runs,$(2)))

# The longest runs are listed first so that a parallel make starts them first and they do not
# finish last, by the CPU time of one run in the tool that makes it in CI (verification page, Run
# time). Every test still runs once a build and seed.
DV_LONG_TESTS = $(filter dbg_trace dbg_random_programs dom_exit_two atomic_walk_lone_slow_b axi_error_retry \
	atomic_walk_wildcard_run dom_exit_traffic dbg_non_intrusion throughput_full_sf dbg_non_intrusion_atomics \
	dom_exit_late_activity busy_victim_chains dom_exit_reset mem_order_random recall_tracker_reuse atomic_ops_edges \
	dbg_events atomic_recall_mix evc_clear_cycle recall_wake_held atomic_contention dom_exit_tracker_wait \
	dom_exit_idle stash_stream stash_dbg_non_intrusion,$(DV_TESTS))
DV_ORDER = $(DV_LONG_TESTS) $(filter-out $(DV_LONG_TESTS),$(DV_TESTS))
DV_RESULTS = $(foreach t,$(DV_ORDER),$(foreach b,$(DV_BUILDS),$(call dv_results,$(b),$(t))))

# Split of the top-level runs in CI. A test runs in the simulator on one build and under Verilator
# with coverage on the other, with every seed in both (dv/coverage.mk). Most cases are short, and the
# simulator's compile of each run then costs more than a Verilator run of the large build, so a case
# runs in the simulator on the small build unless it is listed in DV_SIM_LARGE_TESTS. Those cost less
# the other way round, by the CPU time of their runs (verification page, Run time), and the two with
# the second home keep its binary on the small build, where it compiles in half the time. A test can
# name both builds in DV_SIM_BUILD_<test> to stay out of Verilator.
DV_SIM_BUILD = small
DV_SIM_LARGE_TESTS = atomic_walk_lone_slow_b atomic_walk_wildcard_run axi_error_retry busy_victim_chains \
	dbg_non_intrusion dbg_non_intrusion_atomics dbg_random_programs dbg_trace dom_exit_idle \
	dom_exit_late_activity dom_exit_reset dom_exit_traffic dom_exit_two evc_clear_cycle recall_tracker_reuse \
	recall_wake_held throughput_full_sf stash_stream stash_dbg_non_intrusion stash_drop_target
# The exit walk beside a saturated request port runs long on the large build, where it runs in the
# simulator like the other exit cases.
DV_SIM_LARGE_TESTS += dom_exit_walk_share

dv_sim_builds = $(or $(DV_SIM_BUILD_$(1)),$(if $(filter $(1),$(DV_SIM_LARGE_TESTS)),large),$(DV_SIM_BUILD))
dv_cov_builds = $(filter-out $(call dv_sim_builds,$(1)),$(DV_BUILDS))

# runs of a test in CI: a test with several seeds also runs its fixed seed, which the coverage
# runs have always used
dv_ci_runs = $(call dv_runs,$(1)) $(if $(DV_SEEDS_$(1)),$(if $(filter $(call dv_seed,$(1)),$(DV_SEEDS_$(1))),,$(1).seed$(call dv_seed,$(1))))

# results of CI in the order of DV_ORDER, and the files that make them (coverage data under Verilator)
CI_RESULTS = $(foreach t,$(DV_ORDER),$(foreach b,$(call dv_sim_builds,$(t)),$(patsubst %,$(DV_OUT)/$(b)/%.result,$(call dv_ci_runs,$(t)))) \
	$(foreach b,$(call dv_cov_builds,$(t)),$(patsubst %,$(COV_OUT)/$(b)/%.result,$(call dv_ci_runs,$(t)))))
CI_RUNS = $(patsubst $(COV_OUT)/%.result,$(COV_OUT)/%.dat,$(CI_RESULTS))

# build, test and seed of a result stem such as large/random_recall.seed37
dv_stem_build = $(word 1,$(subst /, ,$(1)))
dv_stem_test = $(basename $(notdir $(1)))
dv_stem_seed = $(or $(subst .seed,,$(suffix $(notdir $(1)))),$(call dv_seed,$(call dv_stem_test,$(1))))

.PHONY: test-top test-top-one figures dv-force tb-verilator

dv-force:

# One run writes PASS or FAIL into its result file and never stops make,
# so that every test runs and the summary sees them all.
$(DV_OUT)/%.result: dv-force
	@mkdir -p $(dir $@)
	@build=$(call dv_stem_build,$*); test=$(notdir $*); \
	if $(call dv_sim,$(call dv_stem_build,$*),$(call dv_stem_test,$*),$(call dv_stem_seed,$*)) \
		> $(DV_OUT)/$*.log 2>&1 && grep -q "^TEST PASSED" $(DV_OUT)/$*.log; then \
		echo PASS > $@; echo "PASS $$build $$test"; \
	else \
		echo FAIL > $@; echo "FAIL $$build $$test (log $(DV_OUT)/$*.log)"; \
	fi

# Summary of a list of result files, from either tool. A missing result counts as a failure.
# Known issues are listed as "test build reason", build being large, small or both.
dv_summary = \
	passed=0; failed=0; known=0; \
	for result in $(1); do \
		run=$$(basename $$result .result); \
		test=$${run%%.seed*}; \
		build=$$(basename $$(dirname $$result)); \
		case $$result in $(COV_OUT)/*) tool=Verilator;; *) tool=simulator;; esac; \
		if [ -f $$result ] && grep -q PASS $$result; then \
			passed=$$((passed + 1)); \
		elif [ -f $(DV_KNOWN_ISSUES) ] && grep -Eq "^$$test +($$build|both) " $(DV_KNOWN_ISSUES); then \
			known=$$((known + 1)); echo "known issue: $$build $$run ($$tool)"; \
		else \
			failed=$$((failed + 1)); \
			echo "failed: $$build $$run ($$tool, $$([ -f $$result ] && echo log $${result%.result}.log || echo no result))"; \
		fi; \
	done; \
	echo "$$known known issues"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-top: $(DV_RESULTS)
	@$(call dv_summary,$(DV_RESULTS))

test-top-one:
	@mkdir -p $(DV_OUT)/$(BUILD)
	$(call dv_sim,$(BUILD),$(TEST),$(SEED)) 2>&1 | tee $(DV_OUT)/$(BUILD)/$(TEST).log
	@! grep -q "^ERROR" $(DV_OUT)/$(BUILD)/$(TEST).log
	@grep -q "^TEST PASSED" $(DV_OUT)/$(BUILD)/$(TEST).log

figures: $(foreach b,$(DV_BUILDS),$(foreach t,$(DV_FIGURE_TESTS),$(DV_OUT)/$(b)/$(t).result))
	@for b in $(DV_BUILDS); do \
		for t in $(DV_FIGURE_TESTS); do \
			grep -h "^FIGURE" $(DV_OUT)/$$b/$$t.log | sed "s/^/$$b: /"; \
		done; \
	done

# The testbench must also build under Verilator, where coverage is measured.
VERILATOR ?= verilator
DV_VERILATOR_FLAGS = --binary --timing --assert -j $(shell nproc) -Wno-fatal -Wno-lint -Wno-style \
	--top-module gha_tb -Irtl/include -I$(DV_TB_DIR)

tb-verilator:
	@mkdir -p $(DV_OUT)/verilator-$(BUILD)
	$(VERILATOR) $(DV_VERILATOR_FLAGS) -Mdir $(DV_OUT)/verilator-$(BUILD) \
		-f rtl/gha_$(BUILD).f $(DV_TB_FILES) $(DV_CASE_DIR)/$(TEST).sv -o gha_tb
	$(DV_OUT)/verilator-$(BUILD)/gha_tb +verilator+seed+$(SEED) | tee $(DV_OUT)/verilator-$(BUILD)/$(TEST).log
	@grep -q "^TEST PASSED" $(DV_OUT)/verilator-$(BUILD)/$(TEST).log

include dv/coverage.mk
