dv/sva/nmb_diag_chk.sv
dv/unit/diag/nmb_log_model_pkg.sv
dv/unit/diag/tb_diag.sv
