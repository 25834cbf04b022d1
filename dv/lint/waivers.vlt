`verilator_config

// The package carries every constant of the specification, and some serve only the testbench
lint_off -rule UNUSEDPARAM -file "*/al_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/al_rx_pkg.sv"

// The demodulator's package also carries the constants of its benches
lint_off -rule UNUSEDPARAM -file "*/al_rx_demod_pkg.sv"

// The correlator bank's beats carry their symbol number and start index to the result stream, not to the taps
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_corr_bank_taps.sv" -match "*'i_pre'*"
lint_off -rule UNUSEDSIGNAL -file "*/al_rx_corr_bank_taps.sv" -match "*'burst'*"
