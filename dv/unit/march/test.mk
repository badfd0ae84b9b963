# March engine and address generator, small and large build

TESTS += march
march_FILES := dv/unit/march/march.f
march_TOP := tb_march
march_BUILD := small
march_SEEDS := 1 2 3

TESTS += march_large
march_large_FILES := dv/unit/march/march.f
march_large_TOP := tb_march
march_large_BUILD := large
march_large_SEEDS := 4 5

TESTS += march_pause
march_pause_FILES := dv/unit/march/march.f
march_pause_TOP := tb_march
march_pause_BUILD := small
march_pause_SEEDS := 6
march_pause_ARGS := +long_pause
