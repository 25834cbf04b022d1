# Channel estimate lock gating of the grid

[gold]
read_slang -D SYNTHESIS --top al_rx_chest_contract @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/rx/al_rx_pkg.sv @GOLD@/rtl/rx/al_rx_corr_bank_pkg.sv @HERE@/../../../../syn/macros.v @GOLD@/rtl/al_ram_sp.sv @GOLD@/rtl/rx/al_rx_mul_split.sv @GOLD@/rtl/rx/al_rx_chest_cfo.sv @GOLD@/rtl/rx/al_rx_chest_cir.sv @GOLD@/rtl/rx/al_rx_chest_cordic.sv @GOLD@/rtl/rx/al_rx_chest_divider.sv @GOLD@/rtl/rx/al_rx_chest_grid.sv @GOLD@/rtl/rx/al_rx_chest_store.sv @GOLD@/rtl/rx/al_rx_chest_taps.sv @GOLD@/rtl/rx/al_rx_chest.sv @HERE@/al_rx_chest_contract.sv
prep -top al_rx_chest_contract
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top al_rx_chest_contract @GATE@/rtl/al_pkg.sv @GATE@/rtl/rx/al_rx_pkg.sv @GATE@/rtl/rx/al_rx_corr_bank_pkg.sv @HERE@/../../../../syn/macros.v @GATE@/rtl/al_ram_sp.sv @GATE@/rtl/rx/al_rx_mul_split.sv @GATE@/rtl/rx/al_rx_chest_cfo.sv @GATE@/rtl/rx/al_rx_chest_cir.sv @GATE@/rtl/rx/al_rx_chest_cordic.sv @GATE@/rtl/rx/al_rx_chest_divider.sv @GATE@/rtl/rx/al_rx_chest_grid.sv @GATE@/rtl/rx/al_rx_chest_store.sv @GATE@/rtl/rx/al_rx_chest_taps.sv @GATE@/rtl/rx/al_rx_chest.sv @HERE@/al_rx_chest_contract.sv
prep -top al_rx_chest_contract
flatten
memory_map
opt_clean

# Lock rule, latched lock fields and the unit's state proved as one sequential partition
[match *]
gold-nomatch contract_*
gold-nomatch u_chest.u_grid.i_lock
gold-nomatch u_chest.u_grid.i_place
gold-nomatch u_chest.u_grid.code_r
gold-nomatch u_chest.u_grid.lock_*
gold-nomatch u_chest.u_grid.o_pre_code
gold-nomatch u_chest.o_pre_code
gold-nomatch u_chest.i_lock
gold-nomatch u_chest.u_grid.i_switch
gold-nomatch u_chest.u_grid.i_tracking
gold-nomatch u_chest.u_cfo.i_clear
gold-nomatch u_chest.u_cir.i_measure_clear
gold-nomatch u_chest.state_*

# Bounded induction first for the many partitions with no unpaired state, then PDR for the rest
[strategy induct]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
