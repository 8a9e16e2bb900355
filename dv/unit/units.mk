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
test-unit: test-unit-sf test-unit-snp test-unit-dbuf test-unit-regs test-unit-trk test-unit-dec
