`verilator_config
// Lint waivers, each with its reason

// The interfaces share one file so that every unit sees one definition.
lint_off -rule DECLFILENAME -file "*rtl/pkg/nmb_if.sv"

// Package constants serve every unit, and no single build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nmb_geom_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*/nmb_cfg.sv"

// Elaboration-time helpers take integer arguments whose upper bits are never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_geom_pkg.sv"
