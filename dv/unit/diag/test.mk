# Fail log unit tests, small and large build

TESTS += diag
diag_FILES := dv/unit/diag/diag.f
diag_TOP := tb_diag
diag_BUILD := small
diag_SEEDS := 1 2 3

TESTS += diag_large
diag_large_FILES := dv/unit/diag/diag.f
diag_large_TOP := tb_diag
diag_large_BUILD := large
diag_large_SEEDS := 4
