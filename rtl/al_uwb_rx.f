rtl/al_pkg.sv
rtl/al_ram_sp.sv
rtl/al_ahb_slave.sv
rtl/al_irq_bank.sv
rtl/rx/al_rx_pkg.sv
rtl/rx/al_rx_corr_bank_pkg.sv
rtl/rx/al_rx_rs_pkg.sv
rtl/rx/al_rx_demod_pkg.sv
rtl/rx/al_rx_regfile.sv
rtl/rx/al_rx_records.sv
rtl/rx/al_rx_buf.sv
rtl/rx/al_rx_host.sv
rtl/rx/al_rx_ctrl.sv
rtl/rx/al_rx_front.sv
rtl/rx/al_rx_search_stage.sv
rtl/rx/al_rx_search_wht.sv
rtl/rx/al_rx_search.sv
rtl/rx/al_rx_acq.sv
rtl/rx/al_rx_corr_bank_samples.sv
rtl/rx/al_rx_corr_bank_taps.sv
rtl/rx/al_rx_corr_bank_preamble.sv
rtl/rx/al_rx_corr_bank_burst.sv
rtl/rx/al_rx_corr_bank.sv
rtl/rx/al_rx_mul_split.sv
rtl/rx/al_rx_chest_cordic.sv
rtl/rx/al_rx_chest_divider.sv
rtl/rx/al_rx_chest_cfo.sv
rtl/rx/al_rx_chest_cir.sv
rtl/rx/al_rx_chest_taps.sv
rtl/rx/al_rx_chest_grid.sv
rtl/rx/al_rx_chest_store.sv
rtl/rx/al_rx_chest.sv
rtl/rx/al_rx_sfd_loops.sv
rtl/rx/al_rx_sfd_lost.sv
rtl/rx/al_rx_sfd_rake.sv
rtl/rx/al_rx_sfd_rule.sv
rtl/rx/al_rx_sfd_time.sv
rtl/rx/al_rx_sfd_window_sum.sv
rtl/rx/al_rx_sfd_window.sv
rtl/rx/al_rx_sfd.sv
rtl/rx/al_rx_demod_bursts.sv
rtl/rx/al_rx_demod_rake.sv
rtl/rx/al_rx_demod_mac.sv
rtl/rx/al_rx_demod_post.sv
rtl/rx/al_rx_demod.sv
rtl/rx/al_rx_viterbi_trellis.sv
rtl/rx/al_rx_viterbi.sv
rtl/rx/al_rx_rs_bm.sv
rtl/rx/al_rx_rs_chien.sv
rtl/rx/al_rx_rs_dec.sv
rtl/rx/al_rx_deframe.sv
rtl/rx/al_rx_decode.sv
rtl/rx/al_uwb_rx.sv
