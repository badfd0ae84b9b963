# Redundancy analysis unit tests and the verdict target

# The analysis core unrolls into one C++ function of some 18 MB that takes
# over 20 minutes to compile at -O1 and about a minute at -O0, while every run
# takes seconds, so both binaries are compiled at -O0
BIRA_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0

TESTS += bira
bira_FILES := dv/unit/bira/bira.f
bira_TOP := tb_bira
bira_VL_CFLAGS := $(BIRA_VL_CFLAGS)
bira_BUILD := small
bira_SEEDS := 1 2 3

TESTS += bira_large
bira_large_FILES := dv/unit/bira/bira.f
bira_large_TOP := tb_bira
bira_large_VL_CFLAGS := $(BIRA_VL_CFLAGS)
bira_large_BUILD := large
bira_large_SEEDS := 4 5

TESTS += bira_outside
bira_outside_FILES := dv/unit/bira/bira.f
bira_outside_TOP := tb_bira
bira_outside_VL_CFLAGS := $(BIRA_VL_CFLAGS)
bira_outside_BUILD := small
bira_outside_ARGS := +test=outside

# Draw the maps and search them before either simulator runs
BIRA_TARGET_DIR := $(BUILD_DIR)/bira_target

TESTS += bira_target
bira_target_FILES := dv/unit/bira/bira.f
bira_target_TOP := tb_bira
bira_target_VL_CFLAGS := $(BIRA_VL_CFLAGS)
bira_target_BUILD := large
bira_target_ARGS := +test=target +maps=$(BIRA_TARGET_DIR)/maps.txt \
  +expected=$(BIRA_TARGET_DIR)/expected.txt

bira_target_DEPS := $(BIRA_TARGET_DIR)/expected.txt

$(BIRA_TARGET_DIR)/expected.txt: scripts/bira_maps.py scripts/bira_search.py
	@mkdir -p $(BIRA_TARGET_DIR)
	python3 scripts/bira_maps.py --seed 1 --count 5000 --rows 2 --cols 2 \
	  -o $(BIRA_TARGET_DIR)/maps.txt
	python3 scripts/bira_search.py $(BIRA_TARGET_DIR)/maps.txt -o $@
