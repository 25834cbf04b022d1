`verilator_config

// The receiver package carries the constants of every receiver unit
lint_off -rule UNUSEDPARAM -file "*/al_rx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_corr_bank_pkg.sv"

// The accumulators take a beat's samples and weights; its symbol and start go to the group's meta data in the top
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_corr_bank_taps.sv" -match "*'i_pre'*"
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_corr_bank_taps.sv" -match "*'burst'*"
