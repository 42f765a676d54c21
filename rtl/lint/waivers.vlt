`verilator_config
// Each waiver names the file or rule and gives its reason.

// The package holds constants for every unit; one build or unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mrs_pkg.sv"
