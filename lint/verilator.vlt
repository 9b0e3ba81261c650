`verilator_config
// Waivers for `verilator --lint-only -Wall`, each with its reason.

// The shared package holds the constants of every unit of both tops; each top
// uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*/herd_tam_pkg.sv"
