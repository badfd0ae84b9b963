[tasks]
accept
order
cover_accept
cover_order

[options]
accept: mode prove
accept: depth 20
order: mode prove
order: depth 20
cover_accept: mode cover
cover_accept: depth 40
cover_order: mode cover
cover_order: depth 36
timeout 900

[engines]
accept: smtbmc yices
order: smtbmc yices
cover_accept: smtbmc yices
cover_order: smtbmc yices

[script]
accept: read_slang --top nmb_link_node_formal -G CENTRE=0 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_link_pkg.sv nmb_link_node.sv nmb_link_frame_formal.sv nmb_link_node_formal.sv
cover_accept: read_slang --top nmb_link_node_formal -G CENTRE=0 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_link_pkg.sv nmb_link_node.sv nmb_link_frame_formal.sv nmb_link_node_formal.sv
order: read_slang --top nmb_link_node_formal -G CENTRE=1 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_link_pkg.sv nmb_link_node.sv nmb_link_frame_formal.sv nmb_link_node_formal.sv
cover_order: read_slang --top nmb_link_node_formal -G CENTRE=1 -G REUSE=0 nmb_geom_pkg.sv nmb_cfg.sv nmb_pkg.sv nmb_if.sv nmb_link_pkg.sv nmb_link_node.sv nmb_link_frame_formal.sv nmb_link_node_formal.sv
prep -top nmb_link_node_formal

[files]
rtl/pkg/nmb_geom_pkg.sv
rtl/cfg/small/nmb_cfg.sv
rtl/pkg/nmb_pkg.sv
rtl/pkg/nmb_if.sv
rtl/link/nmb_link_pkg.sv
rtl/link/nmb_link_node.sv
dv/formal/nmb_link_frame_formal.sv
dv/formal/nmb_link_node_formal.sv
