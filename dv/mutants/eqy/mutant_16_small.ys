# Row 16: the link node against its mutated copy, small build

read_slang gold/rtl/pkg/nmb_geom_pkg.sv gold/rtl/cfg/small/nmb_cfg.sv gold/rtl/pkg/nmb_pkg.sv gold/rtl/pkg/nmb_if.sv gold/rtl/link/nmb_link_pkg.sv gold/rtl/link/nmb_link_node.sv gold/dv/unit/link/proof/nmb_link_node_flat.sv --top nmb_link_node_flat
prep -flatten -top nmb_link_node_flat
rename nmb_link_node_flat gold
design -stash gold

read_slang gate/rtl/pkg/nmb_geom_pkg.sv gate/rtl/cfg/small/nmb_cfg.sv gate/rtl/pkg/nmb_pkg.sv gate/rtl/pkg/nmb_if.sv gate/rtl/link/nmb_link_pkg.sv gate/rtl/link/nmb_link_node.sv gate/dv/unit/link/proof/nmb_link_node_flat.sv --top nmb_link_node_flat
prep -flatten -top nmb_link_node_flat
rename nmb_link_node_flat gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
