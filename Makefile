# ============================================================================
# Makefile : lint, test and elaboration of Moab-ME
# ============================================================================

SHELL     := bash
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
JOBS      ?= 2
SEED      ?= 1
export TMPDIR ?= /tmp

COMMON_F   := rtl/common/common.f
UNITS      := $(filter-out common top,$(patsubst rtl/%/,%,$(sort $(dir $(wildcard rtl/*/*.f)))))
HAS_TOP    := $(wildcard rtl/top/top.f)
LINT_UNITS := $(UNITS) $(if $(HAS_TOP),top)
UNIT_TESTS := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/tb_mme_*.sv))))
KNOWN      := $(shell sed -n 's/^known-failing: *//p' doc/known_issues.rst 2>/dev/null)

# files of one shipped build: the top takes every unit
unit_files = -f $(COMMON_F) $(if $(filter top,$(1)),$(foreach u,$(UNITS),-f rtl/$(u)/$(u).f)) -f rtl/$(1)/$(1).f
flat_files = $(shell cat $(COMMON_F) $(if $(filter top,$(1)),$(foreach u,$(UNITS),rtl/$(u)/$(u).f)) rtl/$(1)/$(1).f)

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Irtl/common lint/waivers.vlt

# Testbench builds print warnings without stopping, because testbench code is
# not shipped; the lint target holds the RTL to -Wall.
VERILATOR_SIM := $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
                 --timescale-override 1ns/1ps --x-initial unique --x-assign unique \
                 -Irtl/common -Idv/tb lint/waivers.vlt
SIM_ARGS      := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all ci lint elab test model-test help $(addprefix lint-,$(LINT_UNITS)) \
        $(addprefix elab-,$(LINT_UNITS)) $(addprefix test-,$(UNIT_TESTS))

all: ci

ci: lint test elab

help:
	@echo "targets: lint test elab ci, lint-<unit>, elab-<unit>, test-<unit>, model-test"
	@echo "units: $(LINT_UNITS)"
	@echo "unit tests: $(UNIT_TESTS)"

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(LINT_UNITS))
	@echo "lint: $(words $(LINT_UNITS)) builds clean"

$(addprefix lint-,$(LINT_UNITS)): lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) $(call unit_files,$*) --top-module mme_$*
	$(SLANG) --quiet -Werror -I rtl/common --top mme_$* $(call flat_files,$*)

# ============================================================================
# Elaboration
# ============================================================================

# Any latch, logic loop, undriven or multiply driven net stops the build.
ELAB_TOP := $(if $(HAS_TOP),top,$(UNITS))

elab: $(addprefix elab-,$(ELAB_TOP))
	@echo "elab: $(words $(ELAB_TOP)) designs clean"

$(addprefix elab-,$(LINT_UNITS)): elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -D SYNTHESIS -I rtl/common --top mme_$* \
	  $(call flat_files,$*); hierarchy -check -top mme_$*; proc; flatten; opt_clean; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# ============================================================================
# Tests
# ============================================================================

test:
	@pass=0; fail=0; known=0; failed=""; \
	for t in $(UNIT_TESTS) model; do \
	  if $(MAKE) --no-print-directory test-$$t > $(BUILD)/test-$$t.log 2>&1; then \
	    pass=$$((pass + 1)); echo "PASS test-$$t"; \
	  elif echo " $(KNOWN) " | grep -q " test-$$t "; then \
	    known=$$((known + 1)); echo "KNOWN test-$$t failed (listed in doc/known_issues.rst)"; \
	  else \
	    fail=$$((fail + 1)); failed="$$failed test-$$t"; echo "FAIL test-$$t (log $(BUILD)/test-$$t.log)"; \
	    tail -n 20 $(BUILD)/test-$$t.log; \
	  fi; \
	done; \
	echo "known-issue failures: $$known"; \
	echo "test: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(addprefix test-,$(UNIT_TESTS)): test-%:
	@mkdir -p $(BUILD)/test/$*
	$(VERILATOR_SIM) -f $(COMMON_F) $(if $(wildcard rtl/$*/$*.f),-f rtl/$*/$*.f) -f dv/unit/$*/tb.f \
	  --top-module tb_mme_$* -Mdir $(BUILD)/test/$*/obj > $(BUILD)/test/$*/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/test/$*/build.log; exit 1; }
	$(BUILD)/test/$*/obj/Vtb_mme_$* $(SIM_ARGS) | tee $(BUILD)/test/$*/run.log
	@grep -q '^PASS' $(BUILD)/test/$*/run.log && ! grep -q '^FAIL' $(BUILD)/test/$*/run.log

test-model: model-test

model-test:
	$(PYTHON) dv/model/test_model.py
