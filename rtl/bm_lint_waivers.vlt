`verilator_config

// The shared package serves every unit, so a build of one unit leaves parts of it unused
lint_off -rule UNUSEDPARAM -file "*/bm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bm_pkg.sv"
