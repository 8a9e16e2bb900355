# formal: SymbiYosys proofs at small sizes, one .sby file a unit and one task a proof
#
# The proofs run side by side, one a core. sby exits non-zero on a failed, undecided or timed-out
# proof, so any of those fails the target.

BUILD_DIR ?= build
FORMAL_DIR = $(BUILD_DIR)/formal
FORMAL_JOBS ?= $(shell nproc)

# unit.task, or the unit alone for a file without tasks; the longest first, so that on few cores
# the last proof to start is a short one
FORMAL_PROOFS = gha_trk_chain.once gha_dbuf.exec gha_trk_close.n128 gha_trk_chain.progress gha_trk_chain.order \
	gha_ingress.order gha_dbuf_alu.minmax gha_trk_chain.place gha_ingress.offer gha_ingress.throttle gha_ingress.credit \
	gha_dbuf_alu.compare gha_fifo.depth4 gha_dbuf_alu.add gha_dbuf_alu.logic gha_dbuf_alu.swap \
	gha_trk_close.n32 gha_trk_close.hold128 gha_trk_close.hold32 gha_sf gha_dbuf.beat1 gha_dbuf.beat0 gha_fifo.depth3 \
	gha_dbuf.stash0 gha_dbuf.stash1

# written but undecided within their limit so far, so left out of the formal target; the handoff
# check has reached 20 cycles from reset of its bound of 40
FORMAL_UNDECIDED = gha_handoff.prove

# checks whose induction step fails, run by hand
FORMAL_FAILING =

# cover traces of the harnesses, run by hand
FORMAL_REACH = gha_trk_chain.reach gha_trk_chain.link gha_trk_chain.run gha_trk_chain.pass_append gha_trk_chain.run_recall \
	gha_dbuf.reach gha_dbuf.exec_reach gha_dbuf_alu.reach gha_trk_close.reach gha_trk_close.reach_hold \
	gha_handoff.reach gha_dbuf.stash_reach

# bounded checks of the plain close bound with held recall wakes, run by hand; every one but
# delay is expected to fail, and the schedules give a fixed run that the solver confirms
FORMAL_BOUNDED = gha_trk_close.plain gha_trk_close.delay gha_trk_close.timed gha_trk_close.sched32 \
	gha_trk_close.sched128

formal_unit = $(word 1,$(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))

.PHONY: formal formal-proofs $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_UNDECIDED) $(FORMAL_FAILING) $(FORMAL_REACH) \
	$(FORMAL_BOUNDED))

formal:
	@rm -f $(FORMAL_DIR)/*.result
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) formal-proofs; \
	passed=$$(grep -l PASS $(FORMAL_DIR)/*.result 2>/dev/null | wc -l); \
	failed=$$(( $(words $(FORMAL_PROOFS)) - passed )); \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-proofs: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_UNDECIDED) $(FORMAL_FAILING) $(FORMAL_REACH) $(FORMAL_BOUNDED)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@unit=$(call formal_unit,$*); task=$(call formal_task,$*); start=$$(date +%s); \
	sby -f -d $(FORMAL_DIR)/$* formal/$$unit.sby $$task > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	status=$$(grep -ho "DONE ([A-Z]*" $(FORMAL_DIR)/$*.log | tail -n 1 | cut -c7-); \
	mode=$$(sed -n -e "s/^\($$task: \)\{0,1\}\(mode [a-z]*\|depth [0-9]*\)$$/\2/p" formal/$$unit.sby | tail -n 2 | tr '\n' ' '); \
	echo "formal $*: $${status:-NO RESULT}, $$mode$$(( $$(date +%s) - start )) s, exit $$rc"; \
	if [ $$rc -eq 0 ] && [ "$$status" = "PASS" ]; then echo PASS > $(FORMAL_DIR)/$*.result; \
	else echo FAIL > $(FORMAL_DIR)/$*.result; exit 1; fi
