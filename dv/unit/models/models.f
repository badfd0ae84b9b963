dv/models/nmb_fault_pkg.sv
dv/models/nmb_ref_pkg.sv
dv/models/nmb_sram_model.sv
dv/unit/models/tb_models.sv
