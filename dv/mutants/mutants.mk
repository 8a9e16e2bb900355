# Mutation testing: one-line RTL faults from dv/mutants/mutants.tsv against the unit tests
BUILD_DIR ?= build

# units whose rows run; a unit joins in the landing where its own tests first pass
MUTANT_UNITS = gha_sf gha_dbuf gha_regs gha_evc gha_snp gha_bie gha_dec gha_trk \
	gha_fifo gha_ram_1r1w gha_ram_sp gha_plru gha_set_index gha_secded_enc gha_secded_dec \
	gha_ingress gha_egr gha_axi
MUTANT_JOBS ?= $(shell nproc)
MUTANT_DIR = dv/mutants

.PHONY: mutants mutants-draw mutants-doc mutants-equiv

mutants:
	python3 $(MUTANT_DIR)/run.py --build-dir $(BUILD_DIR) --units "$(MUTANT_UNITS)" \
		--jobs $(MUTANT_JOBS)

# adds rows for unit files that no earlier draw saw; never changes a row
mutants-draw:
	python3 $(MUTANT_DIR)/draw.py --build-dir $(BUILD_DIR)

mutants-doc:
	python3 $(MUTANT_DIR)/run.py --build-dir $(BUILD_DIR) --doc-only --doc doc/mutants.rst

# equivalence proof of one surviving row, for example make mutants-equiv ID=M05
mutants-equiv:
	python3 $(MUTANT_DIR)/equiv.py --build-dir $(BUILD_DIR) $(ID)
