# Channel estimate limit of the stored CIR symbols

[gold]
read_slang -D SYNTHESIS --top al_rx_chest @GOLD@/rtl/al_pkg.sv @GOLD@/rtl/rx/al_rx_pkg.sv @GOLD@/rtl/rx/al_rx_corr_bank_pkg.sv @HERE@/../../../../syn/macros.v @GOLD@/rtl/al_ram_sp.sv @GOLD@/rtl/rx/al_rx_mul_split.sv @GOLD@/rtl/rx/al_rx_chest_cfo.sv @GOLD@/rtl/rx/al_rx_chest_cir.sv @GOLD@/rtl/rx/al_rx_chest_cordic.sv @GOLD@/rtl/rx/al_rx_chest_divider.sv @GOLD@/rtl/rx/al_rx_chest_grid.sv @GOLD@/rtl/rx/al_rx_chest_store.sv @GOLD@/rtl/rx/al_rx_chest_taps.sv @GOLD@/rtl/rx/al_rx_chest.sv
prep -top al_rx_chest
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top al_rx_chest @GATE@/rtl/al_pkg.sv @GATE@/rtl/rx/al_rx_pkg.sv @GATE@/rtl/rx/al_rx_corr_bank_pkg.sv @HERE@/../../../../syn/macros.v @GATE@/rtl/al_ram_sp.sv @GATE@/rtl/rx/al_rx_mul_split.sv @GATE@/rtl/rx/al_rx_chest_cfo.sv @GATE@/rtl/rx/al_rx_chest_cir.sv @GATE@/rtl/rx/al_rx_chest_cordic.sv @GATE@/rtl/rx/al_rx_chest_divider.sv @GATE@/rtl/rx/al_rx_chest_grid.sv @GATE@/rtl/rx/al_rx_chest_store.sv @GATE@/rtl/rx/al_rx_chest_taps.sv @GATE@/rtl/rx/al_rx_chest.sv
prep -top al_rx_chest
flatten
memory_map
opt_clean

# Every register pairs one to one, so induction settles each partition
[strategy induct]
use sat
depth 2
timeout 60
