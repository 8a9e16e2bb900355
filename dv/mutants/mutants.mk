# Mutation testing: one-line RTL faults of dv/mutants/mutants.tsv, each in a copy of the tree
BUILD_DIR ?= build

# units whose rows run in CI
MUTANT_UNITS = gha_sf gha_dbuf gha_regs gha_evc gha_snp gha_bie gha_bie_walk gha_dec gha_trk gha_dbg \
	gha_fifo gha_ram_1r1w gha_ram_sp gha_plru gha_set_index gha_secded_enc gha_secded_dec \
	gha_ingress gha_egr gha_axi
MUTANT_JOBS ?= $(shell nproc)
MUTANT_DIR = dv/mutants
MUTANT_PYTHON = PYTHONDONTWRITEBYTECODE=1 python3

.PHONY: mutants mutants-draw mutants-doc mutants-equiv

# IDS="M79,M80" runs only those rows
mutants:
	$(MUTANT_PYTHON) $(MUTANT_DIR)/run.py --build-dir $(BUILD_DIR) --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) \
		$(if $(IDS),--ids "$(IDS)")

# adds rows and never changes one: files that no earlier draw saw, or with UNITS="..." two more rows
# in each unit named, or with FILES="..." two more rows in each unit file named, under a seed of its
# own (MUTANT_SEED, or the next unused one)
mutants-draw:
	$(MUTANT_PYTHON) $(MUTANT_DIR)/draw.py --build-dir $(BUILD_DIR) $(if $(UNITS),--units "$(UNITS)") \
		$(if $(FILES),--files "$(FILES)") $(if $(MUTANT_SEED),--seed $(MUTANT_SEED))

mutants-doc:
	$(MUTANT_PYTHON) $(MUTANT_DIR)/run.py --build-dir $(BUILD_DIR) --doc doc/mutants.rst

# Equivalence proofs of the equivalent and waived rows, for example make mutants-equiv ID=M05, or of all
# of them without ID. A passing proof records the hashes of the files it read in dv/mutants/proofs.tsv,
# which is committed, and make mutants fails once one of those files changes.
MUTANT_PROOF_ROWS = $(shell tail -q -n +2 $(MUTANT_DIR)/equivalent.tsv $(MUTANT_DIR)/waivers.tsv | cut -f 1)

mutants-equiv:
	$(MUTANT_PYTHON) $(MUTANT_DIR)/equiv.py $(BUILD_DIR) $(or $(ID),$(MUTANT_PROOF_ROWS))
