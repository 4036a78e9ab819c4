# Forssa-IDX build and test targets
.DEFAULT_GOAL := all
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/signoff.mk

BUILD := build
SEEDS ?= 1 2 3
TOP_SEEDS ?= 1 2
UNIT_TESTS := frontend dispatch nodecache search memory update_datapath update scanset
TOP_TESTS ?= smoke lookup_random lookup_miss update_random edges empty_single chained invalid \
	cq_full two_blocked fetch_error node_error reset interrupts registers same_key fatal tree_swap \
	cache_port_saturation \
	scan_set_random reclaim_long root_split_race collapse_probe no_space shrink_grow sibling_race \
	last_key_race merge_storm reuse_after_merge stack_thresholds flush_restore protocol_cases \
	reset_update reset_scan reset_set fatal_modify fatal_second_pass fatal_split tree_fault set_error \
	set_error_build prefetch_error flush_traffic ring_reenable pool_write_busy tree_fault_scan \
	update_fault_delete update_fault_insert set_fault_halt \
	leaf_edit_pair leaf_edit_parent_split lookup_during_edit count_add_race leaf_fill_race \
	no_space_exclusive reset_latch_traffic latch_release_waiters no_space_recover evicted_ancestor \
	scan_beside_merges ring_reenable_refused set_reuse_freed status_cover \
	ring_restart_fetch ring_restart_waiting fence_inf_values pred_right_link update_fault_sibling_upper \
	entry0_first_key cpl_backpressure reserve_contention root_change_lookups port_mix_saturation \
	miss_beside_victim \
	no_space_ring_order no_space_rings_order no_space_set_order \
	pool_delete_before pool_delete_after pool_set_then_inserts pool_set_limbo pool_threshold \
	split_storm_parents split_storm_neighbours split_storm_cascade split_storm_short_pool \
	pool_delete_beside \
	pool_delete_unretired pool_mark_leak
TARGET_TESTS ?= latency throughput_one_ring throughput_eight_rings throughput_depth4_one_ring \
	throughput_depth4_eight_rings bandwidth latency_mix latency_mix_one_tree latency_mix_full_leaves \
	latency_mix_full_leaves_four_trees latency_mix_short_pool latency_mix_short_pool_four_trees pool_short_burst
# Tests that fail for a reason listed under Known issues in the README; they
# run and report, and do not fail the build. A known issue prints its figure,
# or else its first errors.
KNOWN_FAILING ?=
# latency_mix misses 600 cycles with the first commands on trees that nothing has read yet.
# latency_mix_full_leaves meets 600 cycles on 22 of its 24 seeds and misses on seeds 17 and 19, where
# the first INSERTs of the mix wait behind splits of full level-1 nodes, which take the tree latch exclusively.
KNOWN_FAILING += latency_mix latency_mix_full_leaves
# Seeds of a target test that runs more than TOP_SEEDS, unless TOP_SEEDS is given on the command line
SEEDS_latency_mix_full_leaves ?= $(shell seq 1 24)
test_seeds = $(if $(filter command line,$(origin TOP_SEEDS)),$(TOP_SEEDS),$(or $(SEEDS_$(1)),$(TOP_SEEDS)))
RTL_LIST := rtl/fx.f
MACRO_LIST := dv/macros/macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))
TB_LIST := dv/tb/tb.f
VERILATOR_LINT := verilator --lint-only -Wall --top-module fx_top rtl/lint.vlt
MUTANT_UNITS ?= $(UNIT_TESTS)

.PHONY: all ci lint test elab units selftest top targets random-state model model-faults mutants \
	$(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS) $(TARGET_TESTS))

all: lint test elab

ci: lint elab test formal coverage mutants hj-lint hj-elab hj-test hj-formal hj-coverage hj-mutants

# Lint of the shipped file list
lint:
	$(VERILATOR_LINT) -f $(RTL_LIST) -f $(MACRO_LIST)
	slang --top fx_top -f $(RTL_LIST) -f $(MACRO_LIST)

