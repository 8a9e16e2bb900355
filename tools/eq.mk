# Equivalence of netlists against their RTL, with eqcheck

EQ_RUN = tools/eq_run.sh
EQ_OUT = $(BUILD_DIR)/eq
EQ_THREADS ?= 2
# wall-clock budget of one job; a job that runs out of it ends undecided and fails
EQ_BUDGET_S ?= 1200
export EQ_THREADS EQ_BUDGET_S

EQ_CELL_LIBS = $(SYNTH_CELL_LIBS)
EQ_BOX_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

# every unit that gha_top instantiates, each synthesized alone with the large build's parameters
EQ_UNITS = gha_ingress gha_sf gha_trk gha_dec gha_snp gha_bie gha_bie_walk gha_dbuf gha_axi \
	gha_egr gha_evc gha_regs gha_dbg

# The small build's netlist; point it at the routed netlist of the layout flow.
# The stages of the synthesis run that made it guide the proof.
EQ_SMALL_NETLIST ?= $(BUILD_DIR)/synth-small/gha_top.v
EQ_SMALL_STAGES ?= $(BUILD_DIR)/synth-small/stages
# job folder, so that the synthesized and the routed netlist keep their results apart
EQ_SMALL_JOB ?= small

.PHONY: equiv equiv-large equiv-top equiv-small equiv-large-flat $(addprefix equiv-unit-,$(EQ_UNITS))

equiv: equiv-large equiv-small

# One unit: synthesis with stages, then the proof. The old result goes first,
# so that a failed synthesis leaves none.
$(addprefix equiv-unit-,$(EQ_UNITS)): equiv-unit-%:
	rm -rf $(EQ_OUT)/$*
	$(MAKE) --no-print-directory synth-unit UNIT=$* SYNTH_STAGES=1 SYNTH_THREADS=$(EQ_THREADS)
	$(EQ_RUN) $(EQ_OUT)/$* $* $(BUILD_DIR)/synth-$*/$*.v $(BUILD_DIR)/synth-$*/stages \
		"$(EQ_CELL_LIBS)" "$(EQ_BOX_LIBS)" "" -f $(BUILD_DIR)/synth-$*/sources.f

# the large build's top with every unit a black box: the wiring and glue between the units
equiv-top: SYNTH_STAGES = 1
equiv-top: SYNTH_BLACKBOXES = $(EQ_UNITS)
equiv-top: SYNTH_THREADS = $(EQ_THREADS)
equiv-top:
	rm -rf $(EQ_OUT)/top
	$(call synth_run,gha_top,$(SYNTH_FILES_large),$(BUILD_DIR)/synth-top)
	$(EQ_RUN) $(EQ_OUT)/top gha_top $(BUILD_DIR)/synth-top/gha_top.v $(BUILD_DIR)/synth-top/stages \
		"$(EQ_CELL_LIBS)" "$(EQ_BOX_LIBS)" "--boxes-by-parameters $(addprefix --blackbox ,$(EQ_UNITS))" -f $(SYNTH_FILES_large)

# Every job runs even when one fails, so that the summary lists them all.
equiv-large:
	@for job in $(addprefix unit-,$(EQ_UNITS)) top; do \
		$(MAKE) --no-print-directory equiv-$$job || true; \
	done
	@$(call eq_summary,$(EQ_UNITS) top)

# the whole large build in one job, which takes some 40 minutes and 6 GB
EQ_FLAT_BUDGET_S ?= 3600

equiv-large-flat: SYNTH_STAGES = 1
equiv-large-flat: SYNTH_THREADS = $(EQ_THREADS)
equiv-large-flat:
	rm -rf $(EQ_OUT)/large-flat
	$(call synth_run,gha_top,$(SYNTH_FILES_large),$(BUILD_DIR)/synth-large)
	EQ_BUDGET_S=$(EQ_FLAT_BUDGET_S) $(EQ_RUN) $(EQ_OUT)/large-flat gha_top $(BUILD_DIR)/synth-large/gha_top.v \
		$(BUILD_DIR)/synth-large/stages "$(EQ_CELL_LIBS)" "$(EQ_BOX_LIBS)" "" -f $(SYNTH_FILES_large) || true
	@$(call eq_summary,large-flat)

equiv-small:
	$(EQ_RUN) $(EQ_OUT)/$(EQ_SMALL_JOB) gha_top $(EQ_SMALL_NETLIST) $(EQ_SMALL_STAGES) \
		"$(EQ_CELL_LIBS)" "$(EQ_BOX_LIBS)" "" -f $(SYNTH_FILES_small) || true
	@$(call eq_summary,$(EQ_SMALL_JOB))

# result lines of the named jobs; fails unless every one was proved
define eq_summary
	failed=0; \
	for job in $(1); do \
		if [ -f $(EQ_OUT)/$$job/result ]; then \
			read verdict code seconds rule < $(EQ_OUT)/$$job/result; \
		else \
			verdict=MISSING; code=none; seconds=0; rule=; \
		fi; \
		printf "%-14s %-10s exit %-4s %6s s  %s\n" $$job $$verdict $$code $$seconds "$$rule"; \
		[ "$$verdict" = PROVED ] || failed=$$((failed + 1)); \
	done; \
	echo "$$failed not proved"; \
	[ $$failed -eq 0 ]
endef
