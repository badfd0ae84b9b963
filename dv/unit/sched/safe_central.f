dv/sva/nmb_safe_chk.sv
dv/unit/sched/nmb_safe_central_tb.sv