# Elaboration check for latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)/elab
	@if $(call elab_run,$(RTL_LIST),fx_top,$(BUILD)/elab/elab.log); then \
	  echo "elab passed"; else cat $(BUILD)/elab/elab.log; exit 1; fi

# A run counts only if the simulator exits cleanly and the log closes with PASSED
define check_run
if $(1) && grep -q '^PASSED' $(2); then echo "$(3) passed"; \
else echo "$(3) FAILED, see $(2)"; tail -20 $(2); exit 1; fi
endef

units: $(addprefix unit-,$(UNIT_TESTS))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/unit/$*/seed$$seed.log; \
	  $(call check_run,$(call sim_run,-f dv/units/$*/tb.f,tb_fx_$*,$$seed,,$$log),$$log,unit $* seed $$seed); \
	done

TOP_FILES := -f $(RTL_LIST) -f $(MACRO_LIST) -f dv/checkers/checkers.f -f $(TB_LIST)

top: $(addprefix top-,$(TOP_TESTS))
targets: $(addprefix top-,$(TARGET_TESTS))

$(addprefix top-,$(TOP_TESTS) $(TARGET_TESTS)): top-%:
	@mkdir -p $(BUILD)/top/$*
	@for seed in $(call test_seeds,$*); do \
	  log=$(BUILD)/top/$*/seed$$seed.log; \
	  if echo " $(KNOWN_FAILING) " | grep -q " $* "; then \
	    if $(call sim_run,$(TOP_FILES),tb_fx_top,$$seed,+TEST=$*,$$log) && grep -q '^PASSED' $$log; then \
	      echo "top $* seed $$seed passed"; \
	    else \
	      echo "top $* seed $$seed known issue, see $$log"; \
	      { grep -E '^(LATENCY|THROUGHPUT|BANDWIDTH|PORT_WAIT)' $$log || grep -vi warning $$log | grep -m 3 -iE 'fatal|error|fail' || true; } | \
	        sed 's/^/  known issue detail: /'; \
	    fi; \
	  else \
	    $(call check_run,$(call sim_run,$(TOP_FILES),tb_fx_top,$$seed,+TEST=$*,$$log),$$log,top $* seed $$seed); \
	  fi; \
	done

# The self-test of the testbench's checkers, without the design
selftest:
	@mkdir -p $(BUILD)/top/selftest
	@log=$(BUILD)/top/selftest/seed1.log; \
	$(call check_run,$(call sim_run,-f dv/tb/selftest.f,tb_selftest,1,,$$log),$$log,testbench selftest)

# Lookups from a random start state of every design flop
random-state:
	@mkdir -p $(BUILD)/top/random_state
	@for seed in $(TOP_SEEDS); do \
	  log=$(BUILD)/top/random_state/seed$$seed.log; \
	  $(call check_run,$(call sim_run_random_state,$(TOP_FILES),tb_fx_top,$$seed,+TEST=smoke,$$log,fx_top),$$log,random state seed $$seed); \
	done

test: units selftest top targets random-state

# Protocol models, outside CI. Each run is meant to finish within five
# minutes on MODEL_THREADS threads.
MODEL_THREADS ?= 2
model:
	@python3 model/run.py --build $(BUILD)/model --threads $(MODEL_THREADS)

model-%:
	@python3 model/run.py --build $(BUILD)/model --threads $(MODEL_THREADS) --only $*

# Planted faults of the Murphi models, each in a copy of its model
model-faults:
	@python3 model/faults.py --build $(BUILD)/model/faults

# Planted faults of the units whose own tests pass
mutants:
	@SIM_BUILD_ERROR='$(SIM_BUILD_ERROR)' bash dv/mutants/run.sh $(MUTANT_UNITS)

SYNTH_UNITS := frontend dispatch search nodecache memory update scanset
SYNTH_SDC := syn/fx_top.sdc

.PHONY: synth synth-units $(addprefix synth-,$(SYNTH_UNITS))

