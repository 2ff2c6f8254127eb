`verilator_config

// The shared package serves every unit, so a build of one unit leaves parts of it unused
lint_off -rule UNUSEDPARAM -file "*/bm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bm_pkg.sv"

// The synchronizer's last flop is reset asynchronously and released by the clock, and its output
// is the asynchronous reset of every other flop, which is the purpose of the cell
lint_off -rule SYNCASYNCNET -file "*/bm_reset_sync.sv"
