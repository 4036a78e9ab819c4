# Layout with the stock OpenROAD flow scripts, on the router
FLOW_HOME ?= /opt/orfs/flow
ROUTER := laypnr
PNR_THREADS ?= 4

# The virtual clock of the port delays takes the arrival of the clock at the
# registers as its latency, from the floorplan on. The flow variable
# PNR_ALIGN_VIRTUAL_CLOCKS=1 alone left it at zero (LPN-0034), so a hook sets it.
PNR_WORDS := PNR_ALIGN_VIRTUAL_CLOCKS=1 POST_FLOORPLAN_TCL=$(abspath tools/pnr_floorplan.tcl)

# pnr_run: unit, netlist, flow config, build folder
# The flow's make is called once for the whole run, so every stage is redone.
# Its stages run one after another (-j1): under make -j2 the inner make took
# two job slots and stopped at once with no rule for a file of an earlier
# stage (2_1_floorplan.sdc).
pnr_run = mkdir -p $(4) && \
  if $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(3)) \
       LAYOUT_UNIT=$(1) LAYOUT_NETLIST=$(abspath $(2)) WORK_HOME=$(abspath $(4)) \
       OPENROAD_EXE=$$(command -v $(ROUTER)) NUM_CORES=$(PNR_THREADS) $(PNR_WORDS) finish > $(4)/flow.log 2>&1; then \
    echo "layout of $(1) finished"; \
  else \
    tail -30 $(4)/flow.log; echo "layout of $(1) failed, see $(4)/flow.log"; exit 1; \
  fi
