dv/sva/nmb_bira_chk.sv
dv/unit/bira/nmb_bira_model_pkg.sv
dv/unit/bira/tb_bira.sv
