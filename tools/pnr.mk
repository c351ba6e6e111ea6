# layout: synthesis as for make synth, then the stock OpenROAD-flow-scripts run with laypnr in
# place of openroad, from syn/pnr/TOP/config.mk

LAYPNR ?= laypnr
PNR_CORES ?= 4
PNR_TOPS ?= $(TOPS)

# The macro placer narrows halos where macros crowd, and two SRAM pin edges 2 um apart left
# hundreds of DRC violations at their pins. -use_full_halo keeps MACRO_PLACE_HALO whole on every
# side. RTLMP_ARGS replaces the flow's arguments, so it repeats the halo and the target density.
PNR_MACRO_PLACER_ARGS = -halo_width $$(word 1,$$(MACRO_PLACE_HALO)) \
  -halo_height $$(word 2,$$(MACRO_PLACE_HALO)) -use_full_halo -target_util $$(PLACE_DENSITY)

# $(call pnr_flow_command,TOP,WORK_HOME): the flow's make, free of this make's own variables
pnr_flow_command = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/$(1)/config.mk) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  'RTLMP_ARGS=$(PNR_MACRO_PLACER_ARGS)'

# $(call pnr_check_command,TOP,WORK_HOME): routing, router DRC and slack at both corners
pnr_check_command = python3 tools/pnr_check.py --top $(1) --work $(2)
pnr_summary = { grep -h '^pnr ' $(1) || echo 'pnr: the check printed no figures'; } | sed 's/^pnr /    /'
