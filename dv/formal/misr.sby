[tasks]
prove
prove_small
prove_large
cover
cover_small

[options]
prove: mode prove
prove: depth 3
prove_small: mode prove
prove_small: depth 3
prove_large: mode prove
prove_large: depth 3
cover: mode cover
cover: depth 20
cover_small: mode cover
cover_small: depth 20
timeout 900

[engines]
prove: smtbmc bitwuzla
prove_small: smtbmc bitwuzla
prove_large: smtbmc bitwuzla
cover: smtbmc yices
cover_small: smtbmc yices

[script]
read_slang --top nmb_misr_formal nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_ram_1r1w.sv nmb_misr.sv nmb_misr_formal.sv
prep -top nmb_misr_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
prove: dv/formal/cfg/nmb_cfg.sv
cover: dv/formal/cfg/nmb_cfg.sv
prove_small: rtl/cfg/small/nmb_cfg.sv
cover_small: rtl/cfg/small/nmb_cfg.sv
prove_large: rtl/cfg/large/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/lib/nmb_ram_1r1w.sv
rtl/group/nmb_misr.sv
dv/formal/nmb_misr_formal.sv
