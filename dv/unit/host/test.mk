# Host unit tests, small and large build

TESTS += host
host_FILES := dv/unit/host/files.f
host_TOP := tb_host
host_BUILD := small
host_SEEDS := 1 2

TESTS += host_large
host_large_FILES := dv/unit/host/files.f
host_large_TOP := tb_host
host_large_BUILD := large
host_large_SEEDS := 3
