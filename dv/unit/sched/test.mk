# Scheduler unit tests, small and large build

# The small binary compiles at -O0 and the large one at -O1. The small one
# took 187 s of CPU to build and 5 s to run its seeds at -O1, and 115 s and
# 23 s at -O0, while the large one took 194 s and 19 s at -O1, and 117 s and
# 101 s at -O0.
TESTS += sched
sched_FILES := dv/unit/sched/sched.f
sched_TOP := nmb_sched_tb
sched_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
sched_BUILD := small
sched_SEEDS := 1 2 3

TESTS += sched_large
sched_large_FILES := dv/unit/sched/sched.f
sched_large_TOP := nmb_sched_tb
sched_large_BUILD := large
sched_large_SEEDS := 4 5

# Every run takes under a second, so the binary compiles at -O0
TESTS += safe_central
safe_central_FILES := dv/unit/sched/safe_central.f
safe_central_TOP := nmb_safe_central_tb
safe_central_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
safe_central_BUILD := small
safe_central_SEEDS := 1 2
