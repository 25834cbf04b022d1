// Channel estimate under its lock rule

module al_rx_chest_contract
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    localparam int H_W          = 12,
    localparam int D_W          = H_W + 1,
    localparam int SYMBOL_W     = SAMPLE_INDEX_W - 9,
    localparam int ANGLE_W      = 16,
    localparam int FRAC_W       = 6,
    localparam int GAIN_W       = 16,
    localparam int PEAK_W       = 16,
    localparam int RAKE_W       = $clog2(RAKE_TAPS),
    localparam int CIR_STREAM_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic [ CODE_INDEX_W-1:0] i_code_index,
    input logic [ACQ_SYMBOLS_W-1:0] i_cir_symbols,
    input logic [  THRESHOLD_W-1:0] i_fp_threshold,

    input logic                      i_word_valid,
    input logic [SAMPLE_INDEX_W-1:0] i_word_index,

    input logic                i_lock,
    input logic [   HYP_W-1:0] i_lock_hyp,
    input logic [SYMBOL_W-1:0] i_lock_symbol,

    output logic                      o_pre_start,
    output logic [SAMPLE_INDEX_W-1:0] o_pre_base,
    output logic                      o_pre_wide,
    output logic [  CODE_INDEX_W-1:0] o_pre_code,
    output logic                      o_pre_stop,
    input  logic                      i_bank_valid,
    input  bank_result_t              i_bank_result,

    input logic i_step_valid,
    input logic i_step_late,
    input logic i_grid_stop,

    output logic                                      o_est_valid,
    output logic                                      o_est_done,
    output logic signed [        ANGLE_W-1:0]         o_cfo,
    output logic        [  BANK_SYMBOL_W-1:0]         o_phase_symbol,
    output logic        [  BANK_SYMBOL_W-1:0]         o_rake_symbol,
    output logic signed [        ANGLE_W-1:0]         o_rake_phase,
    output logic        [ SAMPLE_INDEX_W-1:0]         o_rake_base,
    output logic        [     BANK_TAP_W-1:0]         o_fp_tap,
    output logic        [         RAKE_W-1:0]         o_fp_rake,
    output logic signed [         FRAC_W-1:0]         o_fp_frac,
    output logic        [     BANK_TAP_W-1:0]         o_window,
    output logic        [         PEAK_W-1:0]         o_peak,
    output logic        [     BANK_TAP_W-1:0]         o_peak_tap,
    output logic        [         PEAK_W-1:0]         o_fp_peak,
    output logic        [      RAKE_TAPS-1:0][H_W-1:0] o_rake_h_re,
    output logic        [      RAKE_TAPS-1:0][H_W-1:0] o_rake_h_im,
    output logic        [      RAKE_TAPS-1:0][D_W-1:0] o_rake_d_re,
    output logic        [      RAKE_TAPS-1:0][D_W-1:0] o_rake_d_im,
    output logic        [         GAIN_W-1:0]         o_gain,

    output logic                             o_cir_valid,
    output logic        [        RAKE_W-1:0] o_cir_tap,
    output logic signed [ CIR_STREAM_W-1:0]  o_cir_re,
    output logic signed [ CIR_STREAM_W-1:0]  o_cir_im
);

  logic                    contract_idle_r;
  logic                    contract_lock;
  logic [CODE_INDEX_W-1:0] contract_code;

  // Track the unit's idle state, which only a reset or an abort restores
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      contract_idle_r <= 1'b1;
    end else if (i_lock) begin
      contract_idle_r <= 1'b0;
    end
  end

  // Pass a lock only to an idle unit, or with a reset or an abort, as the unit requires. A lock
  // that breaks the rule is dropped, so every input sequence becomes a legal one.
  assign contract_lock = i_lock && (contract_idle_r || i_abort || !i_rst_n);

  al_rx_chest #(
      .H_W(H_W)
  ) u_chest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_code_index  (i_code_index),
      .i_cir_symbols (i_cir_symbols),
      .i_fp_threshold(i_fp_threshold),
      .i_word_valid  (i_word_valid),
      .i_word_index  (i_word_index),
      .i_lock        (contract_lock),
      .i_lock_hyp    (i_lock_hyp),
      .i_lock_symbol (i_lock_symbol),
      .o_pre_start   (o_pre_start),
      .o_pre_base    (o_pre_base),
      .o_pre_wide    (o_pre_wide),
      .o_pre_code    (contract_code),
      .o_pre_stop    (o_pre_stop),
      .i_bank_valid  (i_bank_valid),
      .i_bank_result (i_bank_result),
      .i_step_valid  (i_step_valid),
      .i_step_late   (i_step_late),
      .i_grid_stop   (i_grid_stop),
      .o_est_valid   (o_est_valid),
      .o_est_done    (o_est_done),
      .o_cfo         (o_cfo),
      .o_phase_symbol(o_phase_symbol),
      .o_rake_symbol (o_rake_symbol),
      .o_rake_phase  (o_rake_phase),
      .o_rake_base   (o_rake_base),
      .o_fp_tap      (o_fp_tap),
      .o_fp_rake     (o_fp_rake),
      .o_fp_frac     (o_fp_frac),
      .o_window      (o_window),
      .o_peak        (o_peak),
      .o_peak_tap    (o_peak_tap),
      .o_fp_peak     (o_fp_peak),
      .o_rake_h_re   (o_rake_h_re),
      .o_rake_h_im   (o_rake_h_im),
      .o_rake_d_re   (o_rake_d_re),
      .o_rake_d_im   (o_rake_d_im),
      .o_gain        (o_gain),
      .o_cir_valid   (o_cir_valid),
      .o_cir_tap     (o_cir_tap),
      .o_cir_re      (o_cir_re),
      .o_cir_im      (o_cir_im)
  );

  // Hide the code while the unit is idle. The bank's engine reads the code only with a start, and a
  // start comes only after a lock.
  assign o_pre_code = contract_idle_r ? '0 : contract_code;

endmodule
