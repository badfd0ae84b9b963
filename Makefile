# Neapolis-MBIST

BUILD_DIR ?= build
BUILDS    := small large
SEED      ?= 1
SLANG_WAIVERS ?=

include tools/tools.mk

.PHONY: all lint test elab model mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# Collect test registrations
TESTS :=
include $(sort $(wildcard dv/*/*/test.mk dv/*/test.mk))
-include model/model.mk

# Lint each build with Verilator and slang, with the flop and the macro RAM body
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: rtl/%.f
	@echo "lint: $* build, Verilator"
	verilator --lint-only -Wall lint/waivers.vlt -f rtl/$*.f --top-module nmb_top
	@echo "lint: $* build, slang"
	slang --quiet -Werror $(SLANG_WAIVERS) -f rtl/$*.f --top nmb_top
	@echo "lint: $* build with RAM macros, Verilator"
	verilator --lint-only -Wall lint/waivers.vlt -f rtl/$*.f -f rtl/asap7_models.f --top-module nmb_top
	@echo "lint: $* build with RAM macros, slang"
	slang --quiet -Werror $(SLANG_WAIVERS) -f rtl/$*.f -f rtl/asap7_models.f --top nmb_top

# Elaborate each build in synthesis, refusing latches, loops and bad nets
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: rtl/%.f
	@echo "elab: $* build"
	@mkdir -p $(BUILD_DIR)/elab-$*
	$(call ELAB_CMD,rtl/$*.f,nmb_top,$(BUILD_DIR)/elab-$*)

# Run every registered test in the simulator and in Verilator. A test marked
# NAME_SIM_ONLY runs in the simulator alone and one marked NAME_VL_ONLY in
# Verilator alone. Long runs listed in LONG_TESTS are left out of make test and
# run by name.
LONG_TESTS ?=

test: $(addprefix test-,$(filter-out $(LONG_TESTS),$(TESTS)))
	@echo "test: $(words $(filter-out $(LONG_TESTS),$(TESTS))) tests run, known issues are listed above"

# Test rule template: $(1) is the test name
define TEST_RULE
.PHONY: test-$(1) sim-$(1) vl-$(1)
test-$(1): $$(if $$($(1)_VL_ONLY),,sim-$(1)) $$(if $$($(1)_SIM_ONLY),,vl-$(1))
	@if [ ! -e $(BUILD_DIR)/$(1)/sim.failed ] && [ ! -e $(BUILD_DIR)/$(1)/vl.failed ]; then \
	  touch $(BUILD_DIR)/$(1)/PASSED; else rm -f $(BUILD_DIR)/$(1)/PASSED; fi

sim-$(1):
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/sim.failed
	@for seed in $$(or $$($(1)_SEEDS),$(SEED)); do \
	  echo "test $(1): simulator, seed $$$$seed"; \
	  $$(call SIM_CMD,$$(if $$($(1)_BUILD),rtl/$$($(1)_BUILD).f),$$($(1)_FILES),$$($(1)_TOP),$$$$seed,$$($(1)_ARGS),$(BUILD_DIR)/$(1)) \
	    > $(BUILD_DIR)/$(1)/sim_$$$$seed.log 2>&1; \
	  status=$$$$?; tail -n 5 $(BUILD_DIR)/$(1)/sim_$$$$seed.log; \
	  if [ $$$$status -ne 0 ] || ! grep -q 'PASS' $(BUILD_DIR)/$(1)/sim_$$$$seed.log; then \
	    echo "test $(1): FAILED in the simulator, seed $$$$seed (log $(BUILD_DIR)/$(1)/sim_$$$$seed.log)"; \
	    touch $(BUILD_DIR)/$(1)/sim.failed; \
	    $$(if $$($(1)_KNOWN_ISSUE),echo "test $(1): known issue (not counted): $$($(1)_KNOWN_ISSUE)",exit 1); fi; \
	done

vl-$(1): $$(call VL_BIN,$(1))
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/vl.failed
	@for seed in $$(or $$($(1)_SEEDS),$(SEED)); do \
	  echo "test $(1): Verilator, seed $$$$seed"; \
	  $$(call VL_BIN,$(1)) +verilator+seed+$$$$seed +verilator+rand+reset+2 $$($(1)_ARGS) \
	    > $(BUILD_DIR)/$(1)/vl_$$$$seed.log 2>&1; \
	  status=$$$$?; tail -n 5 $(BUILD_DIR)/$(1)/vl_$$$$seed.log; \
	  if [ $$$$status -ne 0 ] || ! grep -q 'PASS' $(BUILD_DIR)/$(1)/vl_$$$$seed.log; then \
	    echo "test $(1): FAILED in Verilator, seed $$$$seed (log $(BUILD_DIR)/$(1)/vl_$$$$seed.log)"; \
	    touch $(BUILD_DIR)/$(1)/vl.failed; \
	    $$(if $$($(1)_KNOWN_ISSUE),echo "test $(1): known issue (not counted): $$($(1)_KNOWN_ISSUE)",exit 1); fi; \
	done
endef

SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Tests that share a testbench, top and build share one Verilator binary
VL_KEY = $($(1)_TOP)-$(or $($(1)_BUILD),none)-$(basename $(notdir $($(1)_FILES)))
VL_BIN = $(BUILD_DIR)/vl/$(call VL_KEY,$(1))/sim

# A failed build leaves no binary, so every test that needs it fails. NAME_VL_FLAGS
# of the first test of a binary adds build options, such as a C++ optimization
# level for a large build.
define VL_RULE
$(call VL_BIN,$(1)): $(SOURCES)
	@mkdir -p $$(dir $$@)
	@echo "verilator: building $(call VL_KEY,$(1))"
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_COVERAGE) -j 0 \
	  $($(1)_VL_FLAGS) --top-module $($(1)_TOP) -Mdir $$(dir $$@) -o sim \
	  $(if $($(1)_BUILD),-f rtl/$($(1)_BUILD).f) -f $($(1)_FILES) \
	  > $$(dir $$@)build.log 2>&1 || { tail -n 20 $$(dir $$@)build.log; \
	  echo "verilator: build of $(call VL_KEY,$(1)) FAILED"; rm -f $$@; }
endef

VL_KEYS :=
$(foreach t,$(TESTS),$(if $(filter $(call VL_KEY,$(t)),$(VL_KEYS)),,\
  $(eval VL_KEYS += $(call VL_KEY,$(t)))$(eval $(call VL_RULE,$(t)))))

$(foreach t,$(TESTS),$(eval $(call TEST_RULE,$(t))))

# Run the mutants of every unit whose own tests pass
# Wait only for the catching tests, so that the long target runs go on beside
MUTANT_TESTS := $(sort $(shell tail -n +2 dv/mutants/table.tsv | cut -f9))

mutants: $(addprefix test-,$(MUTANT_TESTS))
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --build-dir $(BUILD_DIR)/mutants

clean:
	rm -rf $(BUILD_DIR)

# ---------------------------------------------------------------------------
# Coverage and formal proofs, outside CI
# ---------------------------------------------------------------------------

COVERAGE_DIR := $(BUILD_DIR)/coverage

# Every test that Verilator runs, except the key-on run, which alone takes
# about 19 minutes without coverage
COVERAGE_TESTS ?= $(filter-out top_keyon,$(foreach t,$(TESTS),$(if $($(t)_SIM_ONLY),,$(t))))

.PHONY: coverage coverage-run formal

# A known issue may stop before it writes its coverage file, so its file is
# used when present and not required
COVERAGE_FILES = $(foreach t,$(1),$(foreach s,$(or $($(t)_SEEDS),$(SEED)),$(COVERAGE_DIR)/$(t)/coverage_$(s).dat))

# Build and run with line coverage in a folder of its own, then merge and report
coverage:
	@echo "coverage: $(words $(COVERAGE_TESTS)) tests in Verilator with line coverage"
	@rm -f $(COVERAGE_DIR)/*/coverage_*.dat
	@status=0; \
	$(MAKE) -k --no-print-directory BUILD_DIR=$(COVERAGE_DIR) COVERAGE_RUN=1 \
	  VL_COVERAGE="--coverage-line --build-jobs 2" coverage-run || status=1; \
	python3 scripts/coverage.py --exclusions dv/coverage/exclusions.tsv \
	  --out $(COVERAGE_DIR)/merged.dat --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  $(call COVERAGE_FILES,$(foreach t,$(COVERAGE_TESTS),$(if $($(t)_KNOWN_ISSUE),,$(t)))) \
	  --optional $(call COVERAGE_FILES,$(foreach t,$(COVERAGE_TESTS),$(if $($(t)_KNOWN_ISSUE),$(t)))) \
	  || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi

# Give every seed its own coverage file
ifdef COVERAGE_RUN
$(foreach t,$(TESTS),$(eval $(t)_ARGS += +verilator+coverage+file+$(BUILD_DIR)/$(t)/coverage_$$$$seed.dat))
endif

coverage-run: $(addprefix vl-,$(COVERAGE_TESTS))

# SymbiYosys proofs, one harness per unit
FORMAL_UNITS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

formal: $(addprefix formal-,$(FORMAL_UNITS))
	@echo "formal: $(words $(FORMAL_UNITS)) units proved"

formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD_DIR)/formal
	@echo "formal: $*"
	@sby -f -j 2 --prefix $(BUILD_DIR)/formal/$* $< > $(BUILD_DIR)/formal/$*.log 2>&1; status=$$?; \
	  grep -E '(summary: +(engine|reached|failed|Elapsed clock))|DONE' $(BUILD_DIR)/formal/$*.log; \
	  if [ $$status -ne 0 ] || grep 'DONE' $(BUILD_DIR)/formal/$*.log | grep -qv 'DONE (PASS'; then \
	    echo "formal: $* FAILED (log $(BUILD_DIR)/formal/$*.log)"; exit 1; fi
