dv/sva/nmb_collar_chk.sv
dv/unit/collar/tb_collar.sv
