`verilator_config
// Each waiver names the file or rule and gives its reason.

// The package holds constants for every unit; one build or unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mrs_pkg.sv"

// The link's clock and reset feed only the handshake checker that the
// simulation build binds into it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mrs_hs_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mrs_hs_if.sv" -match "*'rst_n'*"

