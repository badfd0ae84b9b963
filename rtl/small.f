rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/lib/nmb_sync.sv
rtl/lib/nmb_reset_stage.sv
rtl/lib/nmb_ram_1r1w.sv
rtl/lib/nmb_ram_1rw.sv
rtl/collar/nmb_dgen.sv
rtl/collar/nmb_collar.sv
rtl/group/nmb_agen.sv
rtl/group/nmb_march_rom.sv
rtl/group/nmb_march_ucode.sv
rtl/group/nmb_march_elem.sv
rtl/group/nmb_march_window.sv
rtl/group/nmb_march.sv
rtl/group/nmb_diag.sv
rtl/group/nmb_bira_pkg.sv
rtl/group/nmb_bira_front.sv
rtl/group/nmb_bira_core.sv
rtl/group/nmb_bira_solve.sv
rtl/group/nmb_bira.sv
rtl/group/nmb_rbus_merge.sv
rtl/group/nmb_event.sv
rtl/safe/nmb_safe_compare.sv
rtl/safe/nmb_safe_group.sv
rtl/safe/nmb_safe_central.sv
rtl/safe/nmb_safe_sched.sv
rtl/group/nmb_misr.sv
rtl/group/nmb_group.sv
rtl/link/nmb_link_pkg.sv
rtl/link/nmb_link_central.sv
rtl/link/nmb_link_node.sv
rtl/central/nmb_host_fifo.sv
rtl/central/nmb_host_handshake.sv
rtl/central/nmb_host_cdc.sv
rtl/central/nmb_host_apb.sv
rtl/central/nmb_host_tap.sv
rtl/central/nmb_host.sv
rtl/central/nmb_sched_pkg.sv
rtl/central/nmb_sched_decode.sv
rtl/central/nmb_sched_regs.sv
rtl/central/nmb_sched_result.sv
rtl/central/nmb_sched_records.sv
rtl/central/nmb_sched_pick.sv
rtl/central/nmb_sched_dispatch.sv
rtl/central/nmb_sched_ring.sv
rtl/central/nmb_sched_infield.sv
rtl/central/nmb_sched_sig.sv
rtl/central/nmb_sched_event.sv
rtl/central/nmb_sched_image.sv
rtl/central/nmb_sched_repair.sv
rtl/central/nmb_sched_ctrl.sv
rtl/central/nmb_sched.sv
rtl/central/nmb_repair_crc.sv
rtl/central/nmb_repair_fuse.sv
rtl/central/nmb_repair_image.sv
rtl/central/nmb_repair_chain.sv
rtl/central/nmb_repair_program.sv
rtl/central/nmb_repair_load.sv
rtl/central/nmb_repair_stage.sv
rtl/central/nmb_repair.sv
rtl/top/nmb_top.sv
