`verilator_config
// Assertions use disable iff (!rst_ni) next to the asynchronous reset, which is the intended use.
lint_off -rule SYNCASYNCNET
// The package holds constants for every build, and each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/okr_pkg.sv"
