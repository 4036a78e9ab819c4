# Forssa-IDX build and test targets
include tools/tools.mk

BUILD := build
SEEDS ?= 1 2 3
UNIT_TESTS := frontend dispatch nodecache search memory
RTL_LIST := rtl/fx.f
MACRO_LIST := dv/macros/macros.f
VERILATOR_LINT := verilator --lint-only -Wall --top-module fx_top rtl/lint.vlt

.PHONY: all lint test elab units $(addprefix unit-,$(UNIT_TESTS))

all: lint test elab

# Lint of the shipped file list
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) -f $(RTL_LIST) -f $(MACRO_LIST)
	slang --top fx_top -f $(RTL_LIST) -f $(MACRO_LIST)

# Unit tests, each seed in turn; a run counts only with its closing PASSED line
units: $(addprefix unit-,$(UNIT_TESTS))

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@for seed in $(SEEDS); do \
	  log=$(BUILD)/unit/$*/seed$$seed.log; \
	  if $(call sim_run,dv/units/$*/tb.f,tb_fx_$*,$$seed,,$$log) && grep -q '^PASSED' $$log; then \
	    echo "unit $* seed $$seed passed"; \
	  else \
	    echo "unit $* seed $$seed FAILED, see $$log"; tail -20 $$log; exit 1; \
	  fi; \
	done

test: units

# Elaboration check for latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_run,$(RTL_LIST),fx_top,$(BUILD)/elab/elab.log) || (cat $(BUILD)/elab/elab.log; exit 1)
	@echo "elab passed"
