dv/sva/nmb_link_chk.sv
dv/sva/nmb_link_node_chk.sv
dv/unit/link/nmb_link_tb_pkg.sv
dv/unit/link/nmb_link_group_agent.sv
dv/unit/link/nmb_link_fault.sv
dv/unit/link/nmb_link_slot_mon.sv
dv/unit/link/nmb_link_tb.sv
dv/unit/link/nmb_link_short_tb.sv
