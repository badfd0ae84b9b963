`verilator_config
// Lint waivers, each with its reason

// The interfaces share one file so that every unit sees one definition.
lint_off -rule DECLFILENAME -file "*rtl/pkg/nmb_if.sv"

// Package constants serve every unit, and no single build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nmb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nmb_geom_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*/nmb_cfg.sv"

// The readers of the command word and of the records take a whole word and return one field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_pkg.sv" -match "*function variable*"

// Elaboration-time helpers take integer arguments whose upper bits are never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_geom_pkg.sv"

// The safety monitor is not built yet, so the scheduler's settings for it have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nmb_top.sv" -match "*fault_clear*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nmb_top.sv" -match "*watchdog_limit*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nmb_top.sv" -match "*protocol_error*"

// The scheduler takes the repair error for its status word from the top port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_if.sv" -match "*'error'*"

// APB protection is ignored, as the specification states.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nmb_top.sv" -match "*pprot*"

// The log's per-memory fail counts are read by the analysis unit, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_if.sv" -match "*'fails'*"

// The abort request name clashes only with a C++ library word, and no C++ code names it.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/nmb_if.sv" -match "*abort*"

// The analysis bound is read by its checker and testbenches only.
lint_off -rule UNUSEDPARAM -file "*rtl/group/nmb_bira_pkg.sv" -match "*BIRA_SOLVE_CYCLES*"
