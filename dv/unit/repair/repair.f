dv/sva/nmb_repair_chk.sv
dv/unit/repair/tb_repair_efuse.sv
dv/unit/repair/tb_repair.sv
