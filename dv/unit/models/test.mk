# Self-test of the memory model and the reference model, in both builds

TESTS += models_small models_large

models_small_FILES := dv/unit/models/models.f
models_small_TOP := tb_models
models_small_BUILD := small
models_small_SEEDS := 1 2

models_large_FILES := dv/unit/models/models.f
models_large_TOP := tb_models
models_large_BUILD := large
models_large_SEEDS := 1
