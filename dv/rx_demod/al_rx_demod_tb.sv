// Demodulator datapath bench top

module al_rx_demod_tb
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window configuration
    input logic [SCR_W-1:0] i_scr_seed,
    input logic             i_sym_short,
    input logic             i_burst_fast,

    // ADC words with their window index
    input logic                       i_word_valid,
    input logic [ SAMPLE_INDEX_W-1:0] i_word_index,
    input logic [ADC_LANES*ADC_W-1:0] i_word_re,
    input logic [ADC_LANES*ADC_W-1:0] i_word_im,

    // Values the channel estimate and SFD units would give
    input logic                       i_cir_valid,
    input logic [      CIR_TAP_W-1:0] i_cir_tap,
    input logic [          CIR_W-1:0] i_cir_re,
    input logic [          CIR_W-1:0] i_cir_im,
    input logic                       i_cand_valid,
    input logic [ SAMPLE_INDEX_W-1:0] i_cand_start,
    input logic                       i_sfd_valid,
    input logic [ SAMPLE_INDEX_W-1:0] i_sfd_start,
    input logic [     PHASE_IN_W-1:0] i_sfd_phase,
    input logic [CARRIER_PHASE_W-1:0] i_sfd_cfo,
    input logic [      CIR_TAP_W-1:0] i_sfd_fp_tap,
    input logic [     DRIFT_IN_W-1:0] i_sfd_drift,
    input logic [    TIMING_IN_W-1:0] i_sfd_timing,

    // Decode path start
    input  logic i_decode_start,
    output logic o_decode_idle,

    // Soft pairs and events
    output logic                         o_pair_valid,
    output logic [           SOFT_W-1:0] o_pair_g0,
    output logic [           SOFT_W-1:0] o_pair_g1,
    output logic                         o_pair_last,
    output logic                         o_phr_end,
    output logic                         o_air_end,
    output logic                         o_demod_busy,
    output logic                         o_demod_error,
    output logic                         o_bank_error,
    output logic                         o_phr_valid,
    output logic                         o_phr_ok,
    output logic [       PSDU_LEN_W-1:0] o_phr_psdu_len,
    output logic [RX_SECTION_BITS_W-1:0] o_phr_payload_bits,
    output logic [                  2:0] o_phr_corrections,
    output logic                         o_done_valid,
    output logic                         o_done_crc_ok,
    output logic                         o_done_block_fail,
    output logic [                  6:0] o_done_corrections,
    output logic [       PSDU_LEN_W-1:0] o_done_bytes,

    // Descriptors to the bank, observed
    output logic                      o_burst_valid_obs,
    output logic                      o_burst_ready_obs,
    output logic [SAMPLE_INDEX_W-1:0] o_burst_start_obs,
    output logic                      o_burst_last_obs,
    output logic [         TAU_W-1:0] o_tau_obs,

    // RX buffer writes
    output logic                o_wr_en,
    output logic                o_wr_buffer,
    output logic [RXBUF_AW-1:0] o_wr_addr,
    output logic [        31:0] o_wr_data
);

  adc_word_t word;
  cir_t cir;
  sym_len_e sym_len;
  burst_mode_e burst_mode;
  logic burst_valid;
  logic burst_ready;
  bank_burst_t burst;
  logic bank_valid;
  bank_result_t bank_result;
  soft_pair_t pair;

  // Pack the bench's lanes and fields
  always_comb begin
    word.index = i_word_index;
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      word.samples[lane].re = i_word_re[lane*ADC_W+:ADC_W];
      word.samples[lane].im = i_word_im[lane*ADC_W+:ADC_W];
    end
    cir.re = i_cir_re;
    cir.im = i_cir_im;
  end

  assign sym_len = i_sym_short ? SYM_128 : SYM_512;
  assign burst_mode = i_burst_fast ? BURST_PRF124 : BURST_PRF62;

  // Bank with its preamble engine stopped, as in the data phase
  al_rx_corr_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_word_valid (i_word_valid),
      .i_word       (word),
      .i_pre_start  (1'b0),
      .i_pre_base   ('0),
      .i_pre_wide   (1'b0),
      .i_pre_code   ('0),
      .i_pre_stop   (1'b0),
      .i_burst_valid(burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst      (burst),
      .o_valid      (bank_valid),
      .o_result     (bank_result),
      .o_error      (o_bank_error)
  );

  al_rx_demod u_demod (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (i_abort),
      .i_scr_seed        (i_scr_seed),
      .i_sym_len         (sym_len),
      .i_burst_mode      (burst_mode),
      .i_word_valid      (i_word_valid),
      .i_word_index      (i_word_index),
      .i_cir_valid       (i_cir_valid),
      .i_cir_tap         (i_cir_tap),
      .i_cir             (cir),
      .i_cand_valid      (i_cand_valid),
      .i_cand_start      (i_cand_start),
      .i_sfd_valid       (i_sfd_valid),
      .i_sfd_start       (i_sfd_start),
      .i_sfd_phase       (i_sfd_phase),
      .i_sfd_cfo         (i_sfd_cfo),
      .i_sfd_fp_tap      (i_sfd_fp_tap),
      .i_sfd_drift       (i_sfd_drift),
      .i_sfd_timing      (i_sfd_timing),
      .o_burst_valid     (burst_valid),
      .i_burst_ready     (burst_ready),
      .o_burst           (burst),
      .i_bank_valid      (bank_valid),
      .i_bank            (bank_result),
      .o_pair_valid      (o_pair_valid),
      .o_pair            (pair),
      .i_phr_valid       (o_phr_valid),
      .i_phr_ok          (o_phr_ok),
      .i_phr_payload_bits(o_phr_payload_bits),
      .o_phr_end         (o_phr_end),
      .o_air_end         (o_air_end),
      .o_busy            (o_demod_busy),
      .o_error           (o_demod_error)
  );

  al_rx_decode u_decode (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (i_abort),
      .i_start           (i_decode_start),
      .i_sym_len         (sym_len),
      .i_burst_mode      (burst_mode),
      .i_buffer          (1'b0),
      .i_poll_enable     (1'b0),
      .i_poll_offset     ('0),
      .i_poll_value      ('0),
      .i_poll_mask       ('0),
      .o_idle            (o_decode_idle),
      .i_pair_valid      (o_pair_valid),
      .i_pair            (pair),
      .o_phr_valid       (o_phr_valid),
      .o_phr_ok          (o_phr_ok),
      .o_phr_psdu_len    (o_phr_psdu_len),
      .o_phr_payload_bits(o_phr_payload_bits),
      .o_phr_corrections (o_phr_corrections),
      .o_done_valid      (o_done_valid),
      .o_done_crc_ok     (o_done_crc_ok),
      .o_done_block_fail (o_done_block_fail),
      .o_done_corrections(o_done_corrections),
      .o_done_bytes      (o_done_bytes),
      .o_done_poll       (),
      .o_wr_en           (o_wr_en),
      .o_wr_buffer       (o_wr_buffer),
      .o_wr_addr         (o_wr_addr),
      .o_wr_data         (o_wr_data)
  );

  assign o_burst_valid_obs = burst_valid;
  assign o_burst_ready_obs = burst_ready;
  assign o_burst_start_obs = burst.start;
  assign o_burst_last_obs = burst.last;

  // Timing offset of the symbol whose pair is given, read from inside the demodulator
  assign o_tau_obs = u_demod.u_post.tau_r;

  assign o_pair_g0 = pair.g0;
  assign o_pair_g1 = pair.g1;
  assign o_pair_last = pair.last;

  // Bench checks of the units' own error flags
  a_bank_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_bank_error);
  a_demod_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_demod_error);

endmodule
