# Group safety unit test: watchdog, lockstep faults and fault lines
# Every run takes under a second, so the binary compiles at -O0

TESTS += safe_group
safe_group_FILES := dv/unit/safe/safe.f
safe_group_TOP := tb_safe_group
safe_group_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
safe_group_BUILD := small
safe_group_SEEDS := 1 2
