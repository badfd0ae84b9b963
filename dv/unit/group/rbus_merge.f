dv/sva/nmb_rbus_merge_chk.sv
dv/unit/group/tb_rbus_merge_case.sv
dv/unit/group/tb_rbus_merge.sv
