# Layout of one unit of Forssa-IDX, or of the hash-join engine, on ASAP7,
# from its synthesis netlist
# The Makefile gives LAYOUT_UNIT (fx_frontend, ..., fx_hj_top) and LAYOUT_NETLIST.
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)fx_layout.sdc

# Port budgets of every unit, and the register behind each output of this one
export BORDER_BUDGETS ?= $(abspath $(LAYOUT_DIR)fx_borders.tcl)
export BORDER_REFERENCES ?= $(WORK_HOME)/border_references.tcl

# Macros of the RAM wrappers, the hash-join engine's last
RAM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_256x32 fakeram_256x64 fakeram_256x128
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = $(or $(MACRO_HALO_$(LAYOUT_UNIT)),2 2)

# The 128 x 64 register file's supply rails on M4 end 24 nm from its pins, so
# the via onto a pin fits only at some offsets of the track grid. The hook
# moves these macros onto such an offset after placement.
export MACRO_TRACK_MASTERS = fakeregfile_128x64
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)macro_tracks.tcl

# Where the wires around one of these macros are dense, the router comes down
# onto its pins from M5 tracks above the macro, whose vias crowd the rails and
# leave shorts and spacing faults on M4. A hook blocks those tracks before
# global routing in the two designs that have these macros, the hash-join
# engine (32) and the search pipeline (2).
PRE_GLOBAL_ROUTE_TCL_fx_hj_top = $(LAYOUT_DIR)macro_pin_blockages.tcl
PRE_GLOBAL_ROUTE_TCL_fx_search = $(LAYOUT_DIR)macro_pin_blockages.tcl
ifneq ($(PRE_GLOBAL_ROUTE_TCL_$(LAYOUT_UNIT)),)
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(PRE_GLOBAL_ROUTE_TCL_$(LAYOUT_UNIT)))
endif

# Slow corner for the steps, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The memory and scan units have about 10,000 port bits, more than the edge of
# a 45% die holds on two layers, so pins go on four layers and those units get
# a larger die. The node cache's pins overflowed the tracks at the edge of a
# 45% die as well, and it routed at 35% and at 40%.
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(LAYOUT_UNIT)),45)
UTILIZATION_fx_memory = 35
UTILIZATION_fx_scanset = 35
UTILIZATION_fx_nodecache = 40
export PLACE_DENSITY ?= $(or $(DENSITY_$(LAYOUT_UNIT)),0.60)

# Node cache
# Its 32 data macros bring 524 pins each out on one 84 um edge, and some
# 24,000 port bits and their hold buffers crowd the die edge. With a 2 um halo
# and a density of 0.60 global routing overflowed, so the halo in front of the
# pins is 10 um and the cells are spread to 0.50.
MACRO_HALO_fx_nodecache = 10 4
DENSITY_fx_nodecache = 0.50

# The macro placer's arrangement follows the port budgets, and one change of
# budgets gave the node cache a clock tree two levels deeper and 150 ps later.
# Its macros therefore keep the places of a layout whose tree was short.
MACRO_PLACEMENT_fx_nodecache = $(LAYOUT_DIR)fx_nodecache_macros.tcl
ifneq ($(MACRO_PLACEMENT_$(LAYOUT_UNIT)),)
export MACRO_PLACEMENT_TCL = $(abspath $(MACRO_PLACEMENT_$(LAYOUT_UNIT)))
endif

export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Setup repair aims 80 ps past zero in the node cache, because the final
# extraction takes tens of ps off its paths between the die edge and the
# registers beside the banks (upd_cache_write into the hold buffer, the
# write-back register to cache_mem_wb).
SETUP_MARGIN_fx_nodecache = 80
ifneq ($(SETUP_MARGIN_$(LAYOUT_UNIT)),)
export SETUP_SLACK_MARGIN = $(SETUP_MARGIN_$(LAYOUT_UNIT))
endif

# Hold repair aims 20 ps past zero, because the final extraction moved some
# register-to-output paths of fx_search below zero at the fast corner. In the
# memory unit the final extraction took about 40 ps off the hold slack that
# repair had left on the paths from cache_mem_wb into the write-back buffer's
# macros, so it aims 60 ps past zero.
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(LAYOUT_UNIT)),20)
HOLD_MARGIN_fx_memory = 60

# Per-corner slacks and routed nets after the final extraction
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff.tcl
