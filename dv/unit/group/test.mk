# Group end-to-end test: engine, log, merge and the collars of group 0

TESTS += group
group_FILES := dv/unit/group/group.f
group_TOP := tb_group
group_BUILD := small
group_SEEDS := 1 2
