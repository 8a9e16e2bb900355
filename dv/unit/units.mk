# Unit testbenches of the hardest units

include dv/unit/sf/sf.mk
include dv/unit/snp/snp.mk
include dv/unit/dbuf/dbuf.mk
include dv/unit/regs/regs.mk
include dv/unit/trk/trk.mk
include dv/unit/dec/dec.mk
# debug unit: its top-level tests on the small build, for the debug mutant rows, not part of test-unit
include dv/unit/dbg/dbg.mk

.PHONY: test-unit
test-unit: test-unit-sf test-unit-snp test-unit-dbuf test-unit-regs test-unit-trk test-unit-dec test-unit-dbg-alone

# The unit runs of CI that are not made under Verilator for coverage. The first seed of every unit
# testbench and variant runs there (COV_UNIT_RUNS in dv/coverage.mk), and the other seeds and the
# long carry run of the register block run here, with the debug unit's own testbench, which has no
# Verilator run yet.
.PHONY: test-unit-rest
test-unit-rest:
	@status=0; \
	$(MAKE) --no-print-directory test-unit-snp SNP_SEEDS=2 || status=1; \
	$(MAKE) --no-print-directory test-unit-dbuf DBUF_SEEDS="2 3" || status=1; \
	$(MAKE) --no-print-directory test-unit-regs REGS_SEEDS=2 || status=1; \
	$(MAKE) --no-print-directory test-unit-dec DEC_SEEDS=2 || status=1; \
	$(MAKE) --no-print-directory test-unit-dbg-alone || status=1; \
	exit $$status
