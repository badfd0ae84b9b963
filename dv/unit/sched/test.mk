# Scheduler unit tests, small and large build

TESTS += sched
sched_FILES := dv/unit/sched/sched.f
sched_TOP := nmb_sched_tb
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
