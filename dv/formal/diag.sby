[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top nmb_diag_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_ram_1r1w.sv nmb_diag.sv nmb_diag_formal.sv
prep -top nmb_diag_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
dv/formal/cfg/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/lib/nmb_ram_1r1w.sv
rtl/group/nmb_diag.sv
dv/formal/nmb_diag_formal.sv
