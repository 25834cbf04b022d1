// Correlator bank bench top

module al_rx_corr_bank_tb
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_abort,
    input  logic                        i_word_valid,
    input  logic [  SAMPLE_INDEX_W-1:0] i_word_index,
    input  logic [ ADC_LANES*ADC_W-1:0] i_word_re,
    input  logic [ ADC_LANES*ADC_W-1:0] i_word_im,
    input  logic                        i_pre_start,
    input  logic [  SAMPLE_INDEX_W-1:0] i_pre_base,
    input  logic                        i_pre_wide,
    input  logic [    CODE_INDEX_W-1:0] i_pre_code,
    input  logic                        i_pre_stop,
    input  logic                        i_burst_valid,
    output logic                        o_burst_ready,
    input  logic [  SAMPLE_INDEX_W-1:0] i_burst_start,
    input  logic                        i_burst_long,
    input  logic                        i_burst_fast,
    input  logic [      HOP_SLOT_W-1:0] i_burst_slot,
    input  logic [BURST_BEAT_CHIPS-1:0] i_burst_chips,
    input  logic                        i_burst_last,
    output logic                        o_valid,
    output logic [                 1:0] o_kind,
    output logic                        o_last,
    output logic [      BANK_TAP_W-1:0] o_tap,
    output logic [   BANK_SYMBOL_W-1:0] o_symbol,
    output logic [  SAMPLE_INDEX_W-1:0] o_start,
    output logic [      BANK_ACC_W-1:0] o_re,
    output logic [      BANK_ACC_W-1:0] o_im,
    output logic                        o_error,
    input  logic                        i_errors_expected
);

  adc_word_t    word;
  bank_burst_t  burst;
  bank_result_t result;

  // Pack the bench's lanes and descriptor fields
  always_comb begin
    word.index = i_word_index;
    for (int l = 0; l < ADC_LANES; l++) begin
      word.samples[l].re = i_word_re[l*ADC_W+:ADC_W];
      word.samples[l].im = i_word_im[l*ADC_W+:ADC_W];
    end
    burst.start = i_burst_start;
    burst.len   = i_burst_long ? SYM_512 : SYM_128;
    burst.mode  = i_burst_fast ? BURST_PRF124 : BURST_PRF62;
    burst.slot  = i_burst_slot;
    burst.chips = i_burst_chips;
    burst.last  = i_burst_last;
  end

  al_rx_corr_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_word_valid (i_word_valid),
      .i_word       (word),
      .i_pre_start  (i_pre_start),
      .i_pre_base   (i_pre_base),
      .i_pre_wide   (i_pre_wide),
      .i_pre_code   (i_pre_code),
      .i_pre_stop   (i_pre_stop),
      .i_burst_valid(i_burst_valid),
      .o_burst_ready(o_burst_ready),
      .i_burst      (burst),
      .o_valid      (o_valid),
      .o_result     (result),
      .o_error      (o_error)
  );

  // Cases that provoke the error flag turn off the checks of the rules they break
  always @(posedge i_clk) begin
    if (i_errors_expected) begin
      $assertoff(0, u_bank.a_no_overrun, u_bank.a_samples_held, u_bank.u_preamble.a_fresh_base);
    end else begin
      $asserton(0, u_bank.a_no_overrun, u_bank.a_samples_held, u_bank.u_preamble.a_fresh_base);
    end
  end

  // Unpack the result beat
  always_comb begin
    o_kind   = result.kind;
    o_last   = result.last;
    o_tap    = result.tap;
    o_symbol = result.symbol;
    o_start  = result.start;
    o_re     = result.re;
    o_im     = result.im;
  end

endmodule
