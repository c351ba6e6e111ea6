# commands of the team flow: synthesis, gate-level lint and simulation

GATESYN ?= gatesyn
POPPY ?= poppy
TEAM_TOOLS := $(GATESYN) $(POPPY) laypnr eqcheck

# ASAP7 slow corner, standard cells first because the first library sets the time unit
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib) $(wildcard $(ASAP7_LIB_DIR)/fakeregfile*.lib))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call elab_command,TOP,FILELIST,MACRO_MODULES,MACRO_FILES)
elab_command = $(GATESYN) lint --top $(1) --rules chip --no-latches --portable --blackbox msa_clk_gate \
  $(foreach m,$(3),--blackbox $(m)) $(foreach f,$(4),--ours $(f)) -f $(2)

# $(call synth_command,TOP,FILELIST,OUTDIR)
synth_command = $(GATESYN) --run-record $(3)/run.json tools/synth.tcl $(1) $(2) $(3) syn/msa.sdc $(JOBS) \
  '$(SYNTH_DONT_USE)' $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# $(call slack_met,LOG): the worst slack under ideal clocks is not negative. The estimate of the
# layout (FLOW-040), in which inputs gain the clock tree's latency, is only printed beside it.
slack_met = awk '/^worst slack/ { found = 1; met = ($$3 ~ /^[0-9.]+$$/) } END { exit !(found && met) }' $(1)
# FLOW-046, which names FLOW-040 in its text, is left out
synth_summary = grep -h -e '^worst slack' -e 'FLOW-040' $(1) | grep -v 'FLOW-046' | tail -n 2 | sed 's/^/    /'

# $(call test_command,OUTDIR,TEST_NAMES)
test_command = python3 tools/run_tests.py --root . --out $(1) --scenes $(BUILD)/scenes --jobs $(JOBS) $(2)

tool_versions = for tool in $(GATESYN) laypnr eqcheck; do $$tool --version | head -n 1; done; \
  $(POPPY) --version | head -n 1

.PHONY: team-tools
team-tools:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed; it comes with the machine image"; exit 1; }; \
	done

include tools/pnr.mk
include tools/gates.mk
