[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top nmb_sched_budget_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_sched_pkg.sv nmb_sched_pick.sv nmb_sched_dispatch.sv nmb_sched_budget_formal.sv
prep -top nmb_sched_budget_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/central/nmb_sched_pkg.sv
rtl/central/nmb_sched_pick.sv
rtl/central/nmb_sched_dispatch.sv
dv/formal/nmb_sched_budget_formal.sv
