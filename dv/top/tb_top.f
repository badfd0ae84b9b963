dv/sva/nmb_agen_chk.sv
dv/sva/nmb_march_chk.sv
dv/sva/nmb_collar_chk.sv
dv/sva/nmb_diag_chk.sv
dv/sva/nmb_rbus_merge_chk.sv
dv/sva/nmb_group_chk.sv
dv/sva/nmb_event_chk.sv
dv/sva/nmb_misr_chk.sv
dv/sva/nmb_bira_chk.sv
dv/sva/nmb_safe_chk.sv
dv/sva/nmb_host_chk.sv
dv/sva/nmb_host_bind.sv
dv/sva/nmb_host_fifo_chk.sv
dv/sva/nmb_host_cdc_chk.sv
dv/sva/nmb_sched_chk.sv
dv/sva/nmb_repair_chk.sv
dv/sva/nmb_link_chk.sv
dv/sva/nmb_link_node_chk.sv
dv/sva/nmb_reset_chk.sv
dv/models/nmb_fault_pkg.sv
dv/models/nmb_sram_model.sv
dv/models/nmb_efuse_model.sv
dv/models/nmb_ref_pkg.sv
dv/top/tb_top_model_pkg.sv
dv/top/tb_apb_if.sv
dv/top/tb_jtag_if.sv
dv/top/tb_top_env_pkg.sv
+incdir+dv/top
+incdir+dv/top/tests
dv/top/tb_top.sv
