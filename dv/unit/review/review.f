dv/models/nmb_fault_pkg.sv
dv/models/nmb_ref_pkg.sv
dv/models/nmb_sram_model.sv
dv/sva/nmb_agen_chk.sv
dv/sva/nmb_march_chk.sv
dv/sva/nmb_collar_chk.sv
dv/sva/nmb_diag_chk.sv
dv/sva/nmb_rbus_merge_chk.sv
dv/sva/nmb_group_chk.sv
dv/sva/nmb_event_chk.sv
dv/sva/nmb_bira_chk.sv
dv/sva/nmb_safe_chk.sv
dv/unit/review/tb_review_group.sv
