# Synthesis and timing at the slow corner, on ASAP7 RVT cells and the RAM macros

SYNTH ?= gatesyn
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_SDC ?= syn/gha.sdc
SYNTH_THREADS ?= 4
SYNTH_EFFORT ?= medium
SYNTH_PATHS ?= 50
SYNTH_MEMORY_MAX_BITS ?= 4096
# set to write the inner stages for the equivalence checker into the report folder
SYNTH_STAGES ?=
# modules read as black boxes
SYNTH_BLACKBOXES ?=
BUILD_DIR ?= build

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF_DIR = $(ASAP7_DIR)/lef

# cells first, macros last: the first library sets the time unit
SYNTH_CELL_LIBS = \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_MACROS = fakeram7_256x256 fakeram_256x128 fakeregfile_128x64 \
	fakeregfile_64x64 fakeregfile_32x46
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LEFS = $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
	$(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(addprefix $(ASAP7_LEF_DIR)/,$(addsuffix .lef,$(SYNTH_MACROS)))

# the same cells as the layout platform bars
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Each build has its own list. A unit is read from every RTL source and keeps
# its own parameter defaults, which are those of the large build.
SYNTH_FILES_large ?= rtl/gha_large_synth.f
SYNTH_FILES_small ?= rtl/gha_small_synth.f
SYNTH_UNIT_SOURCES = $(wildcard rtl/lib/*.v) $(filter-out rtl/core/gha_top.v,$(wildcard rtl/core/*.v))

# top, file list, report folder
define synth_run
	@test -f $(firstword $(SYNTH_CELL_LIBS)) || { echo "no ASAP7 libraries below $(ASAP7_DIR)" >&2; exit 1; }
	@mkdir -p $(3)
	$(SYNTH) $(SYNTH_SCRIPT) top=$(1) files=$(2) sdc=$(SYNTH_SDC) out=$(3) \
		libs="$(SYNTH_LIBS)" lefs="$(SYNTH_LEFS)" dont_use="$(SYNTH_DONT_USE)" \
		threads=$(SYNTH_THREADS) effort=$(SYNTH_EFFORT) paths=$(SYNTH_PATHS) \
		memory_limit=$(SYNTH_MEMORY_MAX_BITS) $(if $(SYNTH_STAGES),stages=$(3)/stages) \
		$(if $(SYNTH_BLACKBOXES),blackboxes="$(SYNTH_BLACKBOXES)") \
		> $(3)/synth.log 2>&1 || { tail -n 40 $(3)/synth.log >&2; exit 1; }
	@grep -h 'FLOW-04[0-2]' $(3)/synth.log >> $(3)/summary.txt || true
	@cat $(3)/summary.txt
endef

.PHONY: synth synth-large synth-small synth-unit synth-paths-large

synth: synth-large

synth-large synth-small: synth-%:
	$(call synth_run,gha_top,$(SYNTH_FILES_$*),$(BUILD_DIR)/synth-$*)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=gha_sf" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth-$(UNIT)
	@printf '%s\n' '+incdir+rtl/include' $(SYNTH_UNIT_SOURCES) > $(BUILD_DIR)/synth-$(UNIT)/sources.f
	$(call synth_run,$(UNIT),$(BUILD_DIR)/synth-$(UNIT)/sources.f,$(BUILD_DIR)/synth-$(UNIT))

# Path list of the last `make synth-large`: its failing ideal-clock endpoints grouped by unit and
# start, with the worst path of each group timed again and its wide nets counted out.
SYNTH_PATHS_DIR = $(BUILD_DIR)/synth-large

synth-paths-large:
	@test -f $(SYNTH_PATHS_DIR)/failing.rpt || { echo "no synthesis run in $(SYNTH_PATHS_DIR)" >&2; exit 1; }
	python3 tools/synth_paths.py groups $(SYNTH_PATHS_DIR)/failing.rpt $(SYNTH_PATHS_DIR)/path_ends.txt
	$(SYNTH) tools/synth_paths.tcl netlist=$(SYNTH_PATHS_DIR)/gha_top.v top=gha_top sdc=$(SYNTH_SDC) \
		libs="$(SYNTH_LIBS)" lefs="$(SYNTH_LEFS)" ends=$(SYNTH_PATHS_DIR)/path_ends.txt \
		out=$(SYNTH_PATHS_DIR)/paths.rpt > $(SYNTH_PATHS_DIR)/paths.log 2>&1 \
		|| { tail -n 20 $(SYNTH_PATHS_DIR)/paths.log >&2; exit 1; }
	python3 tools/synth_paths.py rows $(SYNTH_PATHS_DIR)/failing.rpt $(SYNTH_PATHS_DIR)/paths.rpt \
		| tee $(SYNTH_PATHS_DIR)/path_list.tsv
