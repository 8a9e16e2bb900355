# Tool commands of the flow; the rest of the build names only these variables.

# simulator: compile and run in one step; exits non-zero on $error or a failed assertion
# We build and simulate on one thread each. make already runs one simulator a core, and the
# simulator's own threads then only add CPU time.
# A later --threads on the same line wins, as in the gate-level runs.
SIM_OPTIONS = --threads 1 --build-threads 1
SIM ?= poppy sim $(SIM_OPTIONS)
SIM_INCDIR = -I
SIM_DEFINE = +define+
SIM_TOP = --top
SIM_SEED = --seed
SIM_FILELIST = -f
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# synthesis read-in check: no latch, loop, undriven or multiply driven net
ELAB_CHECK ?= gatesyn lint --rules chip --no-latches
ELAB_TOP = --top
ELAB_FILELIST = -f
ELAB_TRUSTED = --ours

# the tools above are part of the machine image; fail early when one is missing
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
		command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
