# Collar unit tests, small and large build

TESTS += collar
collar_FILES := dv/unit/collar/collar.f
collar_TOP := tb_collar
collar_BUILD := small
collar_SEEDS := 1 2 3

TESTS += collar_large
collar_large_FILES := dv/unit/collar/collar.f
collar_large_TOP := tb_collar
collar_large_BUILD := large
collar_large_SEEDS := 4 5
