dv/sva/nmb_sched_chk.sv
+incdir+dv/unit/sched
dv/unit/sched/nmb_sched_tb_pkg.sv
dv/unit/sched/nmb_sched_tb.sv
