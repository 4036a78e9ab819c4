# Equivalence checks and netlist simulation
EQUIV := eqcheck
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 1800
EQUIV_SEARCH ?= all

# The update engine's check was still open after 22 of its 30 minutes, so it
# gets 80. A run with search: moved ended without an answer (see README.rst).
EQUIV_WALL_fx_update := 4800

# An x of the RTL must be matched whatever it holds, but for the update
# engine. Its reference has x where two arms of a unique case are true
# (fx_update_datapath_shape.sv) and where an index passes the end of an array
# (fx_update_ports.sv, fx_update_modify.sv), and synthesis may build any value
# there, so the check takes such an x as a don't-care (golden_x: dont_care,
# named in the pass line).
EQUIV_GOLDEN_X ?= free
EQUIV_GOLDEN_X_fx_update := dont_care

# Layout cells are read at the slow corner, and the macros of both blocks last
EQUIV_LIBS := $(filter-out %/fakeram7_256x256.lib %/fakeram7_64x256.lib %/fakeregfile_32x46.lib \
  %/fakeregfile_64x64.lib %/fakeregfile_128x64.lib %/fakeram7_256x32.lib %/fakeram_256x64.lib \
  %/fakeram_256x128.lib,$(SYNTH_LIBS))
EQUIV_MACRO_LIBS := $(filter-out $(EQUIV_LIBS),$(SYNTH_LIBS))
comma := ,
EQUIV_LIB_LIST = $(subst ' ','$(comma) ',$(foreach f,$(EQUIV_LIBS) $(EQUIV_MACRO_LIBS),'$(f)'))

# equiv_run: top, file list, netlist, stages folder, work folder
# The checker refuses inputs in its working folder, so they go one folder below.
# Only exit 0 is a proof.
equiv_run = rm -rf $(5) && mkdir -p $(5)/in && \
  $(SYNTHESIS) ref --top $(1) $(foreach f,$(EQUIV_MACRO_LIBS),--lib $(f)) -o $(5)/in/ref.v \
    --findings $(5)/findings.txt $$(cat $(2)) > $(5)/ref.log 2>&1 && \
  cp $(3) $(5)/in/net.v && cp -r $(4) $(5)/in/stages && \
  sed -e "s|@TOP@|$(1)|g" -e "s|@LIBS@|$(EQUIV_LIB_LIST)|" -e "s|@THREADS@|$(EQUIV_THREADS)|" \
    -e "s|@WALL@|$(or $(EQUIV_WALL_$(1)),$(EQUIV_WALL))|" \
    -e "s|@SEARCH@|$(EQUIV_SEARCH)|" -e "s|@GOLDEN_X@|$(or $(EQUIV_GOLDEN_X_$(1)),$(EQUIV_GOLDEN_X))|" \
    tools/equiv.yaml > $(5)/job.yaml && \
  cd $(5) && $(EQUIV) --config job.yaml > equiv.log 2>&1; status=$$?; cd $(CURDIR); \
  tail -5 $(5)/equiv.log; \
  if [ $$status -eq 0 ]; then echo "equivalence of $(1) proved"; \
  else echo "equivalence of $(1) FAILED (exit $$status), see $(5)/equiv.log"; exit 1; fi

# equiv_netlist_run: top, golden netlist, candidate netlist, work folder
# Both are netlists of the same cells, so registers are paired one to one.
equiv_netlist_run = rm -rf $(4) && mkdir -p $(4)/in && \
  cp $(2) $(4)/in/golden.v && cp $(3) $(4)/in/net.v && \
  sed -e "s|@TOP@|$(1)|g" -e "s|@LIBS@|$(EQUIV_LIB_LIST)|" -e "s|@THREADS@|$(EQUIV_THREADS)|" \
    -e "s|@WALL@|$(or $(EQUIV_WALL_$(1)),$(EQUIV_WALL))|" tools/equiv_netlist.yaml > $(4)/job.yaml && \
  cd $(4) && $(EQUIV) --config job.yaml > equiv.log 2>&1; status=$$?; cd $(CURDIR); \
  tail -5 $(4)/equiv.log; \
  if [ $$status -eq 0 ]; then echo "equivalence of the two netlists of $(1) proved"; \
  else echo "equivalence of the two netlists of $(1) FAILED (exit $$status), see $(4)/equiv.log"; exit 1; fi

# Kit cell models for netlist simulation, timing checks off
NETLIST_CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
NETLIST_SIM_WORDS := $(foreach f,$(NETLIST_CELL_MODELS),-v $(f)) -nospecify

tools-check-signoff:
	@command -v $(ROUTER) > /dev/null || { echo "missing tool: $(ROUTER)"; exit 1; }
	@command -v $(EQUIV) > /dev/null || { echo "missing tool: $(EQUIV)"; exit 1; }
