# RAM wrappers against reference arrays, flop body and macro body

TESTS += ram
ram_FILES := dv/unit/ram/ram.f
ram_TOP := tb_ram
ram_BUILD := small
ram_SEEDS := 1 2 3

TESTS += ram_macro
ram_macro_FILES := dv/unit/ram/ram_macro.f
ram_macro_TOP := tb_ram
ram_macro_BUILD := small
ram_macro_SEEDS := 1 2 3
