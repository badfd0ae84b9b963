# Link node against a mutated copy, one build. The make target fills in
# @BUILD@ and the folder of the copy, @MUTANT@.

read_slang rtl/pkg/nmb_geom_pkg.sv rtl/cfg/@BUILD@/nmb_cfg.sv rtl/pkg/nmb_pkg.sv rtl/pkg/nmb_if.sv rtl/link/nmb_link_pkg.sv rtl/link/nmb_link_node.sv dv/unit/link/proof/nmb_link_node_flat.sv --top nmb_link_node_flat
prep -flatten -top nmb_link_node_flat
rename nmb_link_node_flat gold
design -stash gold

read_slang rtl/pkg/nmb_geom_pkg.sv rtl/cfg/@BUILD@/nmb_cfg.sv rtl/pkg/nmb_pkg.sv rtl/pkg/nmb_if.sv rtl/link/nmb_link_pkg.sv @MUTANT@/nmb_link_node.sv dv/unit/link/proof/nmb_link_node_flat.sv --top nmb_link_node_flat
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