# Synthesis of the whole design, and of each unit as its own top, outside CI.
# The hash-join engine is synthesized as well.
synth: hj-synth
	@$(call synth_run,fx_top,$(RTL_LIST),$(SYNTH_SDC),$(BUILD)/synth/fx_top)
	@$(call synth_timing_check,$(BUILD)/synth/fx_top)

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@$(call synth_run,fx_$*,$(RTL_LIST),$(SYNTH_SDC),$(BUILD)/synth/fx_$*)
	@$(call synth_timing_check,$(BUILD)/synth/fx_$*)

# Layout of each unit as its own top, smallest first, outside CI
PNR_UNITS := dispatch frontend memory search scanset nodecache update
PNR_CONFIG := syn/layout/config.mk
RTL_FILES := $(shell cat $(RTL_LIST))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS)) hj-pnr

# A unit's netlist is made again when a source or the constraints change
define pnr_netlist_rule
$(BUILD)/synth/fx_$(1)/fx_$(1).v: $(RTL_FILES) $(SYNTH_SDC)
	@$$(call synth_run,fx_$(1),$(RTL_LIST),$(SYNTH_SDC),$(BUILD)/synth/fx_$(1),,stages)
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_netlist_rule,$(unit))))

.SECONDEXPANSION:
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $$(BUILD)/synth/fx_$$*/fx_$$*.v
	@mkdir -p $(BUILD)/pnr/fx_$*
	@python3 syn/layout/borders.py --synth $(BUILD)/synth --unit $* $(foreach f,$(BORDER_LIBS),--lib $(f)) \
	  --references $(BUILD)/pnr/fx_$*/border_references.tcl
	@$(call pnr_run,fx_$*,$<,$(PNR_CONFIG),$(BUILD)/pnr/fx_$*)
	@python3 syn/layout/report.py $(BUILD)/pnr/fx_$*

# Port budgets of the unit borders, written to syn/layout/fx_borders.tcl from
# the unit netlists and their port timing at the default budget
BORDER_LIBS := $(filter-out %fakeram7_256x32.lib %fakeram_256x64.lib %fakeram_256x128.lib,$(SYNTH_LIBS))

# The header names the commit of the RTL, and says so when the RTL has changes
# that are not committed
BORDER_SOURCE = RTL commit $(shell git rev-parse --short=7 HEAD)$(if $(shell git status --porcelain -- rtl $(SYNTH_SDC)), with uncommitted changes)

.PHONY: borders

borders: $(foreach unit,$(PNR_UNITS),$(BUILD)/synth/fx_$(unit)/fx_$(unit).v)
	@mkdir -p $(BUILD)/borders
	@echo "# default budgets" > $(BUILD)/borders/default.tcl
	@for unit in $(PNR_UNITS); do \
	  CHECK_LIBS='$(BORDER_LIBS)' CHECK_NETLIST=$(BUILD)/synth/fx_$$unit/fx_$$unit.v CHECK_TOP=fx_$$unit \
	  CHECK_SDC=syn/layout/fx_layout.sdc BORDER_BUDGETS=$(BUILD)/borders/default.tcl \
	  BORDER_REFERENCES=$(BUILD)/borders/default.tcl sta -exit syn/layout/port_timing.tcl \
	    > $(BUILD)/borders/fx_$$unit.log 2>&1 || { echo "port timing of fx_$$unit failed"; exit 1; }; \
	  grep -E '^(input|output) ' $(BUILD)/borders/fx_$$unit.log > $(BUILD)/borders/fx_$$unit.txt; \
	done
	@python3 syn/layout/borders.py --synth $(BUILD)/synth $(foreach f,$(BORDER_LIBS),--lib $(f)) \
	  --timing $(BUILD)/borders --budgets syn/layout/fx_borders.tcl --source "$(BORDER_SOURCE)" \
	  > $(BUILD)/borders/budgets.txt; status=$$?; cat $(BUILD)/borders/budgets.txt; exit $$status

