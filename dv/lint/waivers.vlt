`verilator_config
// Each waiver names the file and rule, with the reason above it.

// The package holds constants for every configuration and for the testbench,
// so any one build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kg_pkg.sv"

// Each per-unit view of the channel configuration takes the whole record and
// keeps only the fields of its unit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/kg_pkg.sv" -match "*function variable*'cfg'*"

// Assertions sample rst_n in their disable condition. That use is in
// simulation only, while all logic resets asynchronously.
lint_off -rule SYNCASYNCNET

// The low half of a notch product takes only the low bits of its operand,
// and the function names the whole operand to keep the call symmetric.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fe/kg_fe_notch.sv" -match "*function variable*'value'*"
