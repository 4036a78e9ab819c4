# Commands of the simulator and the synthesis tool
SIMULATOR := poppy
SYNTHESIS := gatesyn

# sim_run: source words, top, seed, extra words, log
sim_run = $(SIMULATOR) sim $(1) --top $(2) --seed $(3) $(4) > $(5) 2>&1

# sim_run_random_state: the same from a random start state of the design under test
sim_run_random_state = $(SIMULATOR) sim $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(6) $(4) > $(5) 2>&1

# elab_run: file list, top, log
elab_run = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches $(foreach m,$(MACRO_MODELS),--ours $(m)) -f $(1) > $(3) 2>&1

# A log line of this form is a compile error, which never counts as a caught fault
SIM_BUILD_ERROR := :[0-9]+: error:

# The simulator and synthesis tool come with the machine image
tools-check:
	@command -v $(SIMULATOR) > /dev/null || { echo "missing tool: $(SIMULATOR)"; exit 1; }
	@command -v $(SYNTHESIS) > /dev/null || { echo "missing tool: $(SYNTHESIS)"; exit 1; }
