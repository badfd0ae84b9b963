# Review tests of the group datapath: groups, collars and memories of the small build

TESTS += review_group
review_group_FILES := dv/unit/review/review.f
review_group_TOP := tb_review_group
review_group_BUILD := small
review_group_SEEDS := 1
review_group_ARGS := +scenario=geometry,pause,enter,jobs,log,stop,reset

TESTS += review_reset_ports
review_reset_ports_FILES := dv/unit/review/review.f
review_reset_ports_TOP := tb_review_group
review_reset_ports_BUILD := small
review_reset_ports_SEEDS := 1
review_reset_ports_ARGS := +scenario=reset_ports

TESTS += review_por_startup
review_por_startup_FILES := dv/unit/review/review.f
review_por_startup_TOP := tb_review_group
review_por_startup_BUILD := small
review_por_startup_SEEDS := 1
review_por_startup_ARGS := +scenario=por_startup

TESTS += review_por_midjob
review_por_midjob_FILES := dv/unit/review/review.f
review_por_midjob_TOP := tb_review_group
review_por_midjob_BUILD := small
review_por_midjob_SEEDS := 1
review_por_midjob_ARGS := +scenario=por_midjob

TESTS += review_analysis
review_analysis_FILES := dv/unit/review/review.f
review_analysis_TOP := tb_review_group
review_analysis_BUILD := small
review_analysis_SEEDS := 1
review_analysis_ARGS := +scenario=analysis
