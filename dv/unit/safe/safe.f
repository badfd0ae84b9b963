dv/sva/nmb_safe_chk.sv
dv/unit/safe/tb_safe_group.sv
