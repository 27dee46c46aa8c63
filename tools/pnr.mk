# ==============================================================================
# pnr.mk : layout, sign-off, equivalence and gate-level runs
# ==============================================================================

# Included by the Makefile after its design and platform settings. Each build
# is synthesized again with equivalence stages and fixed unit borders, laid out
# by laypnr under the OpenROAD flow scripts, checked, proved equal to its RTL
# unit by unit and simulated at gate level. The steps after synthesis all run
# even if one of them failed, and the target fails if any did. make pnr takes
# the waveform builds; the SPAD build has targets of its own (pnr-spad).

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
PNR_BUILDS      ?= large small
PNR_SPAD_BUILDS := $(SPAD_BUILD)
PNR_ALL_BUILDS  := $(sort $(PNR_BUILDS) $(PNR_SPAD_BUILDS))
PNR_DIR         ?= $(BUILD_DIR)/pnr
PNR_THREADS     ?= 4
PNR_EXE         ?= $(shell command -v laypnr)
PNR_CORNERS     := WC BC
EQ_THREADS      ?= 2
EQ_WALL         ?= 3600

# Top, constraints and layout settings of a build
pnr_is_spad     = $(filter spad%,$(1))
pnr_top         = $(call top_of,$(1))
pnr_sdc         = $(if $(call pnr_is_spad,$(1)),$(SPAD_SDC),$(SDC))
pnr_config      = $(if $(call pnr_is_spad,$(1)),$(SPAD_CONFIG),$(LAYOUT_CONFIG))
pnr_hold_margin = $(shell sed -n 's/^export  *SLR_HOLD_SIGNOFF_MARGIN *= *//p' $(call pnr_config,$(1)))

# Unit instances proved one by one, each against its RTL module
EQ_UNITS      := u_rst_sync=slr_rst_sync u_capture=slr_capture u_accum=slr_accum \
                 u_gain=slr_gain u_mfilt=slr_mfilt u_surf=slr_surf u_bottom=slr_bottom \
                 u_range=slr_range u_regs=slr_regs

# The SPAD histogram units are the instances g_beam[N].u_hist of a generate
# loop over the beams of the shipped build, each proved against slr_spad_hist
# with its own BEAM (INSTANCE=MODULE#NAME=VALUE).
SPAD_BEAMS    := $(shell sed -n 's/^ *localparam  *int  *unsigned  *NUM_BEAMS  *= *\([0-9]*\);.*/\1/p' \
                   rtl/build/slr_spad_build_shipped.sv)
