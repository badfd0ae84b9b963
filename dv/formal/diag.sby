[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 14
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc yices

[script]
read_slang --top nmb_diag_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_ram_1r1w.sv nmb_diag.sv nmb_diag_formal.sv
prep -top nmb_diag_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/lib/nmb_ram_1r1w.sv
rtl/group/nmb_diag.sv
dv/formal/nmb_diag_formal.sv
