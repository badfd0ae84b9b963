[tasks]
prove
prove_latency3
cover

[options]
prove: mode prove
prove_latency3: mode prove
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: abc pdr
prove_latency3: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top nmb_collar_formal -G MEM=9 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_dgen.sv nmb_collar.sv nmb_collar_formal.sv
prove_latency3: read_slang --top nmb_collar_formal -G MEM=14 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_dgen.sv nmb_collar.sv nmb_collar_formal.sv
cover: read_slang --top nmb_collar_formal -G MEM=9 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_dgen.sv nmb_collar.sv nmb_collar_formal.sv
prep -top nmb_collar_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/collar/nmb_dgen.sv
rtl/collar/nmb_collar.sv
dv/formal/nmb_collar_formal.sv