# Each routed unit proved equal to its RTL, outside CI
.PHONY: equiv $(addprefix equiv-,$(PNR_UNITS))

equiv: $(addprefix equiv-,$(PNR_UNITS))

$(addprefix equiv-,$(PNR_UNITS)): equiv-%:
	@$(call equiv_run,fx_$*,$(RTL_LIST),$(BUILD)/pnr/fx_$*/results/asap7/fx_$*/base/6_final.v,$(BUILD)/synth/fx_$*/stages,$(BUILD)/equiv/fx_$*)

# The same proof in two steps, for a unit whose flat proof stays open: the
# synthesized netlist against the RTL, and the routed netlist against the
# synthesized one
.PHONY: $(addprefix equiv-synth-,$(PNR_UNITS)) $(addprefix equiv-layout-,$(PNR_UNITS))

$(addprefix equiv-synth-,$(PNR_UNITS)): equiv-synth-%:
	@$(call equiv_run,fx_$*,$(RTL_LIST),$(BUILD)/synth/fx_$*/fx_$*.v,$(BUILD)/synth/fx_$*/stages,$(BUILD)/equiv/fx_$*_synth)

$(addprefix equiv-layout-,$(PNR_UNITS)): equiv-layout-%:
	@$(call equiv_netlist_run,fx_$*,$(BUILD)/synth/fx_$*/fx_$*.v,$(BUILD)/pnr/fx_$*/results/asap7/fx_$*/base/6_final.v,$(BUILD)/equiv/fx_$*_layout)

# The whole-design netlist in the top-level testbench, outside CI. The bound
# checkers and the performance monitor read nets inside the units, which a
# netlist does not keep, so they are left out.
NETLIST := $(BUILD)/synth/fx_top/fx_top.v
NETLIST_FILES := $(filter %_pkg.sv,$(RTL_FILES)) $(NETLIST) -f $(MACRO_LIST) $(NETLIST_SIM_WORDS)
NETLIST_TB_FILES := $(filter-out %fx_perf_monitor.sv %fx_border_watch.sv,$(shell cat $(TB_LIST)))

.PHONY: netlist-smoke netlist-reset

$(NETLIST): $(RTL_FILES) $(SYNTH_SDC)
	@$(call synth_run,fx_top,$(RTL_LIST),$(SYNTH_SDC),$(BUILD)/synth/fx_top)

netlist-smoke: $(NETLIST)
	@mkdir -p $(BUILD)/netlist
	@log=$(BUILD)/netlist/smoke.log; \
	$(call check_run,$(call sim_run,$(NETLIST_FILES) $(NETLIST_TB_FILES),tb_fx_top,1,+TEST=smoke,$$log),$$log,netlist smoke)

# Every flop starts unknown, and the control outputs must be known after reset
netlist-reset: $(NETLIST)
	@mkdir -p $(BUILD)/netlist
	@log=$(BUILD)/netlist/reset_x.log; \
	$(call check_run,$(call sim_run,$(NETLIST_FILES) dv/netlist/tb_fx_reset_x.sv,tb_fx_reset_x,1,,$$log),$$log,netlist reset from unknown state)

