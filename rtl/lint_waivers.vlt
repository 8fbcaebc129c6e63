`verilator_config
// Package constants are shared by every unit, so most are unused in any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// The reset synchronizer output drives asynchronous resets by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ctg_rst_sync.sv"
// Unit outputs that a build does not use are left open by name at the top.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/*.sv"
