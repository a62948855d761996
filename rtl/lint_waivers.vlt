`verilator_config

// The last column of a tiled array is narrower than the macro, so the upper
// bits of the macro read port have no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_ram_tile.v" -match "*'macro_rdata'*"
