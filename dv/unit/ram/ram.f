dv/unit/ram/tb_ram_lane.sv
dv/unit/ram/tb_ram.sv
