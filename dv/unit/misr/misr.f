dv/sva/nmb_misr_chk.sv
dv/unit/misr/tb_misr.sv
