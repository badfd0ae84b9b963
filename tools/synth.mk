# Synthesis with gatesyn

# Use the ASAP7 slow corner, RVT, with the platform's dont-use list
SYNTH_PLATFORM     ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR      := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_MACROS       := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
                      fakeram_512x8 fakeram7_256x32 fakeram7_128x64 fakeram_256x64 \
                      fakeram_256x128 fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39
SYNTH_LIBS         := $(addprefix $(SYNTH_LIB_DIR)/, \
                        asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                        asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                        asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                        asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                        asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                        $(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LEFS         := $(addprefix $(SYNTH_PLATFORM)/lef/, \
                        asap7_tech_1x_201209.lef \
                        asap7sc7p5t_28_R_1x_220121a.lef \
                        $(addsuffix .lef,$(SYNTH_MACROS)))
SYNTH_DONT_USE     := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Set the run defaults, with the RAM wrappers' macro body
SYNTH_SDC          ?= syn/nmb_top.sdc
SYNTH_DEFINES      ?= NMB_RAM_MACROS
SYNTH_THREADS      ?= $(shell nproc)
SYNTH_MEM_MAX_BITS ?= 4096
SYNTH_FREE_PERIOD  ?= 0
BUILD              ?= large
UNIT               ?=
PARAMS             ?=
SYNTH_FILES        ?= rtl/$(BUILD).f

# Name a unit's output folder after the unit and its parameters
synth_empty     :=
synth_space     := $(synth_empty) $(synth_empty)
SYNTH_UNIT_NAME  = $(UNIT)$(subst $(synth_space),,$(foreach p,$(PARAMS),_$(subst =,,$(p))))

# $(1) top, $(2) file list, $(3) output folder, $(4) parameters as NAME=VALUE
SYNTH_CMD = gatesyn tools/synth.tcl top=$(1) filelist=$(2) sdc=$(SYNTH_SDC) out=$(3) \
  threads=$(SYNTH_THREADS) mem_max_bits=$(SYNTH_MEM_MAX_BITS) free_period=$(SYNTH_FREE_PERIOD) \
  $(addprefix lib=,$(SYNTH_LIBS)) $(addprefix lef=,$(SYNTH_LEFS)) \
  $(foreach p,$(SYNTH_DONT_USE),'dont_use=$(p)') $(addprefix define=,$(SYNTH_DEFINES)) \
  $(addprefix param=,$(4)) $(addprefix stages=,$(SYNTH_STAGES))

# $(1) top, $(2) file list, $(3) output folder, $(4) parameters
define SYNTH_RUN
	@test -d "$(SYNTH_LIB_DIR)" || { echo "synth: no ASAP7 libraries in $(SYNTH_LIB_DIR) (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(3)
	@echo "synth: $(1) from $(2), log in $(3)/log.txt"
	@{ $(call SYNTH_CMD,$(1),$(2),$(3),$(4)) 2>&1; echo $$? > $(3)/status; } | tee $(3)/log.txt \
	  | grep -E '^synth:|FLOW-04[0-4]|ERROR' || true
	@status=$$(cat $(3)/status); if [ "$$status" -ne 0 ]; then \
	  echo "synth: $(1) FAILED (exit $$status)"; exit 1; fi
endef

.PHONY: synth synth-unit $(addprefix synth-,$(BUILDS))

# Synthesize the whole design of each build
synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%: rtl/%.f
	$(call SYNTH_RUN,nmb_top,rtl/$*.f,$(BUILD_DIR)/synth/$*/nmb_top,)

# Synthesize one unit, for example UNIT=nmb_collar BUILD=large PARAMS=MEM=0
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT, for example UNIT=nmb_collar"; exit 1; }
	@test -f "$(SYNTH_FILES)" || { echo "synth-unit: file list $(SYNTH_FILES) not found"; exit 1; }
	$(call SYNTH_RUN,$(UNIT),$(SYNTH_FILES),$(BUILD_DIR)/synth/$(BUILD)/$(SYNTH_UNIT_NAME),$(PARAMS))
