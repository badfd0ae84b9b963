`verilator_config
// Lint waivers, each with its reason

// Some package constants are read only by the testbench, the checkers and the models.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/nmb_pkg.sv"

// The readers of the command word and of the records take a whole word and return one field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_pkg.sv" -match "*function variable*"

// Elaboration-time helpers take integer arguments whose upper bits are never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_geom_pkg.sv"

// APB protection is ignored, as the specification states.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nmb_top.sv" -match "*pprot*"

// The log's per-memory fail counts are read by its proof only, because a DIAG answer carries its own count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nmb_if.sv" -match "*'fails'*"

// The abort request name clashes only with a C++ library word, and no C++ code names it.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/nmb_if.sv" -match "*abort*"

// The analysis bound is read by its checker and testbenches only.
lint_off -rule UNUSEDPARAM -file "*rtl/group/nmb_bira_pkg.sv" -match "*BIRA_SOLVE_CYCLES*"
