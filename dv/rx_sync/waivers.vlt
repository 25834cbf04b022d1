`verilator_config

// The receiver packages carry the constants of every receiver unit
lint_off -rule UNUSEDPARAM -file "*/al_rx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_corr_bank_pkg.sv"

// The bench top leaves acquisition's decision reports and the burst port of the bank unused
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_sync_tb.sv"
