# Synthesis at the slow corner of ASAP7
ASAP7_DIR ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_THREADS ?= 8
SYNTH_EFFORT ?= medium

# Largest array built from flops, above which the RAM wrapper is expected
SYNTH_MEMORY_LIMIT ?= 4096

# Standard cells first, since the first Liberty file sets the time unit
SYNTH_LIBS := \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeregfile_32x46.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeram_256x128.lib

SYNTH_LEFS := \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_DIR)/lef/fakeram7_256x256.lef \
  $(ASAP7_DIR)/lef/fakeram7_64x256.lef \
  $(ASAP7_DIR)/lef/fakeregfile_32x46.lef \
  $(ASAP7_DIR)/lef/fakeregfile_64x64.lef \
  $(ASAP7_DIR)/lef/fakeregfile_128x64.lef \
  $(ASAP7_DIR)/lef/fakeram7_256x32.lef \
  $(ASAP7_DIR)/lef/fakeram_256x64.lef \
  $(ASAP7_DIR)/lef/fakeram_256x128.lef

# The platform's own list of cells kept out of the netlist
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_WORDS = $(foreach f,$(SYNTH_LIBS),-lib $(f)) $(foreach f,$(SYNTH_LEFS),-lef $(f)) \
  $(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) \
  -memory_limit $(SYNTH_MEMORY_LIMIT)

# synth_run: top, file list, constraints, build folder, extra words (-param N=V),
# and a non-empty sixth word to keep the inner stages for the equivalence check
# A constraint that the tool could not apply (SDC-002) is only a warning to it,
# so the run is failed here.
synth_run = mkdir -p $(4) && rm -f $(4)/summary.txt && start=$$(date +%s) && \
  if $(SYNTHESIS) $(SYNTH_SCRIPT) -top $(1) -list $(2) -sdc $(3) -out $(4) $(if $(6),-stages $(4)/stages) $(SYNTH_WORDS) $(5) > $(4)/synth.log 2>&1 \
     && test -s $(4)/summary.txt && ! grep -q 'SDC-002' $(4)/synth.log; then \
    echo "wall_seconds $$(( $$(date +%s) - start ))" >> $(4)/summary.txt; \
    grep -h 'FLOW-04[0-2]' $(4)/synth.log; cat $(4)/summary.txt; \
  else \
    tail -30 $(4)/synth.log; echo "synthesis of $(1) failed or left a constraint unapplied, see $(4)/synth.log"; exit 1; \
  fi

# synth_timing_check: build folder, failing unless every setup path meets the clock
synth_timing_check = awk '$$1 == "worst_slack" { found = 1; if ($$2 < 0) bad = 1 } \
  END { if (!found) { print "no slack in $(1)/summary.txt"; exit 1 } if (bad) { print "setup paths fail, see $(1)"; exit 1 } }' $(1)/summary.txt
