`verilator_config

// The package carries every constant of the specification, and some serve only the testbench
lint_off -rule UNUSEDPARAM -file "*/al_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_pkg.sv"
