`verilator_config

// The packages carry the constants of every unit
lint_off -rule UNUSEDPARAM -file "*/al_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_corr_bank_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_rs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_demod_pkg.sv"

// The bank's accumulators take a beat's samples and weights; its symbol and start go to the group's meta data
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_corr_bank_taps.sv" -match "*'i_pre'*"
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_corr_bank_taps.sv" -match "*'burst'*"