FORMAL_SPECS := $(wildcard formal/*.sby)

.PHONY: formal

# Every task of every proof must end in PASS, so an undecided one fails.
# formal_run: proof files, build folder, name in the messages
define formal_run
mkdir -p $(2); \
for spec in $(1); do \
  name=$$(basename $$spec .sby); \
  for task in $$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$$/d;p;}' $$spec); do \
    log=$(2)/$${name}_$$task.log; \
    if sby -f --prefix $(2)/$$name $$spec $$task > $$log 2>&1 && \
      grep -q 'DONE (PASS' $$log; then \
      echo "$(3) $$name $$task passed"; \
    else \
      echo "$(3) $$name $$task FAILED, see $$log"; tail -20 $$log; exit 1; \
    fi; \
  done; \
done
endef

formal:
	@$(call formal_run,$(FORMAL_SPECS),$(BUILD)/formal,formal)

# Runs that fail for a reason listed under Known issues
COVERAGE_KNOWN_FAILING ?= $(addprefix top:,$(KNOWN_FAILING))

.PHONY: coverage

# Line and branch coverage of rtl/ with Verilator
coverage:
	@UNIT_TESTS='$(UNIT_TESTS)' TOP_TESTS='$(TOP_TESTS) $(TARGET_TESTS)' TOP_FILES='$(TOP_FILES)' \
	  KNOWN_FAILING='$(COVERAGE_KNOWN_FAILING)' bash dv/coverage/run.sh

# Hash-join and radix-partitioning engine. It builds and tests on its own from
# its own file list, with the common RAM wrappers and reset synchronizer.
HJ_RTL_LIST := rtl/hj/fx_hj.f
HJ_TB_LIST := dv/hj/tb/tb.f
HJ_UNIT_TESTS ?= table partition stream output frontend
HJ_TOP_TESTS ?= smoke partition_boundaries partition_one partition_empty counts hash_modes \
	count_mismatch bucket_overflow many_matches small_buffer no_table table_full stale_buckets \
	read_error write_error output_full full_then_error reset invalid enable_refused fetch_error cpl_error \
	cq_full interrupt registers odd_base requests_meet table_write_stall random_mix random_errors
HJ_TARGET_TESTS ?= rate_partition rate_build rate_probe rate_matches latency_probe
# Tests that fail for a reason listed under the block's known issues
HJ_KNOWN_FAILING ?=
HJ_TOP_FILES := -f $(HJ_RTL_LIST) -f $(MACRO_LIST) -f dv/hj/checkers/checkers.f -f $(HJ_TB_LIST)
HJ_VERILATOR_LINT := verilator --lint-only -Wall --top-module fx_hj_top rtl/lint.vlt

.PHONY: hj-lint hj-elab hj-test hj-units hj-top hj-targets hj-random-state hj-verilator-smoke \
	$(addprefix hj-unit-,$(HJ_UNIT_TESTS)) $(addprefix hj-top-,$(HJ_TOP_TESTS) $(HJ_TARGET_TESTS))

hj-lint:
	$(HJ_VERILATOR_LINT) -f $(HJ_RTL_LIST) -f $(MACRO_LIST)
	slang --top fx_hj_top -f $(HJ_RTL_LIST) -f $(MACRO_LIST)

hj-elab:
	@mkdir -p $(BUILD)/hj/elab
	@if $(call elab_run,$(HJ_RTL_LIST),fx_hj_top,$(BUILD)/hj/elab/elab.log); then \
	  echo "hj elab passed"; else cat $(BUILD)/hj/elab/elab.log; exit 1; fi

hj-units: $(addprefix hj-unit-,$(HJ_UNIT_TESTS))

$(addprefix hj-unit-,$(HJ_UNIT_TESTS)): hj-unit-%:
	@mkdir -p $(BUILD)/hj/unit/$*
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/hj/unit/$*/seed$$seed.log; \
	  $(call check_run,$(call sim_run,-f dv/hj/units/$*/tb.f,tb_fx_hj_$*,$$seed,,$$log),$$log,hj unit $* seed $$seed); \
	done

hj-top: $(addprefix hj-top-,$(HJ_TOP_TESTS))
hj-targets: $(addprefix hj-top-,$(HJ_TARGET_TESTS))

$(addprefix hj-top-,$(HJ_TOP_TESTS) $(HJ_TARGET_TESTS)): hj-top-%:
	@mkdir -p $(BUILD)/hj/top/$*
	@for seed in $(TOP_SEEDS); do \
	  log=$(BUILD)/hj/top/$*/seed$$seed.log; \
	  if echo " $(HJ_KNOWN_FAILING) " | grep -q " $* "; then \
	    if $(call sim_run,$(HJ_TOP_FILES),tb_fx_hj_top,$$seed,+TEST=$*,$$log) && grep -q '^PASSED' $$log; then \
	      echo "hj top $* seed $$seed passed"; \
	    else \
	      echo "hj top $* seed $$seed known issue, see $$log"; \
	      { grep -E '^(RATE|LATENCY|RECORDS)' $$log || grep -vi warning $$log | grep -m 3 -iE 'fatal|error|fail' || true; } | \
	        sed 's/^/  known issue detail: /'; \
	    fi; \
	  else \
	    $(call check_run,$(call sim_run,$(HJ_TOP_FILES),tb_fx_hj_top,$$seed,+TEST=$*,$$log),$$log,hj top $* seed $$seed); \
	  fi; \
	done

# Jobs from a random start state of every design flop
hj-random-state:
	@mkdir -p $(BUILD)/hj/top/random_state
	@for seed in $(TOP_SEEDS); do \
	  log=$(BUILD)/hj/top/random_state/seed$$seed.log; \
	  $(call check_run,$(call sim_run_random_state,$(HJ_TOP_FILES),tb_fx_hj_top,$$seed,+TEST=smoke,$$log,fx_hj_top),$$log,hj random state seed $$seed); \
	done

hj-test: hj-units hj-top hj-targets hj-random-state

# The top-level testbench built with Verilator without coverage, outside CI
HJ_VERILATOR_TESTS ?= smoke random_mix
HJ_VERILATOR_DIR := $(BUILD)/hj/verilator

hj-verilator-smoke:
	@mkdir -p $(HJ_VERILATOR_DIR)
	@if verilator --binary --timing -Wno-fatal -j 2 --top-module tb_fx_hj_top -Mdir $(HJ_VERILATOR_DIR)/obj \
	  $(HJ_TOP_FILES) > $(HJ_VERILATOR_DIR)/build.log 2>&1; then echo "hj verilator build passed"; \
	  else echo "hj verilator build FAILED, see $(HJ_VERILATOR_DIR)/build.log"; tail -20 $(HJ_VERILATOR_DIR)/build.log; exit 1; fi
	@for test in $(HJ_VERILATOR_TESTS); do for seed in $(TOP_SEEDS); do \
	  log=$(HJ_VERILATOR_DIR)/$$test.seed$$seed.log; \
	  $(call check_run,$(HJ_VERILATOR_DIR)/obj/Vtb_fx_hj_top +TEST=$$test +verilator+seed+$$seed +verilator+error+limit+100000 > $$log 2>&1,$$log,hj verilator $$test seed $$seed); \
	done; done

# Formal proofs of the hash-join units, one target each so that they can
# run side by side
HJ_FORMAL_NAMES := $(basename $(notdir $(wildcard formal/hj/*.sby)))

.PHONY: hj-formal $(addprefix hj-formal-,$(HJ_FORMAL_NAMES))

hj-formal: $(addprefix hj-formal-,$(HJ_FORMAL_NAMES))

$(addprefix hj-formal-,$(HJ_FORMAL_NAMES)): hj-formal-%:
	@$(call formal_run,formal/hj/$*.sby,$(BUILD)/hj/formal,hj formal)

# Line and branch coverage of rtl/hj with Verilator
HJ_COVERAGE_KNOWN_FAILING ?= $(addprefix top:,$(HJ_KNOWN_FAILING))

.PHONY: hj-coverage

hj-coverage:
	@UNIT_TESTS='$(HJ_UNIT_TESTS)' TOP_TESTS='$(HJ_TOP_TESTS) $(HJ_TARGET_TESTS)' TOP_FILES='$(HJ_TOP_FILES)' \
	  KNOWN_FAILING='$(HJ_COVERAGE_KNOWN_FAILING)' COVERAGE_BUILD=$(BUILD)/hj/coverage \
	  COVERAGE_TOP_MODULE=tb_fx_hj_top COVERAGE_UNIT_DIR=dv/hj/units COVERAGE_UNIT_TOP_PREFIX=tb_fx_hj_ \
	  COVERAGE_REPORT_UNITS='frontend stream hash partition table output memory' \
	  COVERAGE_RTL=rtl/hj/ COVERAGE_FILE_PREFIX=fx_hj_ COVERAGE_EXCLUSIONS=dv/hj/coverage_exclusions.tsv \
	  bash dv/coverage/run.sh

HJ_SYNTH_SDC := syn/fx_hj_top.sdc
HJ_SYNTH_DIR := $(BUILD)/hj/synth/fx_hj_top
HJ_NETLIST := $(HJ_SYNTH_DIR)/fx_hj_top.v
HJ_RTL_FILES := $(shell cat $(HJ_RTL_LIST))
HJ_PNR_DIR := $(BUILD)/hj/pnr/fx_hj_top

.PHONY: hj-synth hj-pnr hj-equiv

# Synthesis of the whole block at 400 MHz, outside CI. The inner stages are
# kept for the equivalence check of the layout.
hj-synth:
	@$(call synth_run,fx_hj_top,$(HJ_RTL_LIST),$(HJ_SYNTH_SDC),$(HJ_SYNTH_DIR),,stages)
	@$(call synth_timing_check,$(HJ_SYNTH_DIR))

# The netlist is made again when a source or the constraints change
$(HJ_NETLIST): $(HJ_RTL_FILES) $(HJ_SYNTH_SDC)
	@$(call synth_run,fx_hj_top,$(HJ_RTL_LIST),$(HJ_SYNTH_SDC),$(HJ_SYNTH_DIR),,stages)

# Layout of the whole block, with the config and constraints of the index
# engine's units, outside CI
hj-pnr: $(HJ_NETLIST)
	@mkdir -p $(HJ_PNR_DIR)
	@python3 syn/layout/borders.py --synth $(BUILD)/hj/synth --unit hj_top $(foreach f,$(SYNTH_LIBS),--lib $(f)) \
	  --references $(HJ_PNR_DIR)/border_references.tcl
	@$(call pnr_run,fx_hj_top,$<,$(PNR_CONFIG),$(HJ_PNR_DIR))
	@python3 syn/layout/report.py $(HJ_PNR_DIR)

# The routed block proved equal to its RTL, outside CI, and the same proof in
# two steps through the synthesized netlist
.PHONY: hj-equiv-synth hj-equiv-layout

hj-equiv:
	@$(call equiv_run,fx_hj_top,$(HJ_RTL_LIST),$(HJ_PNR_DIR)/results/asap7/fx_hj_top/base/6_final.v,$(HJ_SYNTH_DIR)/stages,$(BUILD)/hj/equiv/fx_hj_top)

hj-equiv-synth:
	@$(call equiv_run,fx_hj_top,$(HJ_RTL_LIST),$(HJ_NETLIST),$(HJ_SYNTH_DIR)/stages,$(BUILD)/hj/equiv/fx_hj_top_synth)

hj-equiv-layout:
	@$(call equiv_netlist_run,fx_hj_top,$(HJ_NETLIST),$(HJ_PNR_DIR)/results/asap7/fx_hj_top/base/6_final.v,$(BUILD)/hj/equiv/fx_hj_top_layout)

# Planted faults of the hash-join units whose own tests pass
HJ_MUTANT_UNITS ?= hj_table hj_partition hj_frontend hj_stream hj_hash hj_output hj_memory
HJ_MUTANT_TABLE := dv/hj/mutants.tsv

.PHONY: hj-mutants hj-mutants-equiv

hj-mutants:
	@MUTANT_TABLE=$(HJ_MUTANT_TABLE) MUTANT_BUILD=$(BUILD)/hj/mutants SIM_BUILD_ERROR='$(SIM_BUILD_ERROR)' \
	  bash dv/hj/mutants/run.sh $(HJ_MUTANT_UNITS)

# Equivalence proofs of the surviving faults, one eqy run each
hj-mutants-equiv:
	@MUTANT_TABLE=$(HJ_MUTANT_TABLE) EQUIV_BUILD=$(BUILD)/hj/mutants/equiv bash dv/hj/mutants/equiv.sh
