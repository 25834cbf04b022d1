// Preamble datapath bench top

module al_rx_sync_tb
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9,
    localparam int PEAK_W   = ENERGY_W + 2,
    localparam int RAKE_W   = $clog2(RAKE_TAPS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_restart,

    // Window settings
    input logic [ CODE_INDEX_W-1:0] i_code_index,
    input logic [ACQ_SYMBOLS_W-1:0] i_acq_symbols,
    input logic [ACQ_SYMBOLS_W-1:0] i_verify_symbols,
    input logic [  THRESHOLD_W-1:0] i_threshold,
    input logic [ACQ_SYMBOLS_W-1:0] i_cir_symbols,
    input logic [  THRESHOLD_W-1:0] i_fp_threshold,
    input logic [      NOISE_W-1:0] i_noise_multiple,
    input logic [  SFD_SYMBOLS-1:0] i_sfd_pol,

    // Window gate and ADC bus
    input logic                       i_arm,
    input logic [         TIME_W-1:0] i_open_time,
    input logic [         TIME_W-1:0] i_time,
    input logic                       i_adc_valid,
    input logic [ADC_LANES*ADC_W-1:0] i_adc_i,
    input logic [ADC_LANES*ADC_W-1:0] i_adc_q,

    // Front
    output logic                      o_word_valid,
    output logic [SAMPLE_INDEX_W-1:0] o_word_index,
    output logic                      o_origin_valid,
    output logic [        TIME_W-1:0] o_origin_time,

    // Acquisition
    output logic                o_lock,
    output logic [   HYP_W-1:0] o_lock_hyp,
    output logic [SYMBOL_W-1:0] o_lock_symbol,
    output logic [SYMBOL_W-1:0] o_detect_symbol,
    output logic [  PEAK_W-1:0] o_lock_peak,

    // Bank
    output logic                      o_pre_start,
    output logic [SAMPLE_INDEX_W-1:0] o_pre_base,
    output logic                      o_pre_wide,
    output logic                      o_bank_valid,
    output logic [    BANK_TAP_W-1:0] o_bank_tap,
    output logic                      o_bank_last,
    output logic [ BANK_SYMBOL_W-1:0] o_bank_symbol,
    output logic [SAMPLE_INDEX_W-1:0] o_bank_start,
    output logic                      o_bank_error,

    // Estimate
    output logic                      o_est_done,
    output logic [              15:0] o_cfo,
    output logic [ BANK_SYMBOL_W-1:0] o_phase_symbol,
    output logic [ BANK_SYMBOL_W-1:0] o_rake_symbol,
    output logic [SAMPLE_INDEX_W-1:0] o_rake_base,
    output logic [    BANK_TAP_W-1:0] o_fp_tap,
    output logic [        RAKE_W-1:0] o_fp_rake,
    output logic [               5:0] o_fp_frac,
    output logic [    BANK_TAP_W-1:0] o_window,
    output logic [              15:0] o_peak,
    output logic [    BANK_TAP_W-1:0] o_peak_tap,
    output logic [              15:0] o_fp_peak,
    output logic [              15:0] o_gain,
    output logic                      o_cir_valid,
    output logic [        RAKE_W-1:0] o_cir_tap,
    output logic [              15:0] o_cir_re,
    output logic [              15:0] o_cir_im,

    // SFD
    output logic                       o_step_valid,
    output logic                       o_step_late,
    output logic                       o_grid_stop,
    output logic                       o_sfd,
    output logic [         TIME_W-1:0] o_sfd_arrival,
    output logic [     BANK_TAP_W-1:0] o_sfd_fp_index,
    output logic [               15:0] o_sfd_peak,
    output logic [CARRIER_PHASE_W-1:0] o_sfd_cfo,
    output logic                       o_lost,
    output logic                       o_cand_valid,
    output logic [ SAMPLE_INDEX_W-1:0] o_cand_start,
    output logic [ SAMPLE_INDEX_W-1:0] o_sfd_start,
    output logic [         RAKE_W-1:0] o_sfd_fp_rake,
    output logic [               15:0] o_sfd_phase,
    output logic [               15:0] o_sfd_timing,
    output logic [               23:0] o_sfd_drift,

    // Weight loads of the SFD unit and its final first path
    output logic                       o_weights_valid,
    output logic                       o_weights_final,
    output logic [         RAKE_W-1:0] o_weights_tap,
    output logic [               15:0] o_weights_re,
    output logic [               15:0] o_weights_im,
    output logic [                5:0] o_final_frac,
    output logic [               11:0] o_final_count,
    input  logic [       RAKE_W:0] i_probe_tap,
    output logic [               25:0] o_probe_mag,
    output logic [               25:0] o_probe_floor,

    // First carrier estimate, before its refinement
    output logic [               15:0] o_probe_cfo_first,
    output logic                       o_probe_readback,

    // Per-symbol trace of the SFD unit
    output logic        o_trace_valid,
    output logic [15:0] o_trace_symbol,
    output logic        o_trace_negative,
    output logic [15:0] o_trace_phase_error,
    output logic [15:0] o_trace_detect,
    output logic [15:0] o_trace_offset,
    output logic [31:0] o_trace_tau
);

  localparam int H_W = 12;
  localparam int D_W = H_W + 1;

  logic                                        word_valid;
  adc_word_t                                   word;
  logic                                        search_valid;
  search_beat_t        [    PULSE_CHIPS-1:0]   search_beats;
  logic                [       SYMBOL_W-1:0]   search_symbol;
  logic                                        test_valid;
  logic                                        test_verify;
  logic                                        test_pass;
  logic                [          HYP_W-1:0]   test_hyp;
  logic                [         PEAK_W-1:0]   test_peak;
  logic                [ENERGY_W+$clog2(HYP_COUNT)-1:0] test_sum;
  logic                                        pre_start;
  logic                [ SAMPLE_INDEX_W-1:0]   pre_base;
  logic                                        pre_wide;
  logic                [   CODE_INDEX_W-1:0]   pre_code;
  logic                                        pre_stop;
  logic                                        burst_ready;
  bank_burst_t                                 burst;
  logic                                        bank_valid;
  bank_result_t                                bank_result;
  logic                                        step_valid;
  logic                                        step_late;
  logic                                        grid_stop;
  logic                                        est_done;
  logic signed         [               15:0]   cfo;
  logic                [  BANK_SYMBOL_W-1:0]   phase_symbol;
  logic                [  BANK_SYMBOL_W-1:0]   rake_symbol;
  logic signed         [               15:0]   rake_phase;
  logic                [ SAMPLE_INDEX_W-1:0]   rake_base;
  logic                [     BANK_TAP_W-1:0]   fp_tap;
  logic                [         RAKE_W-1:0]   fp_rake;
  logic signed         [                5:0]   fp_frac;
  logic                [               15:0]   peak;
  logic                [               15:0]   fp_peak;
  logic                [      RAKE_TAPS-1:0][H_W-1:0] rake_h_re;
  logic                [      RAKE_TAPS-1:0][H_W-1:0] rake_h_im;
  logic                [      RAKE_TAPS-1:0][D_W-1:0] rake_d_re;
  logic                [      RAKE_TAPS-1:0][D_W-1:0] rake_d_im;
  logic                [               15:0]   gain;
  logic                                        est_valid;

  // ADC lanes to the front
  logic [ADC_LANES-1:0][ADC_W-1:0] adc_i;
  logic [ADC_LANES-1:0][ADC_W-1:0] adc_q;

  always_comb begin
    for (int l = 0; l < ADC_LANES; l++) begin
      adc_i[l] = i_adc_i[l*ADC_W+:ADC_W];
      adc_q[l] = i_adc_q[l*ADC_W+:ADC_W];
    end
  end

  al_rx_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_arm         (i_arm),
      .i_open_time   (i_open_time),
      .i_time        (i_time),
      .i_adc_valid   (i_adc_valid),
      .i_adc_i       (adc_i),
      .i_adc_q       (adc_q),
      .o_word_valid  (word_valid),
      .o_word        (word),
      .o_origin_valid(o_origin_valid),
      .o_origin_time (o_origin_time)
  );

  al_rx_search u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_restart   (i_restart),
      .i_code_index(i_code_index),
      .i_word_valid(word_valid),
      .i_word      (word),
      .o_valid     (search_valid),
      .o_beats     (search_beats),
      .o_symbol    (search_symbol)
  );

  al_rx_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_restart       (i_restart),
      .i_acq_symbols   (i_acq_symbols),
      .i_verify_symbols(i_verify_symbols),
      .i_threshold     (i_threshold),
      .i_valid         (search_valid),
      .i_beats         (search_beats),
      .i_symbol        (search_symbol),
      .o_test_valid    (test_valid),
      .o_test_verify   (test_verify),
      .o_test_pass     (test_pass),
      .o_test_hyp      (test_hyp),
      .o_test_peak     (test_peak),
      .o_test_sum      (test_sum),
      .o_lock          (o_lock),
      .o_lock_hyp      (o_lock_hyp),
      .o_lock_symbol   (o_lock_symbol),
      .o_detect_symbol (o_detect_symbol),
      .o_lock_peak     (o_lock_peak)
  );

  // No data symbols in this bench
  assign burst = '0;

  al_rx_corr_bank #(
      .EDGE_TAPS(1'b1)
  ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_word_valid (word_valid),
      .i_word       (word),
      .i_pre_start  (pre_start),
      .i_pre_base   (pre_base),
      .i_pre_wide   (pre_wide),
      .i_pre_code   (pre_code),
      .i_pre_stop   (pre_stop),
      .i_burst_valid(1'b0),
      .o_burst_ready(burst_ready),
      .i_burst      (burst),
      .o_valid      (bank_valid),
      .o_result     (bank_result),
      .o_error      (o_bank_error)
  );

  al_rx_chest #(
      .H_W(H_W)
  ) u_chest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_code_index  (i_code_index),
      .i_cir_symbols (i_cir_symbols),
      .i_fp_threshold(i_fp_threshold),
      .i_word_valid  (word_valid),
      .i_word_index  (word.index),
      .i_lock        (o_lock),
      .i_lock_hyp    (o_lock_hyp),
      .i_lock_symbol (o_lock_symbol),
      .o_pre_start   (pre_start),
      .o_pre_base    (pre_base),
      .o_pre_wide    (pre_wide),
      .o_pre_code    (pre_code),
      .o_pre_stop    (pre_stop),
      .i_bank_valid  (bank_valid),
      .i_bank_result (bank_result),
      .i_step_valid  (step_valid),
      .i_step_late   (step_late),
      .i_grid_stop   (grid_stop),
      .o_est_valid   (est_valid),
      .o_est_done    (est_done),
      .o_cfo         (cfo),
      .o_phase_symbol(phase_symbol),
      .o_rake_symbol (rake_symbol),
      .o_rake_phase  (rake_phase),
      .o_rake_base   (rake_base),
      .o_fp_tap      (fp_tap),
      .o_fp_rake     (fp_rake),
      .o_fp_frac     (fp_frac),
      .o_window      (o_window),
      .o_peak        (peak),
      .o_peak_tap    (o_peak_tap),
      .o_fp_peak     (fp_peak),
      .o_rake_h_re   (rake_h_re),
      .o_rake_h_im   (rake_h_im),
      .o_rake_d_re   (rake_d_re),
      .o_rake_d_im   (rake_d_im),
      .o_gain        (gain),
      .o_cir_valid   (o_cir_valid),
      .o_cir_tap     (o_cir_tap),
      .o_cir_re      (o_cir_re),
      .o_cir_im      (o_cir_im)
  );

  al_rx_sfd #(
      .H_W(H_W)
  ) u_sfd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_sfd_pol     (i_sfd_pol),
      .i_fp_threshold(i_fp_threshold),
      .i_noise_multiple(i_noise_multiple),
      .i_origin_time (o_origin_time),
      .i_est_done    (est_done),
      .i_cfo         (cfo),
      .i_rake_symbol (rake_symbol),
      .i_rake_phase  (rake_phase),
      .i_rake_base   (rake_base),
      .i_window      (o_window),
      .i_rake_h_re   (rake_h_re),
      .i_rake_h_im   (rake_h_im),
      .i_rake_d_re   (rake_d_re),
      .i_rake_d_im   (rake_d_im),
      .i_gain        (gain),
      .i_bank_valid  (bank_valid),
      .i_bank_result (bank_result),
      .o_step_valid  (step_valid),
      .o_step_late   (step_late),
      .o_grid_stop   (grid_stop),
      .o_sfd         (o_sfd),
      .o_sfd_arrival (o_sfd_arrival),
      .o_sfd_fp_index(o_sfd_fp_index),
      .o_sfd_peak    (o_sfd_peak),
      .o_sfd_cfo     (o_sfd_cfo),
      .o_lost        (o_lost),
      .o_cand_valid  (o_cand_valid),
      .o_cand_start  (o_cand_start),
      .o_sfd_start   (o_sfd_start),
      .o_sfd_fp_rake (o_sfd_fp_rake),
      .o_sfd_phase   (o_sfd_phase),
      .o_sfd_timing  (o_sfd_timing),
      .o_sfd_drift   (o_sfd_drift),
      .o_cir_valid   (o_weights_valid),
      .o_cir_final   (o_weights_final),
      .o_cir_tap     (o_weights_tap),
      .o_cir_re      (o_weights_re),
      .o_cir_im      (o_weights_im)
  );

  // Flat copies for the harness
  assign o_word_valid = word_valid;
  assign o_word_index = word.index;
  assign o_pre_start = pre_start;
  assign o_pre_base = pre_base;
  assign o_pre_wide = pre_wide;
  assign o_bank_valid = bank_valid && bank_result.kind == BANK_PREAMBLE;
  assign o_bank_tap = bank_result.tap;
  assign o_bank_last = bank_result.last;
  assign o_bank_symbol = bank_result.symbol;
  assign o_bank_start = bank_result.start;
  assign o_est_done = est_done;
  assign o_cfo = cfo;
  assign o_phase_symbol = phase_symbol;
  assign o_rake_symbol = rake_symbol;
  assign o_rake_base = rake_base;
  assign o_fp_tap = fp_tap;
  assign o_fp_rake = fp_rake;
  assign o_fp_frac = fp_frac;
  assign o_peak = peak;
  assign o_fp_peak = fp_peak;
  assign o_gain = gain;
  assign o_step_valid = step_valid;
  assign o_step_late = step_late;
  assign o_grid_stop = grid_stop;

  // Trace of every decided symbol, read through the hierarchy
  assign o_trace_valid = u_sfd.seq_r == u_sfd.SQ_LOOPS;
  assign o_trace_symbol = u_sfd.u_loops.expect_r;
  assign o_trace_negative = !u_sfd.u_loops.positive;
  assign o_trace_phase_error = u_sfd.u_loops.phase_error_r;
  assign o_trace_detect = 16'(u_sfd.u_loops.detect_r);
  assign o_trace_offset = u_sfd.u_loops.offset_r;
  assign o_trace_tau = u_sfd.u_loops.tau_r;
  assign o_final_frac = u_sfd.final_fp_frac;
  assign o_final_count = u_sfd.u_window.count_r;
  // Probe tap 0 and 33 are the taps beyond the window's ends, 1 to 32 the window's own
  always_comb begin
    if (i_probe_tap == '0) begin
      o_probe_mag = u_sfd.u_window.mag_before_r;
    end else if (i_probe_tap > (RAKE_W + 1)'(RAKE_TAPS)) begin
      o_probe_mag = u_sfd.u_window.mag_after_r;
    end else begin
      o_probe_mag = u_sfd.u_window.mag_r[RAKE_W'(i_probe_tap - 1'b1)];
    end
  end
  assign o_probe_floor = u_sfd.u_window.floor_r;

  assign o_probe_readback = u_chest.cir_valid;

  // Keep the channel estimate's first offset, which the refinement replaces, read at the first CIR beat
  always_ff @(posedge i_clk) begin
    if (u_chest.cir_valid && u_chest.beat_first && u_chest.cir_count_r == '0) begin
      o_probe_cfo_first <= u_chest.cfo_r;
    end
  end

endmodule
