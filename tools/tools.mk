# ==============================================================================
# tools.mk : commands of the team's synthesis and simulation tools
# ==============================================================================

# ------------------------------------------------------------------------------
# Simulator
# ------------------------------------------------------------------------------
# The name selects a section of tools/simulators.ini in the test runner.
SIM := poppy

# ------------------------------------------------------------------------------
# Elaboration check
# ------------------------------------------------------------------------------
# $(1) file list, $(2) top, $(3) macro model files, $(4) macro names
elab_cmd = gatesyn lint --top $(2) --rules chip --no-latches \
           $(foreach file,$(3),--ours $(file)) \
           $(foreach macro,$(4),--blackbox $(macro)) \
           -f $(1)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
# $(1) file list, $(2) top, $(3) SDC, $(4) output folder, $(5) Liberty files
# in reading order, $(6) barred cell patterns, $(7) reset port, $(8) threads
synth_cmd = gatesyn tools/synth.tcl -top $(2) -list $(1) -sdc $(3) -out $(4) \
            -reset $(7) -threads $(8) \
            $(foreach library,$(5),-lib $(library)) \
            $(foreach pattern,$(6),-dont_use '$(pattern)')

# Reads the reports of synth_cmd
synth_report = tools/synth_report.py
