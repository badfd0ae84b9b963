# Collar unit tests, small and large build

# Every run takes under a second, so both binaries compile at -O0. The small
# binary took 145 s of CPU to build and 0.5 s to run its seeds at -O1, and
# 102 s and 3 s at -O0.
COLLAR_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0

TESTS += collar
collar_FILES := dv/unit/collar/collar.f
collar_TOP := tb_collar
collar_VL_CFLAGS := $(COLLAR_VL_CFLAGS)
collar_BUILD := small
collar_SEEDS := 1 2 3

TESTS += collar_large
collar_large_FILES := dv/unit/collar/collar.f
collar_large_TOP := tb_collar
collar_large_VL_CFLAGS := $(COLLAR_VL_CFLAGS)
collar_large_BUILD := large
collar_large_SEEDS := 4 5
