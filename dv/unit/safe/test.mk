# Group safety unit test: watchdog, lockstep faults and fault lines

TESTS += safe_group
safe_group_FILES := dv/unit/safe/safe.f
safe_group_TOP := tb_safe_group
safe_group_BUILD := small
safe_group_SEEDS := 1 2
