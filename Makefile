# Neapolis-MBIST

BUILD_DIR ?= build
BUILDS    := small large
SEED      ?= 1
SLANG_WAIVERS ?=

# Append the user and system CPU seconds of a command to file $(1), and print their sum
CPU_TIME = /usr/bin/time -f '%U %S' -a -o $(1)
CPU_SUM = $$(awk '{sum += $$1 + $$2} END {printf "%d", sum}' $(1))

include tools/tools.mk

.PHONY: all lint test elab model mutants coverage formal clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# Collect test registrations
TESTS :=
include $(sort $(wildcard dv/*/*/test.mk dv/*/test.mk))
-include model/model.mk

# Lint each build with Verilator and slang, with the flop and the macro RAM
# body. The four steps of a build are targets of their own, so that make -j
# runs them side by side.
LINT_STEPS := verilator slang macros-verilator macros-slang

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: $(addprefix lint-%-,$(LINT_STEPS))

.PHONY: $(foreach b,$(BUILDS),$(addprefix lint-$(b)-,$(LINT_STEPS)))

$(addsuffix -verilator,$(addprefix lint-,$(BUILDS))): lint-%-verilator: rtl/%.f
	@echo "lint: $* build, Verilator"
	verilator --lint-only -Wall lint/waivers.vlt -f rtl/$*.f --top-module nmb_top

$(addsuffix -slang,$(addprefix lint-,$(BUILDS))): lint-%-slang: rtl/%.f
	@echo "lint: $* build, slang"
	slang --quiet -Werror $(SLANG_WAIVERS) -f rtl/$*.f --top nmb_top

$(addsuffix -macros-verilator,$(addprefix lint-,$(BUILDS))): lint-%-macros-verilator: rtl/%.f
	@echo "lint: $* build with RAM macros, Verilator"
	verilator --lint-only -Wall lint/waivers.vlt -f rtl/$*.f -f rtl/asap7_models.f --top-module nmb_top

$(addsuffix -macros-slang,$(addprefix lint-,$(BUILDS))): lint-%-macros-slang: rtl/%.f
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
# run by name. A simulator run takes NAME_SIM_THREADS threads, one by default,
# because on a full machine one thread per run costs the least CPU time. A run
# with NAME_NICE set starts at that niceness. A raise above the default needs
# root, and without it the run goes on at the default with a warning from nice.
LONG_TESTS ?=

# Tests that share a testbench, top and build share one Verilator binary
VL_KEY = $($(1)_TOP)-$(or $($(1)_BUILD),none)-$(basename $(notdir $($(1)_FILES)))
VL_BIN = $(BUILD_DIR)/vl/$(call VL_KEY,$(1))/sim

# Make starts prerequisites in their order, so the longest runs come first and
# every Verilator build next, to keep them off the end of a make -j run. The
# longest unit tests follow the builds, ahead of the other tests.
FIRST_TESTS ?= top_keyon top_fuse_retire top_campaign_0 top_campaign_32 top_campaign_63 top_campaign_94 \
  top_sig_campaign_0 top_sig_campaign_32 top_sig_campaign_63 top_sig_campaign_94
EARLY_TESTS ?= review_group group
RUN_TESTS := $(filter-out $(LONG_TESTS),$(filter $(TESTS),$(FIRST_TESTS) $(EARLY_TESTS)) \
  $(filter-out $(FIRST_TESTS) $(EARLY_TESTS),$(TESTS)))
RUN_VL_BINS := $(foreach t,$(RUN_TESTS),$(if $($(t)_SIM_ONLY),,$(call VL_BIN,$(t))))

test: $(addprefix test-,$(filter $(FIRST_TESTS),$(RUN_TESTS))) $(RUN_VL_BINS) \
  $(addprefix test-,$(filter-out $(FIRST_TESTS),$(RUN_TESTS)))
	@echo "test: $(words $(RUN_TESTS)) tests run, known issues are listed above"

# Runs of one testbench, top and build share the simulator's cache, so that
# the design is compiled once rather than in every run. The simulator checks
# the sources against the cache and replaces a cache file whole, so runs side
# by side read either the old file or the new one. It keeps nothing when the
# folder is missing, so the folder is made first.
SIM_CACHE = $(BUILD_DIR)/sim_cache/$(call VL_KEY,$(1))

# Test rule template: $(1) is the test name. Each seed in each simulator is a
# target of its own, so that make -j runs them side by side. NAME_DEPS lists
# files that every run of a test needs first. A known issue is marked per run,
# by NAME_KNOWN_ISSUE_sim_SEED or NAME_KNOWN_ISSUE_vl_SEED set to its reason,
# and a failure of that run alone is reported but not counted.
define TEST_RULE
$(1)_SEED_LIST := $$(or $$($(1)_SEEDS),$(SEED))
$(1)_SIM_RUNS := $$(if $$($(1)_VL_ONLY),,$$(addprefix sim-$(1)/,$$($(1)_SEED_LIST)))
$(1)_VL_RUNS := $$(if $$($(1)_SIM_ONLY),,$$(addprefix vl-$(1)/,$$($(1)_SEED_LIST)))

.PHONY: test-$(1) sim-$(1) vl-$(1) $$($(1)_SIM_RUNS) $$($(1)_VL_RUNS)
test-$(1): $$($(1)_SIM_RUNS) $$($(1)_VL_RUNS)
	@failed=""; for run in $$(subst -$(1)/,_,$$^); do \
	  [ -e $(BUILD_DIR)/$(1)/$$$$run.failed ] && failed=yes; done; \
	if [ -z "$$$$failed" ]; then touch $(BUILD_DIR)/$(1)/PASSED; else rm -f $(BUILD_DIR)/$(1)/PASSED; fi

sim-$(1): $$(addprefix sim-$(1)/,$$($(1)_SEED_LIST))
vl-$(1): $$(addprefix vl-$(1)/,$$($(1)_SEED_LIST))

$$(addprefix sim-$(1)/,$$($(1)_SEED_LIST)): sim-$(1)/%: $$($(1)_DEPS)
	@mkdir -p $(BUILD_DIR)/$(1) $(call SIM_CACHE,$(1))
	@rm -f $(BUILD_DIR)/$(1)/sim_$$*.failed $(BUILD_DIR)/$(1)/sim_$$*.cpu $(BUILD_DIR)/$(1)/PASSED
	@echo "test $(1): simulator, seed $$*"
	@start=$$$$(date +%s); \
	$(call CPU_TIME,$(BUILD_DIR)/$(1)/sim_$$*.cpu) $$(if $$($(1)_NICE),nice -n $$($(1)_NICE)) $$(call SIM_CMD,$$(if $$($(1)_BUILD),rtl/$$($(1)_BUILD).f),$$($(1)_FILES),$$($(1)_TOP),$$*,$$($(1)_ARGS),$(call SIM_CACHE,$(1)),$$(or $$($(1)_SIM_THREADS),1)) \
	  > $(BUILD_DIR)/$(1)/sim_$$*.log 2>&1; \
	status=$$$$?; tail -n 5 $(BUILD_DIR)/$(1)/sim_$$*.log; \
	echo "test $(1): simulator, seed $$*, ended after $$$$(( $$$$(date +%s) - start )) s," \
	  "CPU $$(call CPU_SUM,$(BUILD_DIR)/$(1)/sim_$$*.cpu) s"; \
	if [ $$$$status -ne 0 ] || ! grep -q 'PASS' $(BUILD_DIR)/$(1)/sim_$$*.log; then \
	  echo "test $(1): FAILED in the simulator, seed $$* (log $(BUILD_DIR)/$(1)/sim_$$*.log)"; \
	  touch $(BUILD_DIR)/$(1)/sim_$$*.failed; \
	  $$(if $$($(1)_KNOWN_ISSUE_sim_$$*),echo "test $(1): known issue (not counted): $$($(1)_KNOWN_ISSUE_sim_$$*)",exit 1); fi

$$(addprefix vl-$(1)/,$$($(1)_SEED_LIST)): vl-$(1)/%: $$(call VL_BIN,$(1)) $$($(1)_DEPS)
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/vl_$$*.failed $(BUILD_DIR)/$(1)/vl_$$*.cpu $(BUILD_DIR)/$(1)/PASSED \
	  $(BUILD_DIR)/$(1)/coverage_$$*.dat
	@echo "test $(1): Verilator, seed $$*"
	@start=$$$$(date +%s); \
	$(call CPU_TIME,$(BUILD_DIR)/$(1)/vl_$$*.cpu) $$(call VL_BIN,$(1)) +verilator+seed+$$* +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD_DIR)/$(1)/coverage_$$*.dat $$($(1)_ARGS) \
	  > $(BUILD_DIR)/$(1)/vl_$$*.log 2>&1; \
	status=$$$$?; tail -n 5 $(BUILD_DIR)/$(1)/vl_$$*.log; \
	echo "test $(1): Verilator, seed $$*, ended after $$$$(( $$$$(date +%s) - start )) s," \
	  "CPU $$(call CPU_SUM,$(BUILD_DIR)/$(1)/vl_$$*.cpu) s"; \
	if [ $$$$status -ne 0 ] || ! grep -q 'PASS' $(BUILD_DIR)/$(1)/vl_$$*.log; then \
	  echo "test $(1): FAILED in Verilator, seed $$* (log $(BUILD_DIR)/$(1)/vl_$$*.log)"; \
	  touch $(BUILD_DIR)/$(1)/vl_$$*.failed; \
	  $$(if $$($(1)_KNOWN_ISSUE_vl_$$*),echo "test $(1): known issue (not counted): $$($(1)_KNOWN_ISSUE_vl_$$*)",exit 1); fi
endef

SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)


# A failed build leaves no binary, so every test that needs it fails. The C++
# is compiled by a make below this one, which shares the job slots of make -j.
# NAME_VL_FLAGS of the first test of a binary replaces the Verilator options
# of VL_FLAGS, and NAME_VL_CFLAGS the C++ options of VL_CFLAGS. Every binary
# counts line, branch and cover points, and every run writes them next to its
# log for make coverage.
VL_COVERAGE ?= --coverage-line --coverage-user

# Compile the C++ in eight files at -O1 and the start-up code at -O0. Verilator's
# default of one file per class at -Os compiles far slower, mostly on the
# start-up code, which coverage makes large.
VL_FLAGS ?= --output-groups 8
VL_CFLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0

# Every binary compiles the same objects of Verilator's run-time library with
# the same options, so they go through ccache where it is installed, and every
# build but the first takes them from the cache. The model's own files are
# unique and use precompiled headers, so they are compiled directly.
VL_CCACHE := $(if $(shell command -v ccache 2>/dev/null),yes)
VL_CCACHE_DIR := $(abspath $(BUILD_DIR))/vl/ccache

# Remove the precompiled headers once the binary links. They take about 90 MB
# a binary and only its compile reads them, and a later build makes them again.

define VL_RULE
$(call VL_BIN,$(1)): $(SOURCES)
	@mkdir -p $$(dir $$@)
	@rm -f $$@ $$(dir $$@)V$($(1)_TOP).mk $$(dir $$@)build.cpu
	@echo "verilator: building $(call VL_KEY,$(1))"
	@date +%s > $$(dir $$@)build.start
	@$(call CPU_TIME,$$(dir $$@)build.cpu) verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style $(VL_COVERAGE) \
	  $(or $($(1)_VL_FLAGS),$(VL_FLAGS)) --top-module $($(1)_TOP) -Mdir $$(dir $$@) -o sim \
	  $(if $($(1)_BUILD),-f rtl/$($(1)_BUILD).f) -f $($(1)_FILES) \
	  > $$(dir $$@)build.log 2>&1 || { tail -n 20 $$(dir $$@)build.log; \
	  echo "verilator: build of $(call VL_KEY,$(1)) FAILED"; }
	+@[ ! -e $$(dir $$@)V$($(1)_TOP).mk ] || CCACHE_DIR=$(VL_CCACHE_DIR) $(call CPU_TIME,$$(dir $$@)build.cpu) \
	  $(MAKE) -s -C $$(dir $$@) -f V$($(1)_TOP).mk $(or $($(1)_VL_CFLAGS),$(VL_CFLAGS)) \
	  $(if $(VL_CCACHE),OBJCACHE='$$$$(if $$$$(filter verilated%.o,$$$$@),ccache)') \
	  >> $$(dir $$@)build.log 2>&1 || { tail -n 20 $$(dir $$@)build.log; \
	  echo "verilator: build of $(call VL_KEY,$(1)) FAILED"; rm -f $$@; }
	@[ ! -e $$@ ] || echo "verilator: built $(call VL_KEY,$(1)) in $$$$(( $$$$(date +%s) - $$$$(cat $$(dir $$@)build.start) )) s," \
	  "CPU $$(call CPU_SUM,$$(dir $$@)build.cpu) s"
	@rm -f $$(dir $$@)*.gch
endef

VL_KEYS :=
$(foreach t,$(TESTS),$(if $(filter $(call VL_KEY,$(t)),$(VL_KEYS)),,\
  $(eval VL_KEYS += $(call VL_KEY,$(t)))$(eval $(call VL_RULE,$(t)))))

$(foreach t,$(TESTS),$(eval $(call TEST_RULE,$(t))))

# Run every mutant row once the catching tests of all rows pass, MUTANT_JOBS at a time.
# Wait only for the catching tests, so that the long target runs go on beside.
MUTANT_TESTS := $(sort $(shell tail -n +2 dv/mutants/table.tsv | cut -f9))
MUTANT_JOBS ?= $(shell nproc)

mutants: $(addprefix test-,$(MUTANT_TESTS))
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --build-dir $(BUILD_DIR)/mutants \
	  --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD_DIR)

# Merge the coverage files of the Verilator runs of make test and check them.
# A run marked as a known issue may stop before it writes its file, so its
# file is used when present and not required.
COVERAGE_TESTS ?= $(foreach t,$(RUN_TESTS),$(if $($(t)_SIM_ONLY),,$(t)))
COVERAGE_RUNS := $(foreach t,$(COVERAGE_TESTS),$(addprefix vl-$(t)/,$(or $($(t)_SEEDS),$(SEED))))
COVERAGE_FILES = $(foreach r,$(1),$(BUILD_DIR)/$(subst /,/coverage_,$(patsubst vl-%,%,$(r))).dat)
COVERAGE_KNOWN = $($(subst /,_KNOWN_ISSUE_vl_,$(patsubst vl-%,%,$(1))))

coverage: $(COVERAGE_RUNS)
	@echo "coverage: merging the runs of $(words $(COVERAGE_TESTS)) tests in Verilator"
	@mkdir -p $(BUILD_DIR)/coverage
	python3 scripts/coverage.py --exclusions dv/coverage/exclusions.tsv \
	  --out $(BUILD_DIR)/coverage/merged.dat --uncovered $(BUILD_DIR)/coverage/uncovered.txt \
	  $(call COVERAGE_FILES,$(foreach r,$(COVERAGE_RUNS),$(if $(call COVERAGE_KNOWN,$(r)),,$(r)))) \
	  --optional $(call COVERAGE_FILES,$(foreach r,$(COVERAGE_RUNS),$(if $(call COVERAGE_KNOWN,$(r)),$(r))))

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
