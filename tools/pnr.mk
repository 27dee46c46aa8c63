# ==============================================================================
# pnr.mk : layout, sign-off, equivalence and gate-level runs
# ==============================================================================

# Included by the Makefile after its design and platform settings. Each build
# is synthesized again with equivalence stages, laid out by laypnr under the
# OpenROAD flow scripts, checked, proved equal to its RTL and simulated at gate
# level. The steps after synthesis all run even if one of them failed, and the
# target fails if any did.

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
PNR_BUILDS    ?= large small
PNR_DIR       ?= $(BUILD_DIR)/pnr
PNR_THREADS   ?= 4
PNR_EXE       ?= $(shell command -v laypnr)
PNR_CORNERS   := WC BC
EQ_THREADS    ?= 2
EQ_WALL       ?= 3600

# Model case of the gate-level run of each build
GL_CASE_large := dv/tests/cases/smoke_large
GL_CASE_small := dv/tests/cases/smoke_small
GL_SEED       := 1
GL_LIST       := dv/gl/gl.f
CELL_MODELS   := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                 $(PLATFORM_DIR)/verilog/stdcell/empty.v

pnr_root       = $(abspath $(PNR_DIR)/$(1))
pnr_flow_dir   = $(call pnr_root,$(1))/flow
pnr_logs       = $(call pnr_flow_dir,$(1))/logs/asap7/$(TOP)_$(1)/base
pnr_reports    = $(call pnr_flow_dir,$(1))/reports/asap7/$(TOP)_$(1)/base
pnr_results    = $(call pnr_flow_dir,$(1))/results/asap7/$(TOP)_$(1)/base

.PHONY: $(addprefix pnr-,$(PNR_BUILDS))

# One layout at a time, because each takes several GiB and four threads.
.NOTPARALLEL: pnr

# ------------------------------------------------------------------------------
# One build
# ------------------------------------------------------------------------------
# pnr-BUILD runs the steps below in order in a new folder. Each step is also a
# target of its own, so that a step can be run again on the folder that is
# there.
PNR_STEPS := synth layout check eq gl

.PHONY: $(foreach step,$(PNR_STEPS),$(addprefix pnr-$(step)-,$(PNR_BUILDS)))

$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	rm -rf $(call pnr_root,$*)
	$(MAKE) --no-print-directory pnr-synth-$*
	status=0; \
	$(MAKE) --no-print-directory pnr-layout-$* || status=1; \
	$(MAKE) --no-print-directory pnr-check-$* || status=1; \
	$(MAKE) --no-print-directory pnr-eq-$* || status=1; \
	$(MAKE) --no-print-directory pnr-gl-$* || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr-$*: FAILED"; else echo "pnr-$*: passed"; fi; \
	exit $$status

$(addprefix pnr-synth-,$(PNR_BUILDS)): pnr-synth-%:
	@$(call require,$(call build_list,$*))
	@$(call require,$(SDC))
	@$(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),$(call require,$(library));)
	rm -rf $(call pnr_root,$*)/synth
	mkdir -p $(call pnr_root,$*)/synth
	gatesyn tools/pnr_synth.tcl -stages $(call pnr_root,$*)/synth/stages \
	  -top $(TOP) -list $(call build_list,$*) -sdc $(SDC) -out $(call pnr_root,$*)/synth \
	  -reset $(RESET_PORT) -threads $(PNR_THREADS) \
	  $(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),-lib $(library)) \
	  $(foreach pattern,$(DONT_USE),-dont_use '$(pattern)') \
	  > $(call pnr_root,$*)/synth/synth.log 2>&1
	grep 'FLOW-040' $(call pnr_root,$*)/synth/synth.log

