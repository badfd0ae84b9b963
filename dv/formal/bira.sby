[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top nmb_bira_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_bira_pkg.sv nmb_bira_front.sv nmb_bira_core.sv nmb_bira_solve.sv nmb_bira.sv nmb_bira_formal.sv
prep -top nmb_bira_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/group/nmb_bira_pkg.sv
rtl/group/nmb_bira_front.sv
rtl/group/nmb_bira_core.sv
rtl/group/nmb_bira_solve.sv
rtl/group/nmb_bira.sv
dv/formal/nmb_bira_formal.sv
