// Carrier-offset and channel estimate after lock

module al_rx_chest
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int H_W           = 12,
    localparam int D_W           = H_W + 1,
    localparam int SYMBOL_W      = SAMPLE_INDEX_W - 9,
    localparam int ANGLE_W       = 16,
    localparam int FRAC_W        = 6,
    localparam int TIMING_GAIN_W = 16,
    localparam int PEAK_W        = 16,
    localparam int RAKE_W        = $clog2(RAKE_TAPS),
    localparam int CIR_STREAM_W  = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window settings, stable during a window
    input logic [ CODE_INDEX_W-1:0] i_code_index,
    input logic [ACQ_SYMBOLS_W-1:0] i_cir_symbols,
    input logic [  THRESHOLD_W-1:0] i_fp_threshold,

    // Words of the window, for the newest sample index
    input logic                      i_word_valid,
    input logic [SAMPLE_INDEX_W-1:0] i_word_index,

    // Lock from acquisition
    input logic                i_lock,
    input logic [   HYP_W-1:0] i_lock_hyp,
    input logic [SYMBOL_W-1:0] i_lock_symbol,

    // Preamble engine of the correlator bank
    output logic                              o_pre_start,
    output logic         [SAMPLE_INDEX_W-1:0] o_pre_base,
    output logic                              o_pre_wide,
    output logic         [  CODE_INDEX_W-1:0] o_pre_code,
    output logic                              o_pre_stop,
    input  logic                              i_bank_valid,
    input  bank_result_t                      i_bank_result,

    // Grid steps and stop from the SFD unit
    input logic i_step_valid,
    input logic i_step_late,
    input logic i_grid_stop,

    // Estimate, held from o_est_done until the next lock or abort
    output logic                                      o_est_valid,
    output logic                                      o_est_done,
    output logic signed [       ANGLE_W-1:0]          o_cfo,
    output logic        [ BANK_SYMBOL_W-1:0]          o_phase_symbol,
    output logic        [ BANK_SYMBOL_W-1:0]          o_rake_symbol,
    output logic signed [       ANGLE_W-1:0]          o_rake_phase,
    output logic        [SAMPLE_INDEX_W-1:0]          o_rake_base,
    output logic        [    BANK_TAP_W-1:0]          o_fp_tap,
    output logic        [        RAKE_W-1:0]          o_fp_rake,
    output logic signed [        FRAC_W-1:0]          o_fp_frac,
    output logic        [    BANK_TAP_W-1:0]          o_window,
    output logic        [        PEAK_W-1:0]          o_peak,
    output logic        [    BANK_TAP_W-1:0]          o_peak_tap,
    output logic        [        PEAK_W-1:0]          o_fp_peak,
    output logic        [     RAKE_TAPS-1:0][H_W-1:0] o_rake_h_re,
    output logic        [     RAKE_TAPS-1:0][H_W-1:0] o_rake_h_im,
    output logic        [     RAKE_TAPS-1:0][D_W-1:0] o_rake_d_re,
    output logic        [     RAKE_TAPS-1:0][D_W-1:0] o_rake_d_im,
    output logic        [ TIMING_GAIN_W-1:0]          o_gain,

    // Rake taps once more as a stream for the demodulator, after o_est_done
    output logic                           o_cir_valid,
    output logic        [      RAKE_W-1:0] o_cir_tap,
    output logic signed [CIR_STREAM_W-1:0] o_cir_re,
    output logic signed [CIR_STREAM_W-1:0] o_cir_im
);

  // Acquired chip at tap 32, rake window from 4 taps before the first path. The first path may lie
  // up to 27 taps before the strongest, which then still ends the window.
  localparam int ACQ_TAP = 32;
  localparam int RAKE_LEAD = 4;
  localparam int FP_SPAN = RAKE_TAPS - RAKE_LEAD - 1;

  // Carrier-offset products on the path's taps of a span around the acquired chip
  localparam int CFO_PAIRS = 24;
  localparam int CFO_FIRST_TAP = ACQ_TAP - 16;
  localparam int CFO_TAPS = 32;
  localparam int Z_W = 2 * BANK_ACC_W + 1 + $clog2(CFO_TAPS * CFO_PAIRS) + 1;

  // The last estimate symbols are kept for the CIR, which takes up to 16 of them. The CIR is
  // formed four taps a cycle, one lane per tap modulo 4. A gap of 6 cycles after each symbol lets
  // the next phasor's CORDIC, started at the symbol's first row, finish before the next symbol.
  localparam int STORE_SLOTS = 16;
  localparam int SLOT_W = $clog2(STORE_SLOTS);
  localparam int CIR_LANES = 4;
  localparam int CIR_LANE_W = $clog2(CIR_LANES);
  localparam int LANE_TAPS = BANK_TAPS / CIR_LANES;
  localparam int ROW_W = BANK_TAP_W - CIR_LANE_W;
  localparam int REPLAY_GAP = 6;
  localparam int GAP_W = $clog2(REPLAY_GAP + 1);
  localparam int LANE_FIRST = CFO_FIRST_TAP / CIR_LANES;
  localparam int LANE_SPAN = CFO_TAPS / CIR_LANES;

  // Refinement of the carrier offset after the first half of the CIR symbols
  localparam int HALF_W = ACQ_SYMBOLS_W;
  localparam int SCALE_NUM_W = ANGLE_W + 4;
  localparam int SCALE_DEN_W = HALF_W + 2;
  localparam int SCALE_Q_W = ANGLE_W;
  localparam int SPAN_W = ANGLE_W + HALF_W + 1;

  // Accumulator and derotation formats
  localparam int CIR_W = 16;
  localparam int W_W = 2 * CIR_W + 4;
  localparam int W_LOW_W = W_W / 2;
  localparam int W_HIGH_W = W_W - W_LOW_W;
  localparam int TERM_SHIFT = 4;
  localparam int TRIG_W = 12;
  localparam int TRIG_FRAC = 10;
  localparam int XY_W = 20;
  localparam int CORDIC_OUT_W = XY_W + 2;
  localparam int UNIT_SHIFT = XY_W - 2;
  localparam int TRIG_DROP = UNIT_SHIFT - TRIG_FRAC;
  localparam int CFO_GROUPS = CFO_PAIRS + 1;
  localparam int GROUP_COUNT_W = $clog2(CFO_GROUPS + 1);

  localparam logic [GROUP_COUNT_W-1:0] ALL_GROUPS = GROUP_COUNT_W'(CFO_GROUPS);
  localparam logic [ACQ_SYMBOLS_W-1:0] STORED = ACQ_SYMBOLS_W'(STORE_SLOTS);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(LANE_TAPS - 1);
  localparam logic signed [XY_W-1:0] UNIT_X = XY_W'(159188);
  localparam logic signed [XY_W-1:0] XY_LIMIT = XY_W'(1 << (XY_W - 2));
  localparam logic signed [CORDIC_OUT_W-1:0] TRIG_HALF = CORDIC_OUT_W'(1 << (TRIG_DROP - 1));
  localparam logic signed [TRIG_W-1:0] TRIG_ONE = TRIG_W'(1 << TRIG_FRAC);

  typedef enum logic [4:0] {
    ST_IDLE    = 5'd0,
    ST_PLACE   = 5'd1,
    ST_CFO     = 5'd2,
    ST_SELECT  = 5'd3,
    ST_NORM    = 5'd4,
    ST_ANGLE   = 5'd5,
    ST_CIR     = 5'd6,
    ST_R_NORM  = 5'd7,
    ST_R_ANGLE = 5'd8,
    ST_R_SCALE = 5'd9,
    ST_R_PHASE = 5'd10,
    ST_R_TRIG  = 5'd11,
    ST_DRAIN   = 5'd12,
    ST_TAPS    = 5'd13,
    ST_SWITCH  = 5'd14,
    ST_CATCH   = 5'd15,
    ST_TRACK   = 5'd16
  } state_e;

  state_e                                                state_r;
  state_e                                                state_nxt;

  // Settings latched at lock
  logic         [     ACQ_SYMBOLS_W-1:0]                 cir_symbols_r;
  logic         [       THRESHOLD_W-1:0]                 fp_threshold_r;

  // Symbol grid of the preamble engine
  logic                                                  placed;
  logic                                                  switched;
  logic         [    SAMPLE_INDEX_W-1:0]                 cur_base;

  // Preamble groups of the bank
  logic                                                  bank_valid_r;
  bank_result_t                                          result_r;
  logic                                                  beat;
  logic                                                  group_first;
  logic                                                  group_last;
  logic         [     BANK_SYMBOL_W-1:0]                 last_symbol_r;
  logic         [     GROUP_COUNT_W-1:0]                 pairs_r;
  logic         [     ACQ_SYMBOLS_W-1:0]                 cir_count_r;
  logic         [     BANK_SYMBOL_W-1:0]                 cfo_first_symbol_r;
  logic                                                  cfo_valid;

  // Replay of the stored symbols into the CIR, two taps a cycle
  logic                                                  replay_issue;
  logic         [     ACQ_SYMBOLS_W-1:0]                 replay_count_r;
  logic         [             ROW_W-1:0]                 replay_row_r;
  logic         [            SLOT_W-1:0]                 replay_slot_r;
  logic         [     BANK_SYMBOL_W-1:0]                 replay_symbol_r;
  logic         [             GAP_W-1:0]                 replay_gap_r;
  logic                                                  beat_valid_r;
  logic         [             ROW_W-1:0]                 beat_row_r;
  logic         [     BANK_SYMBOL_W-1:0]                 beat_symbol_r;
  logic                                                  beat_first;
  logic                                                  beat_last;
  logic signed  [         CIR_LANES-1:0][BANK_ACC_W-1:0] stored_re;
  logic signed  [         CIR_LANES-1:0][BANK_ACC_W-1:0] stored_im;

  // Carrier offset
  logic                                                  cfo_idle;
  logic                                                  cfo_select;
  logic                                                  cfo_done;
  logic         [          CFO_TAPS-1:0]                 cfo_chosen;
  logic signed  [               Z_W-1:0]                 z_re;
  logic signed  [               Z_W-1:0]                 z_im;
  logic signed  [               Z_W-1:0]                 norm_re_r;
  logic signed  [               Z_W-1:0]                 norm_im_r;
  logic                                                  norm_fits;
  logic                                                  norm_fits_r;
  logic signed  [           ANGLE_W-1:0]                 cfo_r;

  // Phase of each estimate symbol
  logic signed  [           ANGLE_W-1:0]                 phase_r;
  logic         [     BANK_SYMBOL_W-1:0]                 phase_symbol_r;
  logic         [     BANK_SYMBOL_W-1:0]                 phase_origin_r;
  logic signed  [            TRIG_W-1:0]                 cos_cur_r;
  logic signed  [            TRIG_W-1:0]                 sin_cur_r;
  logic signed  [            TRIG_W-1:0]                 cos_next_r;
  logic signed  [            TRIG_W-1:0]                 sin_next_r;

  // CORDIC, shared by the angle and the phasors
  logic                                                  cordic_start;
  logic                                                  cordic_vector;
  logic signed  [              XY_W-1:0]                 cordic_x;
  logic signed  [              XY_W-1:0]                 cordic_y;
  logic signed  [           ANGLE_W-1:0]                 cordic_angle;
  logic                                                  cordic_busy;
  logic                                                  cordic_done;
  logic signed  [      CORDIC_OUT_W-1:0]                 cordic_x_out;
  logic signed  [      CORDIC_OUT_W-1:0]                 cordic_y_out;
  logic signed  [           ANGLE_W-1:0]                 cordic_angle_out;
  logic                                                  cordic_started_r;
  logic                                                  phasor_next_r;

  // Refinement
  logic         [            HALF_W-1:0]                 half_r;
  logic                                                  refine;
  logic                                                  refine_now;
  logic                                                  measure;
  logic signed  [               W_W-1:0]                 w_re_r;
  logic signed  [               W_W-1:0]                 w_im_r;
  logic signed  [               W_W-1:0]                 wn_re_r;
  logic signed  [               W_W-1:0]                 wn_im_r;
  logic                                                  wn_loaded_r;
  logic                                                  wn_fits;
  logic                                                  wn_fits_r;
  logic                                                  w_angle_negative_r;
  logic                                                  scale_start;
  logic                                                  scale_busy;
  logic                                                  scale_done;
  logic         [         SCALE_Q_W-1:0]                 scale_quotient;
  logic                                                  scale_saturated;
  logic signed  [           ANGLE_W-1:0]                 cfo_fine_r;
  logic         [            HALF_W-1:0]                 half_less_r;
  logic         [            HALF_W-1:0]                 half_more_r;
  logic         [                   1:0]                 span_wait_r;
  logic signed  [            SPAN_W-1:0]                 span_old;
  logic signed  [            SPAN_W-1:0]                 span_new;
  logic signed  [           ANGLE_W-1:0]                 centre_r;
  logic         [       SCALE_NUM_W-1:0]                 scale_num;
  logic                                                  refined_r;
  logic         [           ANGLE_W-1:0]                 w_angle_abs;
  logic signed  [           ANGLE_W-1:0]                 angle_now;

  // CIR accumulation by lane, and taps
  logic                                                  cir_valid;
  logic         [         CIR_LANES-1:0]                 cir_idle;
  logic                                                  cir_idle_r;
  logic                                                  cir_idle_late_r;
  logic         [         CIR_LANES-1:0][     CIR_W-1:0] lane_max;
  logic         [         CIR_LANES-1:0][     ROW_W-1:0] lane_max_row;
  logic         [                   1:0][     CIR_W-1:0] half_max_r;
  logic         [                   1:0][BANK_TAP_W-1:0] half_max_tap_r;
  logic         [             CIR_W-1:0]                 cir_max_r;
  logic         [        BANK_TAP_W-1:0]                 cir_max_tap_r;
  logic         [         CIR_LANES-1:0][ LANE_SPAN-1:0] lane_chosen;
  logic signed  [         CIR_LANES-1:0][       W_W-1:0] lane_w_re;
  logic signed  [         CIR_LANES-1:0][       W_W-1:0] lane_w_im;
  logic         [W_LOW_W+CIR_LANE_W-1:0]                 w_low_re_r;
  logic         [W_LOW_W+CIR_LANE_W-1:0]                 w_low_im_r;
  logic         [         CIR_LANES-1:0][  W_HIGH_W-1:0] w_high_re_r;
  logic         [         CIR_LANES-1:0][  W_HIGH_W-1:0] w_high_im_r;
  logic         [W_LOW_W+CIR_LANE_W-1:0]                 w_low_re;
  logic         [W_LOW_W+CIR_LANE_W-1:0]                 w_low_im;
  logic         [          W_HIGH_W-1:0]                 w_high_re;
  logic         [          W_HIGH_W-1:0]                 w_high_im;
  logic                                                  cir_rd_valid;
  logic         [        BANK_TAP_W-1:0]                 cir_rd_tap;
  logic         [         CIR_LANES-1:0]                 lane_rd_ready;
  logic signed  [         CIR_LANES-1:0][     CIR_W-1:0] lane_rd_re;
  logic signed  [         CIR_LANES-1:0][     CIR_W-1:0] lane_rd_im;
  logic         [        CIR_LANE_W-1:0]                 cir_rd_lane_r;
  logic                                                  cir_rd_ready;
  logic signed  [             CIR_W-1:0]                 cir_rd_re;
  logic signed  [             CIR_W-1:0]                 cir_rd_im;
  logic                                                  taps_start;
  logic                                                  taps_busy;
  logic                                                  taps_done;
  logic         [        BANK_TAP_W-1:0]                 taps_window;

  // Estimate outputs
  logic                                                  est_done_r;
  logic         [            PEAK_W-1:0]                 peak_r;
  logic         [        BANK_TAP_W-1:0]                 peak_tap_r;
  logic                                                  cir_out_r;
  logic         [            RAKE_W-1:0]                 cir_out_tap_r;

  // Preamble groups of the bank, one beat a cycle in tap order, registered on entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      bank_valid_r <= 1'b0;
    end else begin
      bank_valid_r <= i_bank_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    result_r <= i_bank_result;
  end

  assign beat = bank_valid_r && result_r.kind == BANK_PREAMBLE;
  assign group_first = beat && result_r.tap == '0;
  assign group_last = beat && result_r.last;

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (i_lock) state_nxt = ST_PLACE;
      ST_PLACE:  if (placed) state_nxt = ST_CFO;
      ST_CFO:    if (pairs_r == ALL_GROUPS && cfo_idle) state_nxt = ST_SELECT;
      ST_SELECT: if (cfo_done) state_nxt = ST_NORM;
      ST_NORM:   if (norm_fits) state_nxt = ST_ANGLE;
      ST_ANGLE:  if (cordic_done) state_nxt = ST_CIR;
      ST_CIR: begin
        if (cir_count_r == cir_symbols_r && !beat_valid_r) begin
          state_nxt = ST_DRAIN;
        end else if (refine_now) begin
          state_nxt = ST_R_NORM;
        end
      end
      ST_R_NORM:  if (wn_loaded_r && wn_fits) state_nxt = ST_R_ANGLE;
      ST_R_ANGLE: if (cordic_done) state_nxt = ST_R_SCALE;
      ST_R_SCALE: if (scale_done) state_nxt = ST_R_PHASE;
      ST_R_PHASE: if (span_wait_r == 2'd2) state_nxt = ST_R_TRIG;
      ST_R_TRIG:  if (cordic_done) state_nxt = ST_CIR;
      ST_DRAIN:  if (cir_idle_late_r && !cordic_busy) state_nxt = ST_TAPS;
      ST_TAPS:   if (taps_done) state_nxt = ST_SWITCH;
      ST_SWITCH: if (switched) state_nxt = ST_CATCH;
      ST_CATCH:  if (phase_symbol_r == o_rake_symbol) state_nxt = ST_TRACK;
      ST_TRACK:  ;
      default:   ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Latch the settings at lock. The CIR takes at most the stored symbols.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_lock) begin
      cir_symbols_r  <= (i_cir_symbols > STORED) ? STORED : i_cir_symbols;
      half_r         <= ((i_cir_symbols > STORED) ? STORED : i_cir_symbols) >> 1;
      fp_threshold_r <= i_fp_threshold;
    end
  end

  always_ff @(posedge i_clk) begin
    half_less_r <= half_r - 1'b1;
    half_more_r <= half_r + 1'b1;
  end

  // Grid of the preamble engine: first symbol, rake window, steps and stop
  al_rx_chest_grid u_grid (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_lock        (state_r == ST_IDLE && i_lock),
      .i_lock_hyp    (i_lock_hyp),
      .i_lock_symbol (i_lock_symbol),
      .i_code_index  (i_code_index),
      .i_word_valid  (i_word_valid),
      .i_word_index  (i_word_index),
      .i_group_first (group_first),
      .i_group_symbol(result_r.symbol),
      .i_place       (state_r == ST_PLACE),
      .o_placed      (placed),
      .i_switch      (state_r == ST_SWITCH),
      .i_window      (taps_window),
      .o_switched    (switched),
      .i_tracking    (state_r == ST_TRACK),
      .i_step_valid  (i_step_valid),
      .i_step_late   (i_step_late),
      .i_stop        (i_grid_stop),
      .o_pre_start   (o_pre_start),
      .o_pre_base    (o_pre_base),
      .o_pre_wide    (o_pre_wide),
      .o_pre_code    (o_pre_code),
      .o_pre_stop    (o_pre_stop),
      .o_cur_base    (cur_base),
      .o_rake_symbol (o_rake_symbol),
      .o_rake_base   (o_rake_base)
  );

  // Count the estimate symbols and keep the first one's number
  assign cfo_valid = beat && state_r == ST_CFO && pairs_r != ALL_GROUPS;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_PLACE) begin
      pairs_r <= '0;
    end else if (cfo_valid && group_last) begin
      pairs_r <= pairs_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfo_valid && group_first && pairs_r == '0) begin
      cfo_first_symbol_r <= result_r.symbol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_first) begin
      last_symbol_r <= result_r.symbol;
    end
  end

  // Products of successive symbols on the path's taps, the first symbol only stored
  assign cfo_select = state_r == ST_CFO && state_nxt == ST_SELECT;

  al_rx_chest_cfo #(
      .FIRST_TAP(CFO_FIRST_TAP),
      .TAPS     (CFO_TAPS),
      .PAIRS    (CFO_PAIRS)
  ) u_cfo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_clear     (state_r == ST_PLACE),
      .i_valid     (cfo_valid),
      .i_tap       (result_r.tap),
      .i_re        (result_r.re),
      .i_im        (result_r.im),
      .i_store_only(pairs_r == '0),
      .i_select    (cfo_select),
      .o_done      (cfo_done),
      .o_chosen    (cfo_chosen),
      .o_z_re      (z_re),
      .o_z_im      (z_im),
      .o_idle      (cfo_idle)
  );

  // Keep every estimate symbol's correlations, the last 16 of them surviving
  al_rx_chest_store #(
      .SLOTS(STORE_SLOTS),
      .LANES(CIR_LANES)
  ) u_store (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(cfo_valid),
      .i_wr_slot (SLOT_W'(pairs_r)),
      .i_wr_tap  (result_r.tap),
      .i_wr_re   (result_r.re),
      .i_wr_im   (result_r.im),
      .i_rd_valid(replay_issue),
      .i_rd_slot (replay_slot_r),
      .i_rd_row  (replay_row_r),
      .o_rd_re   (stored_re),
      .o_rd_im   (stored_im)
  );

  // Halve the sum until it fits the CORDIC, judging each value as it is registered
  function automatic logic z_fits(logic signed [Z_W-1:0] re, logic signed [Z_W-1:0] im);
    return re < Z_W'(XY_LIMIT) && re >= -Z_W'(XY_LIMIT) && im < Z_W'(XY_LIMIT) && im >= -Z_W'(XY_LIMIT);
  endfunction

  assign norm_fits = norm_fits_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SELECT) begin
      norm_re_r   <= z_re;
      norm_im_r   <= z_im;
      norm_fits_r <= z_fits(z_re, z_im);
    end else if (state_r == ST_NORM && !norm_fits) begin
      norm_re_r   <= norm_re_r >>> 1;
      norm_im_r   <= norm_im_r >>> 1;
      norm_fits_r <= z_fits(norm_re_r >>> 1, norm_im_r >>> 1);
    end
  end

  // Angle of the sum, then the phasor of every CIR symbol after the first
  always_comb begin
    cordic_start  = 1'b0;
    cordic_vector = 1'b0;
    cordic_x      = UNIT_X;
    cordic_y      = '0;
    cordic_angle  = phase_r + cfo_r;
    if (state_r == ST_NORM && norm_fits) begin
      cordic_start  = 1'b1;
      cordic_vector = 1'b1;
      cordic_x      = XY_W'(norm_re_r);
      cordic_y      = XY_W'(norm_im_r);
    end else if (state_r == ST_CIR && cir_valid && beat_first && phasor_next_r) begin
      cordic_start = 1'b1;
    end else if (state_r == ST_R_NORM && wn_loaded_r && wn_fits) begin
      cordic_start  = 1'b1;
      cordic_vector = 1'b1;
      cordic_x      = XY_W'(wn_re_r);
      cordic_y      = XY_W'(wn_im_r);
    end else if (state_r == ST_R_TRIG && !cordic_started_r) begin
      cordic_start = 1'b1;
      cordic_angle = centre_r;
    end
  end

  al_rx_chest_cordic #(
      .XY_W(XY_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_abort (i_abort),
      .i_start (cordic_start),
      .i_vector(cordic_vector),
      .i_x     (cordic_x),
      .i_y     (cordic_y),
      .i_angle (cordic_angle),
      .o_busy  (cordic_busy),
      .o_done  (cordic_done),
      .o_x     (cordic_x_out),
      .o_y     (cordic_y_out),
      .o_angle (cordic_angle_out)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ANGLE && cordic_done) begin
      cfo_r <= (norm_re_r == '0 && norm_im_r == '0) ? '0 : cordic_angle_out;
    end else if (state_r == ST_R_TRIG && !cordic_started_r) begin
      cfo_r <= cfo_fine_r;
    end
  end

  // Read the stored symbols back, oldest first, a row of four taps a cycle. Reads stop at the first
  // half while the offset is refined.
  assign replay_issue = state_r == ST_CIR && replay_count_r != cir_symbols_r && replay_gap_r == '0
      && !(refine && replay_count_r == half_r && !refined_r);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ANGLE) begin
      replay_count_r <= '0;
      replay_row_r <= '0;
      replay_slot_r <= SLOT_W'(ACQ_SYMBOLS_W'(CFO_GROUPS) - cir_symbols_r);
      replay_symbol_r <= cfo_first_symbol_r + BANK_SYMBOL_W'(ACQ_SYMBOLS_W'(CFO_GROUPS) - cir_symbols_r);
      replay_gap_r <= '0;
    end else if (replay_issue) begin
      replay_row_r <= replay_row_r + 1'b1;
      if (replay_row_r == LAST_ROW) begin
        replay_count_r  <= replay_count_r + 1'b1;
        replay_slot_r   <= replay_slot_r + 1'b1;
        replay_symbol_r <= replay_symbol_r + 1'b1;
        replay_gap_r    <= GAP_W'(REPLAY_GAP);
      end
    end else if (replay_gap_r != '0) begin
      replay_gap_r <= replay_gap_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= replay_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_row_r <= replay_row_r;
    beat_symbol_r <= replay_symbol_r;
  end

  assign beat_first = beat_row_r == '0;
  assign beat_last  = beat_row_r == LAST_ROW;

  // Count the CIR symbols
  assign cir_valid  = beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ANGLE) begin
      cir_count_r <= '0;
    end else if (cir_valid && beat_last) begin
      cir_count_r <= cir_count_r + 1'b1;
    end
  end

  // Phase and phasor of each CIR symbol, and the catch-up to the first rake symbol
  always_ff @(posedge i_clk) begin
    if (state_r == ST_ANGLE) begin
      phase_r    <= '0;
      cos_next_r <= TRIG_ONE;
      sin_next_r <= '0;
    end else if (cir_valid && beat_first) begin
      phase_r <= phase_r + cfo_r;
    end else if (state_r == ST_CATCH && phase_symbol_r != o_rake_symbol) begin
      phase_r <= phase_r + cfo_r;
    end else if (state_r == ST_R_TRIG && !cordic_started_r) begin
      phase_r <= centre_r;
    end
    if ((state_r == ST_CIR || state_r == ST_R_TRIG) && cordic_done) begin
      cos_next_r <= TRIG_W'((cordic_x_out + TRIG_HALF) >>> TRIG_DROP);
      sin_next_r <= TRIG_W'((cordic_y_out + TRIG_HALF) >>> TRIG_DROP);
    end
    if (cir_valid && beat_first) begin
      cos_cur_r <= cos_next_r;
      sin_cur_r <= sin_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cir_valid && beat_first) begin
      phase_symbol_r <= beat_symbol_r + 1'b1;
      if (cir_count_r == '0) begin
        phase_origin_r <= beat_symbol_r;
      end
    end else if (state_r == ST_CATCH && phase_symbol_r != o_rake_symbol) begin
      phase_symbol_r <= phase_symbol_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r != ST_CIR && state_r != ST_R_TRIG) begin
      cordic_started_r <= 1'b0;
    end else if (cordic_start) begin
      cordic_started_r <= 1'b1;
    end else if (cordic_done) begin
      cordic_started_r <= 1'b0;
    end
  end

  // A symbol after the current one takes a phasor, unless it is the last or the refinement
  // forms it. The count moves at a symbol's last beat, before the replay gap ends.
  always_ff @(posedge i_clk) begin
    phasor_next_r <= cir_count_r != cir_symbols_r - 1'b1 && !(refine && cir_count_r == half_r - 1'b1);
  end

  // Refine the offset once the first half is in, from each symbol against the sum before it,
  // on the chosen taps. The angle of that sum is the residual step times the mean lag (half + 1) / 3.
  assign refine = half_r >= HALF_W'(2);
  assign measure = refine && cir_count_r != '0 && cir_count_r < half_r;
  assign refine_now = state_r == ST_CIR && refine && cir_count_r == half_r && !refined_r && !beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ANGLE) begin
      refined_r <= 1'b0;
    end else if (refine_now) begin
      refined_r <= 1'b1;
    end
  end

  function automatic logic w_fits(logic signed [W_W-1:0] re, logic signed [W_W-1:0] im);
    return re < W_W'(XY_LIMIT) && re >= -W_W'(XY_LIMIT) && im < W_W'(XY_LIMIT) && im >= -W_W'(XY_LIMIT);
  endfunction

  assign wn_fits = wn_fits_r;

  // Add the lanes' sums, the low halves in one cycle and the high halves with their carries in the
  // next, so the whole sum is ready two cycles after the accumulation is idle
  always_comb begin
    w_low_re = '0;
    w_low_im = '0;
    for (int p = 0; p < CIR_LANES; p++) begin
      w_low_re = w_low_re + (W_LOW_W + CIR_LANE_W)'(lane_w_re[p][W_LOW_W-1:0]);
      w_low_im = w_low_im + (W_LOW_W + CIR_LANE_W)'(lane_w_im[p][W_LOW_W-1:0]);
    end
    w_high_re = W_HIGH_W'(w_low_re_r[W_LOW_W+CIR_LANE_W-1:W_LOW_W]);
    w_high_im = W_HIGH_W'(w_low_im_r[W_LOW_W+CIR_LANE_W-1:W_LOW_W]);
    for (int p = 0; p < CIR_LANES; p++) begin
      w_high_re = w_high_re + w_high_re_r[p];
      w_high_im = w_high_im + w_high_im_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    w_low_re_r <= w_low_re;
    w_low_im_r <= w_low_im;
    for (int p = 0; p < CIR_LANES; p++) begin
      w_high_re_r[p] <= lane_w_re[p][W_W-1:W_LOW_W];
      w_high_im_r[p] <= lane_w_im[p][W_W-1:W_LOW_W];
    end
    w_re_r <= {w_high_re, w_low_re_r[W_LOW_W-1:0]};
    w_im_r <= {w_high_im, w_low_im_r[W_LOW_W-1:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cir_idle_r      <= 1'b0;
      cir_idle_late_r <= 1'b0;
    end else begin
      cir_idle_r      <= &cir_idle;
      cir_idle_late_r <= cir_idle_r && &cir_idle;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r != ST_R_NORM) begin
      wn_loaded_r <= 1'b0;
    end else if (!wn_loaded_r) begin
      wn_loaded_r <= cir_idle_late_r;
      wn_re_r <= w_re_r;
      wn_im_r <= w_im_r;
      wn_fits_r <= w_fits(w_re_r, w_im_r);
    end else if (!wn_fits) begin
      wn_re_r   <= wn_re_r >>> 1;
      wn_im_r   <= wn_im_r >>> 1;
      wn_fits_r <= w_fits(wn_re_r >>> 1, wn_im_r >>> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_R_ANGLE && cordic_done) begin
      w_angle_negative_r <= angle_now[ANGLE_W-1];
    end
  end

  // Residual step 3 angle / (half + 1), rounded
  assign scale_start = state_r == ST_R_ANGLE && cordic_done;
  assign scale_num = (SCALE_NUM_W'(w_angle_abs) << 1) + (SCALE_NUM_W'(w_angle_abs) << 2)
      + SCALE_NUM_W'(half_r) + 1'b1;

  assign angle_now = (wn_re_r == '0 && wn_im_r == '0) ? '0 : cordic_angle_out;
  assign w_angle_abs = angle_now[ANGLE_W-1] ? ANGLE_W'(-angle_now) : ANGLE_W'(angle_now);

  al_rx_chest_divider #(
      .NUM_W(SCALE_NUM_W),
      .DEN_W(SCALE_DEN_W),
      .QUO_W(SCALE_Q_W)
  ) u_scale (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (scale_start),
      .i_num      (scale_num),
      .i_den      ((SCALE_DEN_W'(half_r) + 1'b1) << 1),
      .o_busy     (scale_busy),
      .o_done     (scale_done),
      .o_quotient (scale_quotient),
      .o_saturated(scale_saturated)
  );

  // New step, and the phase of the next symbol taken from the first half's centre (half - 1) / 2.
  // Both products take two cycles, and the sum is registered before the CORDIC takes it.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_R_SCALE && scale_done) begin
      cfo_fine_r <= cfo_r + (w_angle_negative_r ? -ANGLE_W'(scale_quotient) : ANGLE_W'(scale_quotient));
    end
  end

  al_rx_mul_split #(
      .A_W    (ANGLE_W),
      .B_W    (HALF_W + 1),
      .B_LOW_W(0)
  ) u_span_old (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (cfo_r),
      .i_b      ({1'b0, half_less_r}),
      .o_product(span_old)
  );

  al_rx_mul_split #(
      .A_W    (ANGLE_W),
      .B_W    (HALF_W + 1),
      .B_LOW_W(0)
  ) u_span_new (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (cfo_fine_r),
      .i_b      ({1'b0, half_more_r}),
      .o_product(span_new)
  );

  always_ff @(posedge i_clk) begin
    if (state_r != ST_R_PHASE) begin
      span_wait_r <= '0;
    end else begin
      span_wait_r <= span_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_R_PHASE && span_wait_r == 2'd2) begin
      centre_r <= ANGLE_W'((span_old + span_new) >>> 1);
    end
  end

  // Accumulate the derotated symbols, even taps in one unit and odd taps in the other
  for (genvar p = 0; p < CIR_LANES; p++) begin : g_lane
    for (genvar i = 0; i < LANE_SPAN; i++) begin : g_chosen
      assign lane_chosen[p][i] = cfo_chosen[CIR_LANES*i+p];
    end

    al_rx_chest_cir #(
        .TRIG_W       (TRIG_W),
        .TRIG_FRAC    (TRIG_FRAC),
        .CIR_W        (CIR_W),
        .TERM_SHIFT   (TERM_SHIFT),
        .TAPS         (LANE_TAPS),
        .MEASURE_FIRST(LANE_FIRST),
        .MEASURE_TAPS (LANE_SPAN)
    ) u_cir (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_abort        (i_abort),
        .i_valid        (cir_valid),
        .i_tap          (beat_row_r),
        .i_re           (stored_re[p]),
        .i_im           (stored_im[p]),
        .i_first_symbol (cir_count_r == '0),
        .i_last_symbol  (cir_count_r == cir_symbols_r - 1'b1),
        .i_cos          (cos_cur_r),
        .i_sin          (sin_cur_r),
        .i_measure      (measure),
        .i_measure_mask (lane_chosen[p]),
        .i_measure_clear(state_r == ST_ANGLE),
        .o_w_re         (lane_w_re[p]),
        .o_w_im         (lane_w_im[p]),
        .o_max          (lane_max[p]),
        .o_max_tap      (lane_max_row[p]),
        .o_idle         (cir_idle[p]),
        .i_rd_valid     (cir_rd_valid && cir_rd_tap[CIR_LANE_W-1:0] == CIR_LANE_W'(p)),
        .i_rd_tap       (cir_rd_tap[BANK_TAP_W-1:CIR_LANE_W]),
        .o_rd_valid     (lane_rd_ready[p]),
        .o_rd_re        (lane_rd_re[p]),
        .o_rd_im        (lane_rd_im[p])
    );
  end

  // Strongest tap of the four lanes in two registered rounds, the earliest on equal magnitudes
  function automatic logic later_wins(logic [CIR_W-1:0] mag_a, logic [BANK_TAP_W-1:0] tap_a,
                                      logic [CIR_W-1:0] mag_b, logic [BANK_TAP_W-1:0] tap_b);
    return mag_b > mag_a || (mag_b == mag_a && tap_b < tap_a);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      if (later_wins(
              lane_max[2*h],
              {
                lane_max_row[2*h], CIR_LANE_W'(2 * h)
              },
              lane_max[2*h+1],
              {
                lane_max_row[2*h+1], CIR_LANE_W'(2 * h + 1)
              }
          )) begin
        half_max_r[h]     <= lane_max[2*h+1];
        half_max_tap_r[h] <= {lane_max_row[2*h+1], CIR_LANE_W'(2 * h + 1)};
      end else begin
        half_max_r[h]     <= lane_max[2*h];
        half_max_tap_r[h] <= {lane_max_row[2*h], CIR_LANE_W'(2 * h)};
      end
    end
    if (later_wins(half_max_r[0], half_max_tap_r[0], half_max_r[1], half_max_tap_r[1])) begin
      cir_max_r     <= half_max_r[1];
      cir_max_tap_r <= half_max_tap_r[1];
    end else begin
      cir_max_r     <= half_max_r[0];
      cir_max_tap_r <= half_max_tap_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (cir_rd_valid) begin
      cir_rd_lane_r <= cir_rd_tap[CIR_LANE_W-1:0];
    end
  end

  assign cir_rd_ready = |lane_rd_ready;
  assign cir_rd_re = lane_rd_re[cir_rd_lane_r];
  assign cir_rd_im = lane_rd_im[cir_rd_lane_r];

  // First path, rake window and timing gain
  assign taps_start = state_r == ST_DRAIN && cir_idle_late_r && !cordic_busy;

  al_rx_chest_taps #(
      .CIR_W    (CIR_W),
      .H_W      (H_W),
      .RAKE_LEAD(RAKE_LEAD),
      .FP_SPAN  (FP_SPAN),
      .FRAC_W   (FRAC_W),
      .GAIN_W   (TIMING_GAIN_W)
  ) u_taps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_start       (taps_start),
      .i_max         (cir_max_r),
      .i_max_tap     (cir_max_tap_r),
      .i_fp_threshold(fp_threshold_r),
      .o_rd_valid    (cir_rd_valid),
      .o_rd_tap      (cir_rd_tap),
      .i_rd_valid    (cir_rd_ready),
      .i_rd_re       (cir_rd_re),
      .i_rd_im       (cir_rd_im),
      .o_busy        (taps_busy),
      .o_done        (taps_done),
      .o_fp_tap      (o_fp_tap),
      .o_fp_frac     (o_fp_frac),
      .o_fp_mag      (o_fp_peak),
      .o_window      (taps_window),
      .o_fp_rake     (o_fp_rake),
      .o_rake_h_re   (o_rake_h_re),
      .o_rake_h_im   (o_rake_h_im),
      .o_rake_d_re   (o_rake_d_re),
      .o_rake_d_im   (o_rake_d_im),
      .o_gain        (o_gain)
  );

  always_ff @(posedge i_clk) begin
    if (taps_start) begin
      peak_r     <= PEAK_W'(cir_max_r);
      peak_tap_r <= cir_max_tap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      est_done_r <= 1'b0;
    end else begin
      est_done_r <= state_r == ST_CATCH && state_nxt == ST_TRACK;
    end
  end

  // Stream the rake taps once after the estimate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cir_out_r <= 1'b0;
    end else if (est_done_r) begin
      cir_out_r <= 1'b1;
    end else if (cir_out_tap_r == RAKE_W'(RAKE_TAPS - 1)) begin
      cir_out_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (est_done_r) begin
      cir_out_tap_r <= '0;
    end else if (cir_out_r) begin
      cir_out_tap_r <= cir_out_tap_r + 1'b1;
    end
  end

  assign o_cir_valid = cir_out_r;
  assign o_cir_tap = cir_out_tap_r;
  assign o_cir_re = CIR_STREAM_W'($signed(o_rake_h_re[cir_out_tap_r]));
  assign o_cir_im = CIR_STREAM_W'($signed(o_rake_h_im[cir_out_tap_r]));

  // Outputs
  assign o_est_valid = state_r == ST_TRACK;
  assign o_est_done = est_done_r;
  assign o_cfo = cfo_r;
  assign o_phase_symbol = phase_origin_r;
  assign o_rake_phase = phase_r;
  assign o_window = taps_window;
  assign o_peak = peak_r;
  assign o_peak_tap = peak_tap_r;

`ifndef SYNTHESIS
  // Lock comes only to an idle unit, and CIR lengths are not zero
  a_lock_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lock |-> state_r == ST_IDLE || i_abort);
  a_cir_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_IDLE && i_lock |-> i_cir_symbols != '0);

  // Estimate symbols follow one another, and the CIR symbols are the last of them
  a_symbol_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cfo_valid && group_first && pairs_r != '0 |-> result_r.symbol == last_symbol_r + 1'b1);
  a_replay_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cir_valid && beat_last && cir_count_r == cir_symbols_r - 1'b1
                   |-> beat_symbol_r == cfo_first_symbol_r + BANK_SYMBOL_W'(CFO_GROUPS - 1));

  // Replayed beats come only while the CIR is formed, and each phasor is ready before its symbol
  a_replay_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cir_valid |-> state_r == ST_CIR);

  // The refinement's quotient never saturates
  a_scale_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) scale_done |-> !scale_saturated);
  a_scale_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scale_start |-> !scale_busy);
  a_phasor_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cir_valid && beat_first |-> phasor_next_r
                   == (cir_count_r != cir_symbols_r - 1'b1 && !(refine && cir_count_r == half_r - 1'b1)));
  a_phasor_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cir_valid && beat_first |-> !cordic_started_r && !cordic_busy);

  // The engine's symbols start where the grid says
  a_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   group_first && state_r != ST_IDLE && state_r != ST_PLACE |-> result_r.start == cur_base);

  // Each fit flag judges the value it was registered with
  a_norm_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_NORM |-> norm_fits_r == z_fits(
      norm_re_r, norm_im_r
  ));
  a_wn_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_R_NORM && wn_loaded_r |-> wn_fits_r == w_fits(
      wn_re_r, wn_im_r
  ));

  // The centre phase is the whole sum of both products
  a_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_R_TRIG && !cordic_started_r
                   |-> centre_r == ANGLE_W'(((SPAN_W'(cfo_r) * SPAN_W'(half_less_r))
                                             + (SPAN_W'(cfo_fine_r) * SPAN_W'(half_more_r))) >>> 1));

  // The split sum of the lanes' measures is whole once the lanes have been idle for two cycles
  a_w_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_R_NORM && cir_idle_late_r
                   |-> w_re_r == lane_w_re[0] + lane_w_re[1] + lane_w_re[2] + lane_w_re[3]
                   && w_im_r == lane_w_im[0] + lane_w_im[1] + lane_w_im[2] + lane_w_im[3]);

  // The taps unit is started once per estimate
  a_taps_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taps_start |-> !taps_busy);
`endif

endmodule