$(addprefix pnr-layout-,$(PNR_BUILDS)): pnr-layout-%:
	@$(call require,$(LAYOUT_CONFIG))
	@$(call require,$(call pnr_root,$*)/synth/$(TOP).v)
	@test -x "$(PNR_EXE)" || { echo "error: laypnr is not on PATH" >&2; exit 1; }
	rm -rf $(call pnr_flow_dir,$*)
	mkdir -p $(call pnr_flow_dir,$*)
	$(MAKE) -f $(FLOW_HOME)/Makefile -C $(call pnr_flow_dir,$*) \
	  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) FLOW_HOME=$(FLOW_HOME) \
	  SLR_BUILD=$* SLR_NETLIST=$(call pnr_root,$*)/synth/$(TOP).v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_THREADS) \
	  > $(call pnr_root,$*)/flow.log 2>&1 || \
	  { tail -n 20 $(call pnr_root,$*)/flow.log; echo "layout failed, see $(call pnr_root,$*)/flow.log"; exit 1; }

$(addprefix pnr-check-,$(PNR_BUILDS)): pnr-check-%:
	$(PYTHON) tools/pnr_check.py --name "layout of the $* build" --corners $(PNR_CORNERS) \
	  --logs $(call pnr_logs,$*) --reports $(call pnr_reports,$*)

$(addprefix pnr-eq-,$(PNR_BUILDS)): pnr-eq-%:
	@$(call require,$(call pnr_results,$*)/6_final.v)
	@$(call require,$(call pnr_root,$*)/synth/stages/ladder.txt)
	$(call eq_run,$*)

$(addprefix pnr-gl-,$(PNR_BUILDS)): pnr-gl-%:
	@$(call require,$(call pnr_root,$*)/synth/$(TOP).v)
	@$(call require,$(GL_CASE_$*)/case.txt)
	$(call gl_run,$*)

# ------------------------------------------------------------------------------
# Equivalence
# ------------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so it runs in the real folder eq/ with its inputs in eq/in/. Only
# exit 0 is a proof.
eq_run = \
  eq_dir=$$(realpath $(call pnr_root,$(1)))/eq; \
  rm -rf $$eq_dir; mkdir -p $$eq_dir/in; \
  gatesyn ref --top $(TOP) \
    $(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(library)) \
    $(foreach macro,$(MACROS),--blackbox $(macro)) \
    --findings $$eq_dir/in/findings.txt -o $$eq_dir/in/ref.v \
    -f $(call build_list,$(1)) > $$eq_dir/ref.log 2>&1; \
  cp $(call pnr_results,$(1))/6_final.v $$eq_dir/in/net.v; \
  cp -r $(call pnr_root,$(1))/synth/stages $$eq_dir/in/stages; \
  $(PYTHON) tools/eqcheck_job.py --folder $$eq_dir --top $(TOP) --clock clk \
    --threads $(EQ_THREADS) --wall $(EQ_WALL) \
    $(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(library)); \
  code=0; ( cd $$eq_dir && eqcheck --config job.yaml > run.log 2>&1 ) || code=$$?; \
  tail -n 3 $$eq_dir/run.log; echo "eqcheck exit $$code"; \
  test $$code -eq 0

# ------------------------------------------------------------------------------
# Gate level
# ------------------------------------------------------------------------------
# The synthesized netlist with the kit's cell models, from unknown values.
# The run passes only with exit 0, TEST PASSED and cycles checked after reset.
gl_run = \
  gl_dir=$(call pnr_root,$(1))/gl; \
  rm -rf $$gl_dir; mkdir -p $$gl_dir; \
  code=0; \
  poppy sim --timescale 1ns/1ps -nospecify --threads 1 --cache $$gl_dir/cache \
    rtl/build/slr_build_$(1).sv -f $(GL_LIST) $(CELL_MODELS) \
    $(call pnr_root,$(1))/synth/$(TOP).v --top tb --seed $(GL_SEED) +case=$(GL_CASE_$(1)) \
    > $$gl_dir/sim.log 2>&1 || code=$$?; \
  tail -n 4 $$gl_dir/sim.log; echo "simulator exit $$code"; \
  test $$code -eq 0 && grep -q '^TEST PASSED' $$gl_dir/sim.log && \
  grep -Eq '^gl_known_chk: [1-9][0-9]* cycles checked after reset' $$gl_dir/sim.log
