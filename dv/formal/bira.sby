[tasks]
prove
fails
cover

[options]
prove: mode prove
fails: mode bmc
fails: depth 20
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: abc pdr
fails: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --top nmb_bira_formal -G WATCH_FAIL=0 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_bira_pkg.sv nmb_bira_front.sv nmb_bira_core.sv nmb_bira_solve.sv nmb_bira.sv nmb_bira_formal.sv
fails: read_slang --top nmb_bira_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_bira_pkg.sv nmb_bira_front.sv nmb_bira_core.sv nmb_bira_solve.sv nmb_bira.sv nmb_bira_formal.sv
cover: read_slang --top nmb_bira_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_bira_pkg.sv nmb_bira_front.sv nmb_bira_core.sv nmb_bira_solve.sv nmb_bira.sv nmb_bira_formal.sv
prep -top nmb_bira_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
dv/formal/cfg/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/group/nmb_bira_pkg.sv
rtl/group/nmb_bira_front.sv
rtl/group/nmb_bira_core.sv
rtl/group/nmb_bira_solve.sv
rtl/group/nmb_bira.sv
dv/formal/nmb_bira_formal.sv
