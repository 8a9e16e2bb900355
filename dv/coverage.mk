# Line and branch coverage of the RTL under Verilator, included by dv/dv.mk

COV_OUT = $(BUILD_DIR)/coverage
COV_EXCLUSIONS = dv/coverage/exclusions.vlt
COV_MIN = 90
COV_JOBS ?= $(shell nproc)

COV_SOURCES = $(wildcard rtl/*.f rtl/core/*.v rtl/lib/*.v rtl/lib/models/*.v rtl/checkers/*.sv \
	rtl/include/*.vh $(DV_TB_DIR)/*)

COV_VERILATOR_FLAGS = --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style -Irtl/include -I$(DV_TB_DIR) $(COV_EXCLUSIONS)

# Every case is a module named gha_tb_test. One binary a build holds them all, each renamed,
# behind a gha_tb_test that runs the one named by +test.
cov_case_module = gha_tb_case_$(1)

# unit runs: file list, top, defines and plusargs of each
COV_UNIT_RUNS = sf_large sf_small snp_small snp_large dbuf_small dbuf_large regs_small regs_large \
	regs_narrow trk_small trk_large trk_recall bie dec_small dec_large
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
COV_UNIT_ARGS_trk_large = +define+TB_LARGE
COV_UNIT_ARGS_dec_small = -Idv/unit/dec
COV_UNIT_ARGS_dec_large = -Idv/unit/dec +define+GHA_LARGE
COV_UNIT_PLUSARGS_trk_large = +requests=1500
COV_UNIT_PLUSARGS_trk_recall = +recall=100 +rc_delay=400 +delay=15 +requests=1500 +sweep=0 \
	+min_shared_recalls=1 +bank=0
COV_UNIT_SEED_trk_recall = 11
cov_unit_name = $(word 1,$(subst _, ,$(1)))

COV_TOP_DATA = $(foreach b,$(DV_BUILDS),$(foreach t,$(DV_TESTS),$(COV_OUT)/$(b)/$(t).dat))
COV_UNIT_DATA = $(foreach u,$(COV_UNIT_RUNS),$(COV_OUT)/unit/$(u).dat)

.PHONY: coverage coverage-runs coverage-report

# The runs go in parallel in a make of their own, so that a plain "make coverage" uses every core.
coverage:
	@rm -f $(COV_OUT)/*/*.dat $(COV_OUT)/*/*.result
	@$(MAKE) --no-print-directory -k -j $(COV_JOBS) coverage-runs; runs=$$?; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$runs -eq 0 ] && [ $$report -eq 0 ]

# the top-level builds take longest, so they start first
coverage-runs: $(foreach b,$(DV_BUILDS),$(COV_OUT)/$(b)/obj/gha_tb) $(COV_TOP_DATA) $(COV_UNIT_DATA)

# all cases of one build in one file
$(COV_OUT)/%/gha_tb_cases.sv: $(addprefix $(DV_CASE_DIR)/,$(addsuffix .sv,$(DV_TESTS)))
	@mkdir -p $(dir $@)
	@{ \
	for test in $(DV_TESTS); do \
		sed "s/^module gha_tb_test\b/module $(call cov_case_module,$$test)/" $(DV_CASE_DIR)/$$test.sv; \
	done; \
	echo "module gha_tb_test;"; \
	for test in $(DV_TESTS); do echo "  $(call cov_case_module,$$test) u_$$test ();"; done; \
	echo "  task automatic run();"; \
	echo "    string name;"; \
	echo "    if (!\$$value\$$plusargs(\"test=%s\", name)) \$$fatal(1, \"no +test given\");"; \
	echo "    case (name)"; \
	for test in $(DV_TESTS); do echo "      \"$$test\": u_$$test.run();"; done; \
	echo "      default: \$$fatal(1, \"unknown test %s\", name);"; \
	echo "    endcase"; \
	echo "  endtask"; \
	echo "endmodule"; \
	} > $@

$(COV_OUT)/%/obj/gha_tb: $(COV_OUT)/%/gha_tb_cases.sv $(COV_EXCLUSIONS) $(COV_SOURCES) dv/coverage/gha_cover.sv
	@mkdir -p $(dir $@)
	@echo "coverage: building the $* testbench"
	@$(VERILATOR) $(COV_VERILATOR_FLAGS) -j $(COV_JOBS) --top-module gha_tb -Mdir $(dir $@) -o gha_tb \
		-f rtl/gha_$*.f $(DV_TB_FILES) dv/coverage/gha_cover.sv $< > $(COV_OUT)/$*/build.log 2>&1 || \
		{ tail -n 20 $(COV_OUT)/$*/build.log; exit 1; }

# A test that fails still leaves its figures when it ends by $finish. Its result is kept for the
# report, which fails on any failure that the known-issue list does not name.
$(COV_OUT)/large/%.dat: $(COV_OUT)/large/obj/gha_tb
	@$(call cov_top_run,large,$*)

$(COV_OUT)/small/%.dat: $(COV_OUT)/small/obj/gha_tb
	@$(call cov_top_run,small,$*)

# $(1) build, $(2) test
cov_top_run = \
	$(COV_OUT)/$(1)/obj/gha_tb +test=$(2) +verilator+seed+$(call dv_seed,$(2)) \
		$(if $(filter $(2),$(DV_RANDOM_INIT_TESTS)),+verilator+rand+reset+2) \
		+verilator+coverage+file+$(COV_OUT)/$(1)/$(2).dat > $(COV_OUT)/$(1)/$(2).log 2>&1; \
	if grep -q "^TEST PASSED" $(COV_OUT)/$(1)/$(2).log; then \
		echo PASS > $(COV_OUT)/$(1)/$(2).result; echo "coverage: PASS $(1) $(2)"; \
	else \
		echo FAIL > $(COV_OUT)/$(1)/$(2).result; echo "coverage: FAIL $(1) $(2)"; \
	fi; \
	touch $(COV_OUT)/$(1)/$(2).dat

$(COV_OUT)/unit/%/obj/tb: $(COV_EXCLUSIONS) $(COV_SOURCES) $(wildcard dv/unit/*/*)
	@mkdir -p $(dir $@)
	@echo "coverage: building unit run $*"
	@$(VERILATOR) $(COV_VERILATOR_FLAGS) -j 2 --top-module $(COV_UNIT_TOP_$(call cov_unit_name,$*)) \
		$(COV_UNIT_ARGS_$*) -Mdir $(dir $@) -o tb \
		-f $(or $(COV_UNIT_F_$*),$(call cov_unit_f,$*)) > $(COV_OUT)/unit/$*/build.log 2>&1 || \
		{ tail -n 20 $(COV_OUT)/unit/$*/build.log; exit 1; }

$(COV_OUT)/unit/%.dat: $(COV_OUT)/unit/%/obj/tb
	@if $(COV_OUT)/unit/$*/obj/tb +verilator+seed+$(or $(COV_UNIT_SEED_$*),1) $(COV_UNIT_PLUSARGS_$*) \
		+verilator+coverage+file+$@ > $(COV_OUT)/unit/$*.log 2>&1; then \
		echo PASS > $(COV_OUT)/unit/$*.result; echo "coverage: PASS unit $*"; \
	else \
		echo FAIL > $(COV_OUT)/unit/$*.result; echo "coverage: FAIL unit $*"; \
	fi; \
	touch $@

coverage-report:
	@COV_MIN=$(COV_MIN) KNOWN_ISSUES=$(DV_KNOWN_ISSUES) COV_TESTS="$(DV_TESTS)" COV_UNITS="$(COV_UNIT_RUNS)" python3 dv/coverage/report.py $(COV_OUT) \
		$(DV_BUILDS)
