[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80
multiclock on
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top nmb_host_cdc nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_sync.sv nmb_host_handshake.sv nmb_host_cdc.sv
read_verilog -sv -formal nmb_host_cdc_formal.sv
prep -top nmb_host_cdc_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/lib/nmb_sync.sv
rtl/central/nmb_host_handshake.sv
rtl/central/nmb_host_cdc.sv
dv/formal/nmb_host_cdc_formal.sv
