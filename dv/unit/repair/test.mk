# Repair unit tests, small and large build

TESTS += repair
repair_FILES := dv/unit/repair/repair.f
repair_TOP := tb_repair
repair_BUILD := small
repair_SEEDS := 1 2

TESTS += repair_large
repair_large_FILES := dv/unit/repair/repair.f
repair_large_TOP := tb_repair
repair_large_BUILD := large
repair_large_SEEDS := 3