EQ_UNITS_SPAD := u_rst_sync=slr_rst_sync u_regs=slr_spad_regs u_frame=slr_spad_frame \
                 $(foreach beam,$(shell seq 0 $$(($(or $(SPAD_BEAMS),0) - 1))),g_beam[$(beam)].u_hist=slr_spad_hist#BEAM=$(beam)) \
                 u_read=slr_spad_read u_pileup=slr_spad_pileup u_pack=slr_spad_pack
pnr_units       = $(if $(call pnr_is_spad,$(1)),$(EQ_UNITS_SPAD),$(EQ_UNITS))
pnr_quote       = $(if $(findstring [,$(1)),'$(1)',$(1))
pnr_units_check = $(if $(call pnr_is_spad,$(1)),@test -n "$(SPAD_BEAMS)" || \
                   { echo "error: no NUM_BEAMS in rtl/build/slr_spad_build_shipped.sv" >&2; exit 1; })

# Synthesis keeps the waveform units' borders unless it is given other units.
pnr_synth_units = $(if $(call pnr_is_spad,$(1)), -units '$(sort $(foreach unit,$(EQ_UNITS_SPAD),$(firstword $(subst #, ,$(word 2,$(subst =, ,$(unit)))))))')

# Model case of the gate-level run of each build
GL_CASE_large := dv/tests/cases/smoke_large
GL_CASE_small := dv/tests/cases/smoke_small
GL_CASE_spad  := dv/tests/cases/spad_smoke
GL_SEED       := 1
GL_LIST       := dv/gl/gl.f
GL_SPAD_LIST  := dv/gl/gl_spad.f
CELL_MODELS   := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                 $(PLATFORM_DIR)/verilog/stdcell/empty.v

# Package file of the build, testbench sources, top and the case file that
# must be there. The SPAD build's package file is the one that its netlist was
# synthesized from.
GL_PACKAGE_spad := rtl/build/slr_spad_build_shipped.sv
gl_package      = $(or $(GL_PACKAGE_$(1)),rtl/build/slr_build_$(1).sv)
gl_list         = $(if $(call pnr_is_spad,$(1)),$(GL_SPAD_LIST),$(GL_LIST))
gl_bench        = $(if $(call pnr_is_spad,$(1)),tb_spad,tb)
gl_case_file    = $(GL_CASE_$(1))/$(if $(call pnr_is_spad,$(1)),stim.txt,case.txt)

pnr_root       = $(abspath $(PNR_DIR)/$(1))
pnr_flow_dir   = $(call pnr_root,$(1))/flow
pnr_logs       = $(call pnr_flow_dir,$(1))/logs/asap7/$(call pnr_top,$(1))_$(1)/base
pnr_reports    = $(call pnr_flow_dir,$(1))/reports/asap7/$(call pnr_top,$(1))_$(1)/base
pnr_results    = $(call pnr_flow_dir,$(1))/results/asap7/$(call pnr_top,$(1))_$(1)/base

.PHONY: $(addprefix pnr-,$(PNR_ALL_BUILDS))

# One layout at a time, because each takes several GiB and four threads.
.NOTPARALLEL: pnr

# ------------------------------------------------------------------------------
# One build
# ------------------------------------------------------------------------------
# pnr-BUILD runs the steps below in order in a new folder. Each step is also a
# target of its own, so that a step can be run again on the folder that is
# there.
PNR_STEPS := synth layout check eq gl gl-routed

.PHONY: $(foreach step,$(PNR_STEPS),$(addprefix pnr-$(step)-,$(PNR_ALL_BUILDS)))
.PHONY: $(addprefix pnr-eq-synth-,$(PNR_ALL_BUILDS))

$(addprefix pnr-,$(PNR_ALL_BUILDS)): pnr-%:
	rm -rf $(call pnr_root,$*)
	$(MAKE) --no-print-directory pnr-synth-$*
	status=0; \
	$(MAKE) --no-print-directory pnr-layout-$* || status=1; \
	$(MAKE) --no-print-directory pnr-check-$* || status=1; \
	$(MAKE) --no-print-directory pnr-eq-$* || status=1; \
	$(MAKE) --no-print-directory pnr-gl-$* || status=1; \
	$(MAKE) --no-print-directory pnr-gl-routed-$* || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr-$*: FAILED"; else echo "pnr-$*: passed"; fi; \
	exit $$status

$(addprefix pnr-synth-,$(PNR_ALL_BUILDS)): pnr-synth-%:
	@$(call require,$(call build_list,$*))
	@$(call require,$(call pnr_sdc,$*))
	$(call pnr_units_check,$*)
	@$(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),$(call require,$(library));)
	rm -rf $(call pnr_root,$*)/synth
	mkdir -p $(call pnr_root,$*)/synth
	gatesyn tools/pnr_synth.tcl -stages $(call pnr_root,$*)/synth/stages$(call pnr_synth_units,$*) \
	  -top $(call pnr_top,$*) -list $(call build_list,$*) -sdc $(call pnr_sdc,$*) -out $(call pnr_root,$*)/synth \
	  -reset $(RESET_PORT) -threads $(PNR_THREADS) \
	  $(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),-lib $(library)) \
	  $(foreach pattern,$(DONT_USE),-dont_use '$(pattern)') \
	  > $(call pnr_root,$*)/synth/synth.log 2>&1
	grep 'FLOW-040' $(call pnr_root,$*)/synth/synth.log

$(addprefix pnr-layout-,$(PNR_ALL_BUILDS)): pnr-layout-%:
	@$(call require,$(call pnr_config,$*))
	@$(call require,$(call pnr_root,$*)/synth/$(call pnr_top,$*).v)
	@test -x "$(PNR_EXE)" || { echo "error: laypnr is not on PATH" >&2; exit 1; }
	rm -rf $(call pnr_flow_dir,$*)
	mkdir -p $(call pnr_flow_dir,$*)
	$(MAKE) -f $(FLOW_HOME)/Makefile -C $(call pnr_flow_dir,$*) \
	  DESIGN_CONFIG=$(abspath $(call pnr_config,$*)) FLOW_HOME=$(FLOW_HOME) \
	  SLR_BUILD=$* SLR_NETLIST=$(call pnr_root,$*)/synth/$(call pnr_top,$*).v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_THREADS) \
	  > $(call pnr_root,$*)/flow.log 2>&1 || \
	  { tail -n 20 $(call pnr_root,$*)/flow.log; echo "layout failed, see $(call pnr_root,$*)/flow.log"; exit 1; }

