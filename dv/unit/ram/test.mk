# RAM wrappers, flop and macro bodies against reference arrays

TESTS += ram
ram_FILES := dv/unit/ram/ram.f
ram_TOP := tb_ram
ram_BUILD := small
ram_SEEDS := 1 2 3
