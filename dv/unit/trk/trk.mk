# Tracker and back-invalidation unit tests

BUILD_DIR ?= build
TRK_SEED ?= 1
TRK_RECALL_SEED ?= 11
TRK_UNIT_DIR = $(BUILD_DIR)/unit-trk

.PHONY: test-unit-trk test-unit-trk-small test-unit-trk-large test-unit-trk-recall test-unit-bie

test-unit-trk: test-unit-trk-small test-unit-trk-large test-unit-trk-recall test-unit-bie

# small build: random traffic plus the CompAck sweep
test-unit-trk-small:
	mkdir -p $(TRK_UNIT_DIR)
	$(SIM) $(SIM_FILELIST) dv/unit/trk/trk.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_trk \
		$(SIM_SEED) $(TRK_SEED) > $(TRK_UNIT_DIR)/small.log 2>&1; \
		status=$$?; tail -n 4 $(TRK_UNIT_DIR)/small.log; exit $$status

# large build, shorter random run
test-unit-trk-large:
	mkdir -p $(TRK_UNIT_DIR)
	$(SIM) $(SIM_FILELIST) dv/unit/trk/trk.f $(SIM_INCDIR) rtl/include $(SIM_DEFINE)TB_LARGE \
		$(SIM_TOP) tb_trk $(SIM_SEED) $(TRK_SEED) +requests=1500 > $(TRK_UNIT_DIR)/large.log 2>&1; \
		status=$$?; tail -n 4 $(TRK_UNIT_DIR)/large.log; exit $$status

# long recall snoops against short, sparse requests, so recalls spill into the shared pool,
# with every bank free so that the handoffs do not thin out the recalls, and no stashes, which the
# other runs drive and which here thin out the recalls that reach the shared pool
test-unit-trk-recall:
	mkdir -p $(TRK_UNIT_DIR)
	$(SIM) $(SIM_FILELIST) dv/unit/trk/trk.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_trk $(SIM_SEED) $(TRK_RECALL_SEED) \
		+recall=100 +rc_delay=400 +delay=15 +arrive=10 +requests=1500 +sweep=0 +min_shared_recalls=1 +bank=0 +stash=0 \
		> $(TRK_UNIT_DIR)/recall.log 2>&1; \
		status=$$?; tail -n 4 $(TRK_UNIT_DIR)/recall.log; exit $$status

test-unit-bie:
	mkdir -p $(TRK_UNIT_DIR)
	$(SIM) $(SIM_FILELIST) dv/unit/trk/bie.f $(SIM_INCDIR) rtl/include $(SIM_TOP) tb_bie \
		$(SIM_SEED) $(TRK_SEED) > $(TRK_UNIT_DIR)/bie.log 2>&1; \
		status=$$?; tail -n 4 $(TRK_UNIT_DIR)/bie.log; exit $$status
