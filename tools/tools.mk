# Commands of the simulator and the synthesis tool
SIMULATOR := poppy
SYNTHESIS := gatesyn

# sim_run: file list, top, seed, extra words, log
sim_run = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) $(4) > $(5) 2>&1

# sim_run_random_state: the same from a random start state of the design under test
sim_run_random_state = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(6) $(4) > $(5) 2>&1

# elab_run: file list, top, log
elab_run = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches -f $(1) > $(3) 2>&1
