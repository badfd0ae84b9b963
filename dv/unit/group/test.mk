# Group end-to-end test: engine, log, merge and the collars of group 0

TESTS += group
group_FILES := dv/unit/group/group.f
group_TOP := tb_group
group_BUILD := small
group_SEEDS := 1 2

# Return bus merge alone: latency and contents for several arities and widths
TESTS += rbus_merge
rbus_merge_FILES := dv/unit/group/rbus_merge.f
rbus_merge_TOP := tb_rbus_merge
rbus_merge_BUILD := small
rbus_merge_SEEDS := 1 2
