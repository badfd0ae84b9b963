# Fail log unit tests, small and large build
# RAM_MACROS=1 runs them on the RAM wrappers' macro body through the macro models

diag_file_list := dv/unit/diag/$(if $(RAM_MACROS),diag_macro.f,diag.f)

TESTS += diag
diag_FILES := $(diag_file_list)
diag_TOP := tb_diag
diag_BUILD := small
diag_SEEDS := 1 2 3

TESTS += diag_large
diag_large_FILES := $(diag_file_list)
diag_large_TOP := tb_diag
diag_large_BUILD := large
diag_large_SEEDS := 4
