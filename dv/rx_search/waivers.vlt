`verilator_config

// The receiver package carries the constants of every receiver unit
lint_off -rule UNUSEDPARAM -file "*/al_rx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_pkg.sv"
