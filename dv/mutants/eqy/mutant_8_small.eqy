[options]
insbuf off

[gold]
read_slang --top nmb_rbus_merge_flat gold/rtl/pkg/nmb_geom_pkg.sv gold/rtl/cfg/small/nmb_cfg.sv gold/rtl/pkg/nmb_pkg.sv gold/rtl/pkg/nmb_if.sv gold/rtl/group/nmb_rbus_merge.sv gold/dv/mutants/eqy/nmb_rbus_merge_flat.sv
prep -top nmb_rbus_merge_flat

[gate]
read_slang --top nmb_rbus_merge_flat gate/rtl/pkg/nmb_geom_pkg.sv gate/rtl/cfg/small/nmb_cfg.sv gate/rtl/pkg/nmb_pkg.sv gate/rtl/pkg/nmb_if.sv gate/rtl/group/nmb_rbus_merge.sv gate/dv/mutants/eqy/nmb_rbus_merge_flat.sv
prep -top nmb_rbus_merge_flat

[strategy sat]
use sat
depth 4
