# Group end-to-end test: engine, log, merge and the collars of group 0

TESTS += group
group_FILES := dv/unit/group/group.f
group_TOP := tb_group
group_BUILD := small
group_SEEDS := 1 2

# In-field windows, events and the MEMORY fault on the same group
TESTS += group_infield
group_infield_FILES := dv/unit/group/group_infield.f
group_infield_TOP := tb_group_infield
group_infield_BUILD := small
group_infield_SEEDS := 1 2

# Return bus merge alone: latency and contents for several arities and widths
# Every run takes under a second, so the binary compiles at -O0
TESTS += rbus_merge
rbus_merge_FILES := dv/unit/group/rbus_merge.f
rbus_merge_TOP := tb_rbus_merge
rbus_merge_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0
rbus_merge_BUILD := small
rbus_merge_SEEDS := 1 2
