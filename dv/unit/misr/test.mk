# Signature unit tests, small and large build
# RAM_MACROS=1 runs them on the RAM wrapper's macro body through the macro models.
# Every run takes under a second, so both binaries compile at -O0.

misr_file_list := dv/unit/misr/$(if $(RAM_MACROS),misr_macro.f,misr.f)

TESTS += misr
misr_FILES := $(misr_file_list)
misr_TOP := tb_misr
misr_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
misr_BUILD := small
misr_SEEDS := 1 2

TESTS += misr_large
misr_large_FILES := $(misr_file_list)
misr_large_TOP := tb_misr
misr_large_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
misr_large_BUILD := large
misr_large_SEEDS := 3 4
