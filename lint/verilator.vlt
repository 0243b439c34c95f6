`verilator_config
// Project-wide Verilator waivers, each with its reason

// The shared package also holds widths and a configuration that a given
// build need not use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bz_pkg.sv"

// bz_num_chans takes the whole configuration record and reads two fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bz_pkg.sv" -match "*'cfg'*"
