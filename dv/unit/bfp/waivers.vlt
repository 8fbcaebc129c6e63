`verilator_config
// The test uses a few of the shared package's constants, not all of them.
lint_off -rule UNUSEDPARAM -file "*ctg_pkg.sv"
