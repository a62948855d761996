`verilator_config

// The last column of a tiled array is narrower than the macro, so the upper
// bits of the macro read port have no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_ram_tile.v" -match "*'macro_rdata'*"

// Observation outputs (pool free count, calendar node count and the feedback
// window probe) are left open at the top on purpose; the testbenches read them
// hierarchically.
lint_off -rule PINCONNECTEMPTY -file "*rtl/lcc_top.v"

// Source 0 of the output merge uses valid and ready, so its credit bit has no
// load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_top.v" -match "*'source_credit_ok'*"
