`verilator_config
// Lint waivers, each with its reason

// The interfaces share one file so that every unit sees one definition.
lint_off -rule DECLFILENAME -file "*/rtl/pkg/nmb_if.sv"
