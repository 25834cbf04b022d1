# Channel estimate measure valid reset

[gold]
read_slang -D SYNTHESIS --top al_rx_chest @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/rx/al_rx_pkg.sv @GOLD@/rtl/rx/al_rx_corr_bank_pkg.sv @GOLD@/rtl/al_ram_sp.sv @GOLD@/rtl/rx/al_rx_chest_cfo.sv @GOLD@/rtl/rx/al_rx_chest_cir.sv @GOLD@/rtl/rx/al_rx_chest_cordic.sv @GOLD@/rtl/rx/al_rx_chest_divider.sv @GOLD@/rtl/rx/al_rx_chest_grid.sv @GOLD@/rtl/rx/al_rx_chest_taps.sv @GOLD@/rtl/rx/al_rx_chest.sv
prep -top al_rx_chest
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top al_rx_chest @GATE@/rtl/al_pkg.sv @GATE@/rtl/rx/al_rx_pkg.sv @GATE@/rtl/rx/al_rx_corr_bank_pkg.sv @GATE@/rtl/al_ram_sp.sv @GATE@/rtl/rx/al_rx_chest_cfo.sv @GATE@/rtl/rx/al_rx_chest_cir.sv @GATE@/rtl/rx/al_rx_chest_cordic.sv @GATE@/rtl/rx/al_rx_chest_divider.sv @GATE@/rtl/rx/al_rx_chest_grid.sv @GATE@/rtl/rx/al_rx_chest_taps.sv @GATE@/rtl/rx/al_rx_chest.sv
prep -top al_rx_chest
flatten
memory_map
opt_clean

# Measure valid, measure sum, idle flag and the unit's state proved as one sequential partition
[match *]
gold-nomatch u_cir.ew_valid_*
gold-nomatch u_cir.w_*
gold-nomatch u_cir.o_w_*
gold-nomatch u_cir.o_idle
gold-nomatch u_cir.i_measure_clear
gold-nomatch w_re
gold-nomatch w_im
gold-nomatch cir_idle
gold-nomatch u_grid.i_place
gold-nomatch u_grid.i_switch
gold-nomatch u_grid.i_tracking
gold-nomatch u_cfo.i_clear
gold-nomatch state_*

# Bounded induction first for the many partitions with no unpaired state, then PDR for the rest
[strategy induct]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
