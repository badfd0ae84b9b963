# Repair unit tests, small and large build

# Every run takes under a second, so both binaries compile at -O0
REPAIR_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0

TESTS += repair
repair_FILES := dv/unit/repair/repair.f
repair_TOP := tb_repair
repair_VL_CFLAGS := $(REPAIR_VL_CFLAGS)
repair_BUILD := small
repair_SEEDS := 1 2

TESTS += repair_large
repair_large_FILES := dv/unit/repair/repair.f
repair_large_TOP := tb_repair
repair_large_VL_CFLAGS := $(REPAIR_VL_CFLAGS)
repair_large_BUILD := large
repair_large_SEEDS := 3
