dv/sva/nmb_agen_chk.sv
dv/sva/nmb_march_chk.sv
dv/unit/march/tb_march_pkg.sv
dv/unit/march/tb_march_lane.sv
dv/unit/march/tb_march.sv
