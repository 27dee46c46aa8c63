# ==============================================================================
# Makefile : lint, elaboration, tests and synthesis of Sliders-LRP
# ==============================================================================

include tools/tools.mk

SHELL        := bash
.SHELLFLAGS  := -eu -o pipefail -c
.DELETE_ON_ERROR:

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
TOP           := slr_top
SPAD_TOP      := slr_spad_top
RESET_PORT    := rst_n
BUILDS        := large small spad
LINT_BUILDS   := $(BUILDS) spad_reduced
SYNTH_BUILD   := large
SPAD_BUILD    := spad

# Builds whose name starts with spad are the SPAD histogrammer's
top_of         = $(if $(filter spad%,$(1)),$(SPAD_TOP),$(TOP))

build_list     = rtl/slr_$(1).f
MACRO_MODELS  := $(sort $(wildcard rtl/macro/*.sv))
MACROS        := $(filter fake%,$(basename $(notdir $(MACRO_MODELS))))
LINT_WAIVERS  := rtl/lint/waivers.vlt
SDC           := syn/slr_top.sdc
LAYOUT_CONFIG := syn/config.mk
SPAD_SDC      := syn/slr_spad_top.sdc
SPAD_CONFIG   := syn/spad_config.mk

BUILD_DIR     := build
JOBS          ?= $(shell nproc)
PYTHON        ?= python3

# ------------------------------------------------------------------------------
# Platform
# ------------------------------------------------------------------------------
FLOW_HOME     ?= /opt/orfs/flow
PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR       ?= $(PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT. Macro libraries go last because they are in ns and the
# first library sets the time unit.
SLOW_LIBS     := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS    := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SPACE := $(subst ,, )

require = test -f $(1) || { echo "error: $(1) is missing" >&2; exit 1; }

.PHONY: all lint elab test test-verilator coverage formal synth synth-spad pnr accuracy range-accuracy mutants clean
.PHONY: $(addprefix lint-,$(LINT_BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# ------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------
# useless-cast is off because a cast to a parameter width is needed for some
# parameter values and redundant for others.
SLANG_WARNINGS := -Wextra -Wno-useless-cast -Werror

lint: $(addprefix lint-,$(LINT_BUILDS))

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@$(call require,$(call build_list,$*))
	@$(call require,$(LINT_WAIVERS))
	verilator --lint-only -Wall --top-module $(call top_of,$*) $(LINT_WAIVERS) \
	  -f $(call build_list,$*) $(MACRO_MODELS)
	slang -q --top $(call top_of,$*) $(SLANG_WARNINGS) \
	  -f $(call build_list,$*) $(MACRO_MODELS)

# ------------------------------------------------------------------------------
# Elaboration
# ------------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call require,$(call build_list,$*))
	mkdir -p $(BUILD_DIR)/elab
	$(call elab_cmd,$(call build_list,$*),$(call top_of,$*),$(MACRO_MODELS),$(MACROS)) \
	  2>&1 | tee $(BUILD_DIR)/elab/$*.log

# ------------------------------------------------------------------------------
# Generated cases
# ------------------------------------------------------------------------------
# Case sets too large to commit are written from fixed seeds into build/cases
# before the tests that read them. Each generator takes --out DIR and runs
# again when it or any model source changes.
CASE_DIR        := build/cases
CASE_GENERATORS :=
CASE_GENERATORS += dv/model/gen_tracker.py
CASE_GENERATORS += dv/model/gen_sustained.py
CASE_GENERATORS += dv/model/gen_sets.py
CASE_GENERATORS += dv/model/gen_depth.py
MODEL_SOURCES   := $(wildcard dv/model/*.py)
CASE_STAMPS      = $(foreach generator,$(CASE_GENERATORS),$(CASE_DIR)/.$(basename $(notdir $(generator))).stamp)

.PHONY: cases
cases: $(CASE_STAMPS)

$(CASE_DIR)/.%.stamp: dv/model/%.py $(MODEL_SOURCES)
	mkdir -p $(CASE_DIR)
	$(PYTHON) $< --out $(CASE_DIR)
	touch $@

# ------------------------------------------------------------------------------
# Simulation
# ------------------------------------------------------------------------------
# Hand-worked checks of the model's surface, bottom and range arithmetic run
# ahead of the simulations that use its expected records, and the SPAD
# logarithm table must match its generator.
.PHONY: model-checks
model-checks:
	$(PYTHON) dv/model/test_surface.py
	$(PYTHON) dv/model/test_bottom_range.py
	$(PYTHON) rtl/slr_spad_log_table.py --check

test: cases model-checks
	$(PYTHON) dv/scripts/run_tests.py --sim $(SIM) -j $(JOBS)

test-verilator:
	$(PYTHON) dv/scripts/run_tests.py --sim verilator -j $(JOBS) --smoke

# Accuracy targets of the committed accuracy cases and of the generated sets,
# measured against the waveform truth from the records that their tests dump.
# With TEST_RUN_ID naming an earlier make test, as in CI, the records of that
# run are measured and nothing is simulated again; without it the cases run
# here first under a run id of their own. Nothing is measured unless every dump
# carries the stamp of a passing run of that id, so a failed run, a missing
# dump or one left from an older run fails. A missed target fails unless it is
# listed in dv/tests/known_issues.txt, and the report ends with N passed, N
# failed.
ACCURACY_REPORT := $(PYTHON) dv/model/accuracy_report.py
RUN_TESTS       := $(PYTHON) dv/scripts/run_tests.py --sim $(SIM)

accuracy: cases
	status=0; \
	tests="$$($(ACCURACY_REPORT) --tests)"; \
	run="$${TEST_RUN_ID:-}"; \
	if [ -z "$$run" ]; then \
	  run=accuracy-$$(date +%Y%m%dT%H%M%S)-$$$$; \
	  $(RUN_TESTS) -j $(JOBS) --run-id "$$run" --filter "$$tests" || status=1; \
	fi; \
	if $(RUN_TESTS) --records-of "$$run" --filter "$$tests"; then \
	  $(ACCURACY_REPORT) || status=1; \
	else \
	  status=1; \
	fi; \
	exit $$status

# Depth and horizontal offset against float64 over the vector set of the range
# unit testbench; the run fails above 2 mm and the worst errors are printed.
RANGE_LOG := $(BUILD_DIR)/sim/$(SIM)/large/tb_range/logs/range_accuracy.1.log

range-accuracy: cases
	rm -f $(RANGE_LOG)
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --sim $(SIM) -j $(JOBS) --filter '^range_accuracy$$' \
	  --no-known-issues || status=1; \
	grep -h 'worst' $(RANGE_LOG) || status=1; \
	exit $$status

# Depth and horizontal offset of the depth cases' records against float64 from
# each record's own water path, with the codes sent at the ports and with the
# exact geometry. A case fails above 2 mm, from the exact geometry only unless
# CASE_float64 is listed in dv/tests/known_issues.txt. The records are taken
# from the run that TEST_RUN_ID names, or from a run of the two cases here, as
# in the accuracy target, and no case is measured unless every dump carries
# the stamp of a passing run.
DEPTH_CASES := depth_large depth_small
DEPTH_TESTS := ^($(subst $(SPACE),|,$(DEPTH_CASES)))$$

.PHONY: depth-accuracy
depth-accuracy: cases
	passed=0; failed=0; known=0; \
	run="$${TEST_RUN_ID:-}"; \
	if [ -z "$$run" ]; then \
	  run=depth-$$(date +%Y%m%dT%H%M%S)-$$$$; \
	  $(RUN_TESTS) -j $(JOBS) --run-id "$$run" --filter '$(DEPTH_TESTS)' \
	    --no-known-issues || failed=$$((failed + 1)); \
	fi; \
	if $(RUN_TESTS) --records-of "$$run" --filter '$(DEPTH_TESTS)'; then \
	  for case in $(DEPTH_CASES); do \
	    echo "=== $$case"; \
	    status=0; \
	    $(PYTHON) dv/model/depth_accuracy.py $(BUILD_DIR)/sim/$$case.records \
	      $(CASE_DIR)/$$case/truth.txt --known $${case}_float64 || status=$$?; \
	    case $$status in \
	      0) passed=$$((passed + 1)) ;; \
	      3) known=$$((known + 1)) ;; \
	      *) failed=$$((failed + 1)) ;; \
	    esac; \
	  done; \
	else \
	  failed=$$((failed + $(words $(DEPTH_CASES)))); \
	fi; \
	echo "known issues: $$known (listed)"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# ------------------------------------------------------------------------------
# Coverage
# ------------------------------------------------------------------------------
# Line, branch and cover-point coverage of rtl/*.sv in Verilator over the test
# list. Only passing runs are merged. Old data is removed first so that a
# failed run cannot leave its data behind.
COV_DIR := $(BUILD_DIR)/cov

coverage: cases
	rm -rf $(COV_DIR)/runs $(COV_DIR)/merged.dat $(COV_DIR)/annotated
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --sim verilator --coverage -j $(JOBS) || status=1; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/runs/*.dat || status=1; \
	verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null || status=1; \
	$(PYTHON) dv/scripts/coverage_report.py $(COV_DIR)/merged.dat || status=1; \
	exit $$status

# ------------------------------------------------------------------------------
# Formal
# ------------------------------------------------------------------------------
# Unbounded proofs on the reduced build; the script ends with N passed, N failed.
formal:
	mkdir -p $(BUILD_DIR)/formal
	JOBS=$(JOBS) FORMAL_BUILD=$(BUILD_DIR)/formal formal/run_formal.sh 2>&1 | tee $(BUILD_DIR)/formal/formal.log

# ------------------------------------------------------------------------------
# Mutants
# ------------------------------------------------------------------------------
# Units whose own tests pass; each has its share of the mutant table drawn.
MUTANT_UNITS ?= capture accum gain mfilt surf bottom range regs \
                spad_frame spad_hist spad_read spad_pileup spad_pack spad_regs

mutants: cases spad-cases spad-pileup-vectors
	$(PYTHON) dv/mutants/run_mutants.py -j $(JOBS) $(MUTANT_UNITS)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
synth:
	@$(call require,$(call build_list,$(SYNTH_BUILD)))
	@$(call require,$(SDC))
	@$(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),$(call require,$(library));)
	rm -rf $(BUILD_DIR)/synth
	mkdir -p $(BUILD_DIR)/synth
	$(call synth_cmd,$(call build_list,$(SYNTH_BUILD)),$(TOP),$(SDC),$(BUILD_DIR)/synth,$(SLOW_LIBS) $(MACRO_LIBS),$(DONT_USE),$(RESET_PORT),$(JOBS)) \
	  2>&1 | tee $(BUILD_DIR)/synth/synth.log
	$(PYTHON) $(synth_report) $(BUILD_DIR)/synth --top $(TOP) --config $(LAYOUT_CONFIG)

# The SPAD histogrammer's shipped build, slow corner
synth-spad:
	@$(call require,$(call build_list,$(SPAD_BUILD)))
	@$(call require,$(SPAD_SDC))
	@$(foreach library,$(SLOW_LIBS) $(MACRO_LIBS),$(call require,$(library));)
	rm -rf $(BUILD_DIR)/synth-spad
	mkdir -p $(BUILD_DIR)/synth-spad
	$(call synth_cmd,$(call build_list,$(SPAD_BUILD)),$(SPAD_TOP),$(SPAD_SDC),$(BUILD_DIR)/synth-spad,$(SLOW_LIBS) $(MACRO_LIBS),$(DONT_USE),$(RESET_PORT),$(JOBS)) \
	  2>&1 | tee $(BUILD_DIR)/synth-spad/synth.log
	$(PYTHON) $(synth_report) $(BUILD_DIR)/synth-spad --top $(SPAD_TOP) --config $(SPAD_CONFIG)

# ------------------------------------------------------------------------------
# Layout
# ------------------------------------------------------------------------------
# Synthesis, layout, sign-off reports, equivalence and a gate-level run of
# each build, outside CI.
include tools/pnr.mk

pnr: $(addprefix pnr-,$(PNR_BUILDS))

# ------------------------------------------------------------------------------
# Housekeeping
# ------------------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)/sim $(BUILD_DIR)/elab $(BUILD_DIR)/synth $(BUILD_DIR)/cov $(BUILD_DIR)/formal $(CASE_DIR)
include dv/model/spad/spad.mk
