SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

TOPS := msa_front_top msa_companion_top
msa_front_top.f := rtl/msa_front.f
msa_companion_top.f := rtl/msa_companion.f

# simulation models of the SRAM macros, read by lint but never by synthesis
MACRO_FILES := $(sort $(wildcard dv/macros/*.sv))
MACRO_MODULES = $(shell sed -n 's/^ *module \+\([A-Za-z0-9_]\+\).*/\1/p' $(MACRO_FILES))

# library cells that the RTL instantiates, declared for checks that read no cell library
CELL_FILES := syn/asap7_cells.sv
CELL_MODULES := ICGx1_ASAP7_75t_R

JOBS ?= $(shell nproc)
TESTS ?=
KEEP_GOING ?=
BUILD := build

include tools/tools.mk

VERILATOR_LINT = verilator --lint-only -Wall --quiet-stats rtl/lint/verilator.vlt \
  $(addprefix -v ,$(MACRO_FILES)) --top-module $(1) -f $(2)
SLANG_LINT = slang --quiet --top $(1) -f $(2) -f rtl/lint/slang.f $(addprefix -v ,$(MACRO_FILES))

# $(call check,GROUP,NAME,COMMAND): run one check, log it and record its verdict
define check
if ( $(3) ) > $(BUILD)/$(1)/$(2).log 2>&1; then \
  echo "PASS $(2)" | tee -a $(BUILD)/$(1)/results.txt; \
else \
  echo "FAIL $(2) (log $(BUILD)/$(1)/$(2).log)"; echo "FAIL $(2)" >> $(BUILD)/$(1)/results.txt; \
  tail -n 15 $(BUILD)/$(1)/$(2).log | sed 's/^/    /'; \
fi;
endef

need_list = test -f $(1) || { echo "file list $(1) is missing"; exit 1; }

# closing lines over the result files: known failures, then the totals
define tally
for file in $(1); do \
  if test -f $$file; then cat $$file; else echo "FAIL $$file (not written)"; fi; \
done | awk -v keep_going="$(KEEP_GOING)" ' \
  $$1 == "PASS" { passed++ } \
  $$1 == "FAIL" { failed++ } \
  $$1 == "KNOWN-FAIL" { known = known (known ? ", " : "") $$2 } \
  END { if (known) print "known failures: " known; \
        printf "%d passed, %d failed\n", passed, failed; exit (failed > 0 && keep_going == "") }'
endef

.PHONY: ci lint test scenes elab synth pnr mutants formal coverage fullframe versions clean

# scenes of the accuracy tests, generated at test time by a fixed-seed script
scenes:
	@mkdir -p $(BUILD) && python3 dv/scripts/msa_scenes.py $(BUILD)/scenes > $(BUILD)/scenes.log 2>&1 || \
	  { echo "scene generation failed (log $(BUILD)/scenes.log)"; exit 1; }

# The stages run side by side, each with JOBS jobs, so that one stage's idle cores serve the
# others. Each stage writes $(BUILD)/ci/STAGE.log, which is printed when the stage ends, with its
# wall-clock and processor time.
# The proofs run at a lower priority. They have no time-out, while the coverage runs have a
# wall-clock one and lie on the critical path, and at equal priority the longest coverage runs,
# sharing the cores with the proofs, passed that limit.
CI_STAGES := coverage formal mutants test lint elab

ci: scenes
	@rm -f $(BUILD)/{lint,test,elab,mutants,formal,coverage}/results.txt
	@rm -rf $(BUILD)/ci && mkdir -p $(BUILD)/ci
	@declare -A stages=(); \
	for stage in $(CI_STAGES); do \
	  ( start=$$SECONDS; \
	    $$([ $$stage = formal ] && echo nice -n 10) $(MAKE) --no-print-directory $$stage KEEP_GOING=1 SCENES_MADE=1 \
	      $$([ $$stage = coverage ] && echo OUT=$(BUILD)/coverage) \
	      > $(BUILD)/ci/$$stage.log 2>&1 || echo "make $$stage exited $$?" >> $(BUILD)/ci/$$stage.log; \
	    self=$$BASHPID; cpu=$$(awk -v tick=$$(getconf CLK_TCK) '{ printf "%d", ($$16 + $$17) / tick }' /proc/$$self/stat); \
	    echo "$$stage $$((SECONDS - start)) $$cpu" > $(BUILD)/ci/$$stage.time ) & \
	  stages[$$!]=$$stage; \
	done; \
	while (( $${#stages[@]} )); do \
	  wait -n -p done_pid || true; \
	  stage=$${stages[$$done_pid]}; unset "stages[$$done_pid]"; \
	  cat $(BUILD)/ci/$$stage.log; \
	  read -r _ wall cpu < $(BUILD)/ci/$$stage.time; \
	  echo "($$stage took $$wall s, $$cpu s of processor time)"; \
	done
	@echo "== stage times: wall-clock and processor, s"
	@for stage in $(CI_STAGES); do cat $(BUILD)/ci/$$stage.time 2> /dev/null || echo "$$stage no time"; done \
	  | tee $(BUILD)/ci/times.txt | sed 's/^/  /'
	@echo "== total"
	@$(call tally,$(BUILD)/lint/results.txt $(BUILD)/test/results.txt $(BUILD)/elab/results.txt \
	  $(BUILD)/mutants/results.txt $(BUILD)/formal/results.txt $(BUILD)/coverage/results.txt) \
	  | tee $(BUILD)/summary.txt

lint:
	@rm -rf $(BUILD)/lint && mkdir -p $(BUILD)/lint
	@echo "== lint"
	@$(foreach t,$(TOPS), \
	  $(call check,lint,verilator-$(t),$(call need_list,$($(t).f)) && $(call VERILATOR_LINT,$(t),$($(t).f))) \
	  $(call check,lint,slang-$(t),$(call need_list,$($(t).f)) && $(call SLANG_LINT,$(t),$($(t).f))))
	@$(call tally,$(BUILD)/lint/results.txt)

# ci makes the scenes once before its stages start, so that the test stage does not rewrite them
# under the coverage runs
test: $(if $(SCENES_MADE),,scenes)
	@mkdir -p $(BUILD)/test && rm -f $(BUILD)/test/results.txt
	@echo "== test"
	@$(call test_command,$(BUILD)/test,$(TESTS)) $(if $(KEEP_GOING),|| true)

elab:
	@rm -rf $(BUILD)/elab && mkdir -p $(BUILD)/elab
	@echo "== elab"
	@$(foreach t,$(TOPS), \
	  $(call check,elab,$(t),$(call need_list,$($(t).f)) && \
	    $(call elab_command,$(t),$($(t).f),$(MACRO_MODULES) $(CELL_MODULES),$(MACRO_FILES) $(CELL_FILES))))
	@$(call tally,$(BUILD)/elab/results.txt)

# outside CI: the ASAP7 slow corner against syn/msa.sdc, failing on negative slack
synth:
	@rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth
	@echo "== synth"
	@$(foreach t,$(TOPS), mkdir -p $(BUILD)/synth/$(t); \
	  $(call check,synth,$(t),$(call need_list,$($(t).f)) && \
	    $(call synth_command,$(t),$($(t).f),$(BUILD)/synth/$(t)) && $(call slack_met,$(BUILD)/synth/$(t).log)) \
	  $(call synth_summary,$(BUILD)/synth/$(t).log);)
	@$(call tally,$(BUILD)/synth/results.txt)

# outside CI: synthesis and layout of each top (PNR_TOPS= to choose), failing on an unrouted net, a
# router DRC violation or negative setup or hold slack at either corner
pnr:
	@mkdir -p $(BUILD)/pnr && rm -f $(BUILD)/pnr/results.txt
	@echo "== pnr"
	@$(foreach t,$(PNR_TOPS), rm -rf $(BUILD)/pnr/$(t) && mkdir -p $(BUILD)/pnr/$(t)/synth; \
	  $(call check,pnr,$(t),$(call need_list,$($(t).f)) && \
	    $(call synth_command,$(t),$($(t).f),$(BUILD)/pnr/$(t)/synth) && \
	    $(call pnr_flow_command,$(t),$(BUILD)/pnr/$(t)) && \
	    $(call pnr_check_command,$(t),$(BUILD)/pnr/$(t))) \
	  $(call pnr_summary,$(BUILD)/pnr/$(t).log);)
	@$(call tally,$(BUILD)/pnr/results.txt)

# the one-line faults of dv/mutants/mutants.tsv against their unit tests, one check each
mutants:
	@echo "== mutants"
	@JOBS=$(JOBS) bash dv/mutants/run.sh $(if $(KEEP_GOING),|| true)

# line and branch coverage of rtl/*.sv and the cover points in Verilator, over the tests of
# dv/coverage/tests.txt (TESTS= to choose); OUT= moves the results from $(BUILD)/coverage
coverage:
	@echo "== coverage"
	@OUT=$(or $(OUT),$(BUILD)/coverage) JOBS=$(JOBS) bash dv/coverage/run.sh $(TESTS) $(if $(KEEP_GOING),|| true)

# outside CI: the throughput, traffic and power targets on whole 3840 x 2160 frames, and the stored
# rows and traffic of compressed reference frames; TESTS= chooses lines of dv/top/full_frame.list,
# which holds cut heights as well
FULL_TESTS := full_front full_comp full_front_triple full_comp_triple full_front_split full_comp_split \
  full_front_comp full_front_comp_random full_front_mc full_front_mc_comp

fullframe:
	@mkdir -p $(BUILD)/fullframe
	@echo "== fullframe"
	@$(call test_command,$(BUILD)/fullframe,--tests-file dv/top/full_frame.list $(or $(TESTS),$(FULL_TESTS)))

# SymbiYosys proofs of the pairing logic and the reference tracker at small sizes
formal:
	@echo "== formal"
	@JOBS=$(JOBS) bash dv/formal/run.sh $(if $(KEEP_GOING),|| true)

# gate-level checks, outside CI. NETLIST=routed takes the layout's netlists in place of those of
# make gate-synth, and a missing netlist fails.
.PHONY: gate-synth lec gates
msa_front_top.gate_f := dv/gate/front.f
msa_companion_top.gate_f := dv/gate/companion.f
msa_front_top.reset_f := dv/gate/reset_front.f
msa_companion_top.reset_f := dv/gate/reset_companion.f
msa_front_top.gate_tests := top_front_basic top_front_triple_lfm top_front_split_basic top_front_comp_equal \
  top_front_mc_signs_comp
msa_companion_top.gate_tests := top_comp_basic top_comp_triple_lfm top_comp_split_basic

# synthesis as for make synth that also keeps the stages which guide the equivalence check
gate-synth:
	@rm -rf $(BUILD)/gate-synth && mkdir -p $(BUILD)/gate-synth
	@echo "== gate-synth"
	@$(foreach t,$(TOPS), mkdir -p $(BUILD)/gate-synth/$(t); \
	  $(call check,gate-synth,$(t),$(call need_list,$($(t).f)) && \
	    $(call stage_synth_command,$(t),$($(t).f),$(BUILD)/gate-synth/$(t))) \
	  $(call synth_summary,$(BUILD)/gate-synth/$(t).log);)
	@$(call tally,$(BUILD)/gate-synth/results.txt)

# each netlist proved equal to its RTL; only a proof passes, no answer fails
lec:
	@rm -rf $(BUILD)/lec-$(NETLIST) && mkdir -p $(BUILD)/lec-$(NETLIST)
	@echo "== lec ($(NETLIST))"
	@$(foreach t,$(TOPS), \
	  $(call check,lec-$(NETLIST),$(t),$(call need_netlist,$(t)) && \
	    $(call lec_command,$(t),$($(t).f),$(BUILD)/lec-$(NETLIST)/$(t))) \
	  tail -n 2 $(BUILD)/lec-$(NETLIST)/$(t).log | sed 's/^/    /';)
	@$(call tally,$(BUILD)/lec-$(NETLIST)/results.txt)

# each netlist from unknown values through reset, then the gate tests of its variant
gates:
	@rm -rf $(BUILD)/gates-$(NETLIST) && mkdir -p $(BUILD)/gates-$(NETLIST)
	@echo "== gates ($(NETLIST))"
	@$(foreach t,$(TOPS), \
	  $(call check,gates-$(NETLIST),reset-$(t),$(call need_netlist,$(t)) && \
	    $(call gate_sim_command,$(t),$($(t).reset_f),tb_gate_reset,$(BUILD)/gates-$(NETLIST)/reset-$(t))) \
	  $(foreach g,$($(t).gate_tests), \
	    $(call check,gates-$(NETLIST),$(g),$(call need_netlist,$(t)) && \
	      $(call gate_sim_command,$(t),$($(t).gate_f),tb,$(BUILD)/gates-$(NETLIST)/$(g),$(g)))))
	@$(call tally,$(BUILD)/gates-$(NETLIST)/results.txt)

versions:
	@$(tool_versions)
	@verilator --version; slang --version | head -n 1; verible-verilog-format --version | head -n 1

clean:
	rm -rf $(BUILD)
