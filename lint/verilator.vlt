`verilator_config
// Project-wide Verilator waivers, each with its reason

// The shared package also holds widths and a configuration that a given
// build need not use
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bz_pkg.sv"

// The acquisition engine is linted as its own top while it waits for its
// place in bz_gnss_top, so the other units' packages are read but unused there
lint_off -rule UNUSEDPARAM -file "*rtl/dma/bz_dma_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/integ/bz_integ_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/sync/bz_sync_pkg.sv"

// bz_num_chans takes the whole configuration record and reads two fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bz_pkg.sv" -match "*'cfg'*"
