dv/unit/host/tb_host_if.sv
dv/unit/host/tb_host_pkg.sv
dv/sva/nmb_host_chk.sv
dv/sva/nmb_host_bind.sv
dv/sva/nmb_host_fifo_chk.sv
dv/sva/nmb_host_cdc_chk.sv
dv/unit/host/tb_host.sv
