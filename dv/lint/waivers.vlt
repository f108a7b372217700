`verilator_config
// Each waiver names the file and rule, with the reason above it.

// The package holds constants for every configuration and for the testbench,
// so any one build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kg_pkg.sv"

// Each per-unit view of the channel configuration takes the whole record and
// keeps only the fields of its unit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/kg_pkg.sv" -match "*function variable*'cfg'*"

// The synchronizer's stages are flopped as data, and its second stage is the
// asynchronous clear of every unit, which is what a reset synchronizer is for.
lint_off -rule SYNCASYNCNET -file "*rtl/common/kg_rst_sync.sv"

// The low half of a notch product takes only the low bits of its operand,
// and the function names the whole operand to keep the call symmetric.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/kg_fe_notch.sv" -match "*function variable*'value'*"