$(addprefix pnr-check-,$(PNR_ALL_BUILDS)): pnr-check-%:
	@test -n "$(call pnr_hold_margin,$*)" || { echo "error: $(call pnr_config,$*) sets no SLR_HOLD_SIGNOFF_MARGIN" >&2; exit 1; }
	$(PYTHON) tools/pnr_check.py --name "layout of the $* build" --corners $(PNR_CORNERS) \
	  --hold-margin $(call pnr_hold_margin,$*) \
	  --logs $(call pnr_logs,$*) --reports $(call pnr_reports,$*)

$(addprefix pnr-eq-,$(PNR_ALL_BUILDS)): pnr-eq-%:
	@$(call require,$(call pnr_results,$*)/6_final.v)
	@$(call require,$(call pnr_root,$*)/synth/$(call pnr_top,$*).hier.v)
	$(call pnr_units_check,$*)
	$(call eq_run,$*,$(call pnr_results,$*)/6_final.v,eq)

# The same proof on the synthesized netlist, outside make pnr
$(addprefix pnr-eq-synth-,$(PNR_ALL_BUILDS)): pnr-eq-synth-%:
	@$(call require,$(call pnr_root,$*)/synth/$(call pnr_top,$*).v)
	@$(call require,$(call pnr_root,$*)/synth/$(call pnr_top,$*).hier.v)
	$(call pnr_units_check,$*)
	$(call eq_run,$*,$(call pnr_root,$*)/synth/$(call pnr_top,$*).v,eq_synth)

$(addprefix pnr-gl-,$(PNR_ALL_BUILDS)): pnr-gl-%:
	@$(call require,$(call pnr_root,$*)/synth/$(call pnr_top,$*).v)
	@$(call require,$(call gl_case_file,$*))
	$(call gl_run,$*,$(call pnr_root,$*)/synth/$(call pnr_top,$*).v,gl)

$(addprefix pnr-gl-routed-,$(PNR_ALL_BUILDS)): pnr-gl-routed-%:
	@$(call require,$(call pnr_results,$*)/6_final.v)
	@$(call require,$(call gl_case_file,$*))
	$(call gl_run,$*,$(call pnr_results,$*)/6_final.v,gl_routed)

# ------------------------------------------------------------------------------
# Equivalence
# ------------------------------------------------------------------------------
# The whole netlist is too large for one proof, so each unit instance is cut
# out of the flat netlist by the ports that the hierarchical netlist of the
# synthesis gives it, and proved against a reference of its own module. The
# synchronized reset is then a primary input of every unit, and the reset
# synchronizer is proved on its own. The top level is proved with the units
# as boxes, and the flat netlist's connections between units are compared
# with the hierarchical netlist. Macros are compared at their pins. Only exit
# 0 of every job is a proof.
# $(1) build, $(2) flat netlist, $(3) folder under the build's folder
eq_run = \
  $(PYTHON) tools/pnr_eq.py --netlist $(2) --hier $(call pnr_root,$(1))/synth/$(call pnr_top,$(1)).hier.v \
    --file-list $(call build_list,$(1)) --top $(call pnr_top,$(1)) --clock clk \
    $(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(library)) \
    $(foreach macro,$(MACROS),--blackbox $(macro)) \
    $(foreach unit,$(call pnr_units,$(1)),--unit $(call pnr_quote,$(unit))) \
    --folder $(call pnr_root,$(1))/$(3) --threads $(EQ_THREADS) --wall $(EQ_WALL) \
    2>&1 | tee $(call pnr_root,$(1))/$(3).log

# ------------------------------------------------------------------------------
# Gate level
# ------------------------------------------------------------------------------
# The synthesized or routed netlist with the kit's cell models, from unknown
# values, on the top-level testbench of its top, built by dv/gl/gl.f or
# dv/gl/gl_spad.f. The run passes only with exit 0, TEST PASSED and cycles
# checked after reset.
# $(1) build, $(2) netlist, $(3) folder under the build's folder
gl_run = \
  gl_dir=$(call pnr_root,$(1))/$(3); \
  rm -rf $$gl_dir; mkdir -p $$gl_dir; \
  code=0; \
  poppy sim --timescale 1ns/1ps -nospecify --threads 1 --cache $$gl_dir/cache \
    $(call gl_package,$(1)) -f $(call gl_list,$(1)) $(CELL_MODELS) \
    $(2) --top $(call gl_bench,$(1)) --seed $(GL_SEED) +case=$(GL_CASE_$(1)) \
    > $$gl_dir/sim.log 2>&1 || code=$$?; \
  tail -n 4 $$gl_dir/sim.log; echo "simulator exit $$code"; \
  test $$code -eq 0 && grep -q '^TEST PASSED' $$gl_dir/sim.log && \
  grep -Eq '^gl_known_chk: [1-9][0-9]* cycles checked after reset' $$gl_dir/sim.log
