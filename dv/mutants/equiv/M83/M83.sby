[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top al_rx_chest al_pkg.sv al_rx_pkg.sv al_rx_corr_bank_pkg.sv macros.v al_ram_sp.sv al_rx_mul_split.sv al_rx_chest_cfo.sv al_rx_chest_cir.sv al_rx_chest_cordic.sv al_rx_chest_divider.sv al_rx_chest_grid.sv al_rx_chest_store.sv al_rx_chest_taps.sv al_rx_chest.sv al_rx_chest_mask_check.sv
prep -top al_rx_chest
memory_map
opt_clean

[files]
../../../../rtl/al_pkg.sv
../../../../rtl/rx/al_rx_pkg.sv
../../../../rtl/rx/al_rx_corr_bank_pkg.sv
../../../../syn/macros.v
../../../../rtl/al_ram_sp.sv
../../../../rtl/rx/al_rx_mul_split.sv
../../../../rtl/rx/al_rx_chest_cfo.sv
../../../../rtl/rx/al_rx_chest_cir.sv
../../../../rtl/rx/al_rx_chest_cordic.sv
../../../../rtl/rx/al_rx_chest_divider.sv
../../../../rtl/rx/al_rx_chest_grid.sv
../../../../rtl/rx/al_rx_chest_store.sv
../../../../rtl/rx/al_rx_chest_taps.sv
../../../../rtl/rx/al_rx_chest.sv
al_rx_chest_mask_check.sv
