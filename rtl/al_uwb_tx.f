rtl/al_pkg.sv
rtl/al_ram_sp.sv
rtl/al_ahb_slave.sv
rtl/al_irq_bank.sv
rtl/al_regfile.sv
rtl/al_desc_queue.sv
rtl/al_txbuf.sv
rtl/al_status_fifo.sv
rtl/al_host_port.sv
rtl/al_poll_latch.sv
rtl/al_timebase.sv
rtl/al_slot_seq.sv
rtl/al_slot_timer.sv
rtl/al_scheduler.sv
rtl/al_afe_seq.sv
rtl/al_frame_ctrl.sv
rtl/al_preamble_gen.sv
rtl/al_frame_builder.sv
rtl/al_rs_enc.sv
rtl/al_conv_enc.sv
rtl/al_bpm_mapper.sv
rtl/al_aes128.sv
rtl/al_sts_gen.sv
rtl/al_test_modes.sv
rtl/al_gearbox.sv
rtl/al_coef_rom.sv
rtl/al_pulse_shaper.sv
rtl/al_uwb_tx.sv
