# ==============================================================================
# spad.mk : SPAD model cases, pile-up vectors and recovery figures
# ==============================================================================

SPAD_MODEL_DIR     := dv/model/spad
SPAD_MODEL_SOURCES := $(wildcard $(SPAD_MODEL_DIR)/*.py)
SPAD_CASES         := $(wildcard dv/tests/cases/spad_*)
SPAD_CASE_STAMP    := $(CASE_DIR)/.spad_cases.stamp
SPAD_VECTOR_DIR    := $(CASE_DIR)/pileup_vectors
SPAD_VECTOR_STAMP  := $(SPAD_VECTOR_DIR)/.stamp

.PHONY: spad-cases spad-pileup-vectors spad-recovery

# ------------------------------------------------------------------------------
# Cases
# ------------------------------------------------------------------------------
# The large set is written into build/cases. The committed cases must match
# their generator, and every case's corrected bins must agree with float64
# Coates on its raw words.
spad-cases: $(SPAD_CASE_STAMP)

$(SPAD_CASE_STAMP): $(SPAD_MODEL_SOURCES) $(foreach case,$(SPAD_CASES),$(wildcard $(case)/*))
	mkdir -p $(CASE_DIR)
	$(PYTHON) $(SPAD_MODEL_DIR)/gen_spad_cases.py --set generated --out $(CASE_DIR)
	$(PYTHON) $(SPAD_MODEL_DIR)/gen_spad_stress.py --out $(CASE_DIR)
	$(PYTHON) $(SPAD_MODEL_DIR)/gen_spad_cases.py --check --out dv/tests/cases
	$(PYTHON) $(SPAD_MODEL_DIR)/check_spad_cases.py $(SPAD_CASES) \
	  $(addprefix $(CASE_DIR)/,$(shell $(PYTHON) $(SPAD_MODEL_DIR)/gen_spad_cases.py --list)) \
	  $(addprefix $(CASE_DIR)/,$(shell $(PYTHON) $(SPAD_MODEL_DIR)/gen_spad_stress.py --list --out $(CASE_DIR)))
	touch $@

# ------------------------------------------------------------------------------
# Pile-up unit vectors
# ------------------------------------------------------------------------------
spad-pileup-vectors: $(SPAD_VECTOR_STAMP)

$(SPAD_VECTOR_STAMP): $(SPAD_MODEL_SOURCES)
	mkdir -p $(SPAD_VECTOR_DIR)
	$(PYTHON) $(SPAD_MODEL_DIR)/gen_pileup_vectors.py --out $(SPAD_VECTOR_DIR)
	touch $@

test: spad-cases spad-pileup-vectors

# ------------------------------------------------------------------------------
# Pile-up recovery
# ------------------------------------------------------------------------------
# The two recovery_rtl cases give the figures of beats that the top-level test
# compares bit-exact with the block's output.
spad-recovery: spad-cases
	$(PYTHON) $(SPAD_MODEL_DIR)/spad_recovery.py \
	  --case $(CASE_DIR)/spad_recovery_rtl_first $(CASE_DIR)/spad_recovery_rtl_dead
