# equivalence checks and gate-level simulation of each top's netlist

EQCHECK ?= eqcheck
LEC_BUDGET ?= 3600
# golden_x of the job, free or dont_care
LEC_GOLDEN_X ?= free
GATE_TIMEOUT ?= 3600

# netlist under test: NETLIST=synth is that of make gate-synth, NETLIST=routed the final netlist of
# make pnr run with BUILD=$(PNR_BUILD), or with BUILD=$(PNR_BUILD_TOP) where that is given for a top
NETLIST ?= synth
PNR_BUILD ?= $(BUILD)
stage_dir = $(BUILD)/gate-synth/$(1)
pnr_work = $(or $(PNR_BUILD_$(1)),$(PNR_BUILD))/pnr/$(1)
routed_netlist = $(call pnr_work,$(1))/results/asap7/$(1)/base/6_final.v
routed_source = $(call pnr_work,$(1))/synth/$(1).v
gate_netlist = $(if $(filter routed,$(NETLIST)),$(call routed_netlist,$(1)),$(call stage_dir,$(1))/$(1).v)
need_netlist = case "$(NETLIST)" in synth | routed) ;; *) echo "NETLIST is synth or routed"; exit 1 ;; esac; \
  test -f $(call gate_netlist,$(1)) || { echo "netlist $(call gate_netlist,$(1)) is missing"; exit 1; }

# $(call stage_synth_command,TOP,FILELIST,OUTDIR): synth.tcl as for make synth, also writing the
# inner stages that guide eqcheck
stage_synth_command = $(GATESYN) --run-record $(3)/run.json tools/synth_stages.tcl $(3)/stages $(1) $(2) $(3) \
  syn/msa.sdc $(JOBS) '$(SYNTH_DONT_USE)' $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# $(call lec_command,TOP,FILELIST,WORKDIR)
lec_command = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) GOLDEN_X=$(LEC_GOLDEN_X) bash tools/lec.sh $(1) $(2) $(call gate_netlist,$(1)) \
  $(call stage_dir,$(1))/stages $(if $(filter routed,$(NETLIST)),$(call routed_source,$(1)),-) $(abspath $(3)) \
  $(JOBS) $(LEC_BUDGET) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# $(call gate_sim_command,TOP,FILELIST,TB_TOP,WORKDIR[,TEST])
gate_sim_command = POPPY=$(POPPY) bash tools/gate_sim.sh $(call gate_netlist,$(1)) $(2) $(3) $(4) $(GATE_TIMEOUT) $(5)
