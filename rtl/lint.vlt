`verilator_config
// Assertions use the asynchronous reset in disable iff, which Verilator reads as a synchronous use
lint_off -rule SYNCASYNCNET
// Register map constants are used by some units only
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
