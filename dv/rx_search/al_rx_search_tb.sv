// Search and acquisition bench top

module al_rx_search_tb
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9,
    localparam int PEAK_W   = ENERGY_W + 2,
    localparam int SUM_W    = ENERGY_W + $clog2(HYP_COUNT)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_abort,
    input  logic                          i_restart,
    input  logic [      CODE_INDEX_W-1:0] i_code_index,
    input  logic                          i_word_valid,
    input  logic [    SAMPLE_INDEX_W-1:0] i_word_index,
    input  logic [   ADC_LANES*ADC_W-1:0] i_word_re,
    input  logic [   ADC_LANES*ADC_W-1:0] i_word_im,
    input  logic [     ACQ_SYMBOLS_W-1:0] i_acq_symbols,
    input  logic [     ACQ_SYMBOLS_W-1:0] i_verify_symbols,
    input  logic [       THRESHOLD_W-1:0] i_threshold,
    input  logic                          i_direct,
    input  logic                          i_direct_valid,
    input  logic [             HYP_W-1:0] i_direct_hyp,
    input  logic                          i_direct_last,
    input  logic [PULSE_CHIPS*CORR_W-1:0] i_direct_re,
    input  logic [PULSE_CHIPS*CORR_W-1:0] i_direct_im,
    input  logic [          SYMBOL_W-1:0] i_direct_symbol,
    output logic                          o_search_valid,
    output logic [ PULSE_CHIPS*HYP_W-1:0] o_search_hyps,
    output logic [       PULSE_CHIPS-1:0] o_search_lasts,
    output logic [PULSE_CHIPS*CORR_W-1:0] o_search_re,
    output logic [PULSE_CHIPS*CORR_W-1:0] o_search_im,
    output logic [          SYMBOL_W-1:0] o_search_symbol,
    output logic                          o_test_valid,
    output logic                          o_test_verify,
    output logic                          o_test_pass,
    output logic [             HYP_W-1:0] o_test_hyp,
    output logic [            PEAK_W-1:0] o_test_peak,
    output logic [             SUM_W-1:0] o_test_sum,
    output logic                          o_lock,
    output logic [             HYP_W-1:0] o_lock_hyp,
    output logic [          SYMBOL_W-1:0] o_lock_symbol,
    output logic [          SYMBOL_W-1:0] o_detect_symbol,
    output logic [            PEAK_W-1:0] o_lock_peak,
    input  logic [             HYP_W-1:0] i_peek_hyp,
    output logic [          ENERGY_W-1:0] o_peek_energy,
    output logic                          o_transform_active,
    output logic                          o_transform_reading
);

  adc_word_t                      word;
  search_beat_t [PULSE_CHIPS-1:0] search_beats;
  logic         [   SYMBOL_W-1:0] search_symbol;
  logic                           search_valid;
  search_beat_t [PULSE_CHIPS-1:0] direct_beats;
  search_beat_t [PULSE_CHIPS-1:0] acq_beats;
  logic         [   ENERGY_W-1:0] peek_bank     [PULSE_CHIPS][2];

  // Pack the bench's lanes into the ADC word
  always_comb begin
    word.index = i_word_index;
    for (int l = 0; l < ADC_LANES; l++) begin
      word.samples[l].re = i_word_re[l*ADC_W+:ADC_W];
      word.samples[l].im = i_word_im[l*ADC_W+:ADC_W];
    end
  end

  al_rx_search u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_restart   (i_restart),
      .i_code_index(i_code_index),
      .i_word_valid(i_word_valid),
      .i_word      (word),
      .o_valid     (search_valid),
      .o_beats     (search_beats),
      .o_symbol    (search_symbol)
  );

  // Beats driven by the bench replace the search output in direct cases
  always_comb begin
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      direct_beats[o].last = i_direct_last;
      direct_beats[o].hyp  = i_direct_hyp + HYP_W'(o);
      direct_beats[o].re   = i_direct_re[o*CORR_W+:CORR_W];
      direct_beats[o].im   = i_direct_im[o*CORR_W+:CORR_W];
    end
    acq_beats = i_direct ? direct_beats : search_beats;
  end

  al_rx_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_restart       (i_restart),
      .i_acq_symbols   (i_acq_symbols),
      .i_verify_symbols(i_verify_symbols),
      .i_threshold     (i_threshold),
      .i_valid         (i_direct ? i_direct_valid : search_valid),
      .i_beats         (acq_beats),
      .i_symbol        (i_direct ? i_direct_symbol : search_symbol),
      .o_test_valid    (o_test_valid),
      .o_test_verify   (o_test_verify),
      .o_test_pass     (o_test_pass),
      .o_test_hyp      (o_test_hyp),
      .o_test_peak     (o_test_peak),
      .o_test_sum      (o_test_sum),
      .o_lock          (o_lock),
      .o_lock_hyp      (o_lock_hyp),
      .o_lock_symbol   (o_lock_symbol),
      .o_detect_symbol (o_detect_symbol),
      .o_lock_peak     (o_lock_peak)
  );

  // Search output for the bench
  always_comb begin
    o_search_valid  = search_valid;
    o_search_symbol = search_symbol;
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      o_search_hyps[o*HYP_W+:HYP_W] = search_beats[o].hyp;
      o_search_lasts[o]             = search_beats[o].last;
      o_search_re[o*CORR_W+:CORR_W] = search_beats[o].re;
      o_search_im[o*CORR_W+:CORR_W] = search_beats[o].im;
    end
  end

  // Energy memories read through the hierarchy, hypothesis 4s+o in bank (o, s mod 2) at s/2
  for (genvar o = 0; o < PULSE_CHIPS; o++) begin : g_peek_offset
    for (genvar h = 0; h < 2; h++) begin : g_peek_parity
      assign peek_bank[o][h] = u_acq.g_offset[o].g_parity[h].u_bank.g_macro_64x25.u_macro.u_model.mem_r[i_peek_hyp[HYP_W-1:3]][ENERGY_W-1:0];
    end
  end

  assign o_peek_energy       = peek_bank[i_peek_hyp[1:0]][i_peek_hyp[2]];
  assign o_transform_active  = u_search.transform_r;
  assign o_transform_reading = u_search.reading;

endmodule
