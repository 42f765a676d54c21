`verilator_config
// Each waiver names the file or rule and gives its reason.

// The package holds constants for every unit; one build or unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mrs_pkg.sv"

// The link's clock and reset feed only the handshake checker that the
// simulation build binds into it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mrs_hs_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mrs_hs_if.sv" -match "*'rst_n'*"


// The word count of table 7 sizes no hardware in the unit, which reads the
// table through the shared direction table, and the register file keeps its
// own copy of the table lengths.
lint_off -rule UNUSEDPARAM -file "*rtl/dmle/mrs_dmle_pkg.sv" -match "*'EL_DIR_WORDS'*"
