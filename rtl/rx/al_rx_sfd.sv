// Rake tracking, SFD search and RMARKER time

module al_rx_sfd
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int H_W           = 12,
    localparam int D_W           = H_W + 1,
    localparam int ANGLE_W       = 16,
    localparam int FRAC_W        = 6,
    localparam int TIMING_GAIN_W = 16,
    localparam int PEAK_W        = 16,
    localparam int RAKE_W        = $clog2(RAKE_TAPS),
    localparam int SPAN_W        = $clog2(RAKE_TAPS + 2),
    localparam int TIMING_W      = 16,
    localparam int DRIFT_W       = 24,
    localparam int CIR_STREAM_W  = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window settings and the time of window sample 0
    input logic [SFD_SYMBOLS-1:0] i_sfd_pol,
    input logic [THRESHOLD_W-1:0] i_fp_threshold,
    input logic [    NOISE_W-1:0] i_noise_multiple,
    input logic [     TIME_W-1:0] i_origin_time,

    // Estimate of the channel unit
    input logic                                      i_est_done,
    input logic signed [       ANGLE_W-1:0]          i_cfo,
    input logic        [ BANK_SYMBOL_W-1:0]          i_rake_symbol,
    input logic signed [       ANGLE_W-1:0]          i_rake_phase,
    input logic        [SAMPLE_INDEX_W-1:0]          i_rake_base,
    input logic        [    BANK_TAP_W-1:0]          i_window,
    input logic        [     RAKE_TAPS-1:0][H_W-1:0] i_rake_h_re,
    input logic        [     RAKE_TAPS-1:0][H_W-1:0] i_rake_h_im,
    input logic        [     RAKE_TAPS-1:0][D_W-1:0] i_rake_d_re,
    input logic        [     RAKE_TAPS-1:0][D_W-1:0] i_rake_d_im,
    input logic        [ TIMING_GAIN_W-1:0]          i_gain,

    // Bank results
    input logic         i_bank_valid,
    input bank_result_t i_bank_result,

    // Grid steps and stop for the channel unit
    output logic o_step_valid,
    output logic o_step_late,
    output logic o_grid_stop,

    // Events for the window control
    output logic                              o_sfd,
    output logic        [         TIME_W-1:0] o_sfd_arrival,
    output logic        [     BANK_TAP_W-1:0] o_sfd_fp_index,
    output logic        [         PEAK_W-1:0] o_sfd_peak,
    output logic signed [CARRIER_PHASE_W-1:0] o_sfd_cfo,
    output logic                              o_lost,

    // Candidate start of PHR symbol 0 for every symbol that may end the SFD
    output logic                      o_cand_valid,
    output logic [SAMPLE_INDEX_W-1:0] o_cand_start,

    // Tracking state at the SFD for the demodulator
    output logic        [SAMPLE_INDEX_W-1:0] o_sfd_start,
    output logic        [        RAKE_W-1:0] o_sfd_fp_rake,
    output logic signed [       ANGLE_W-1:0] o_sfd_phase,
    output logic signed [      TIMING_W-1:0] o_sfd_timing,
    output logic signed [       DRIFT_W-1:0] o_sfd_drift,

    // Rake weights at every load, the last one after the SFD flagged final
    output logic                           o_cir_valid,
    output logic                           o_cir_final,
    output logic        [      RAKE_W-1:0] o_cir_tap,
    output logic signed [CIR_STREAM_W-1:0] o_cir_re,
    output logic signed [CIR_STREAM_W-1:0] o_cir_im
);

  // Fixed-point formats
  localparam int PHASE_ACC_W = 24;
  localparam int DETECT_FRAC = 12;
  localparam int TAU_W = 32;
  localparam int OFFSET_W = 16;
  localparam int RATIO_W = 14;
  localparam int SCALED_W = RATIO_W + TIMING_GAIN_W;
  localparam int RATIO_LOW_W = RATIO_W / 2;
  localparam int DETECT_W = DETECT_FRAC + 4;
  localparam int SUM_OFFSET_W = 18;
  localparam int WINDOW_COUNT_W = 12;
  localparam int POWER_W = 2 * H_W + 1 + RAKE_W;
  localparam int SHIFT_W = 5;

  // Rake and CORDIC widths
  localparam int Y_W = D_W + BANK_ACC_W + 1 + RAKE_W + 1;
  localparam int XY_W = 20;
  localparam int CORDIC_OUT_W = XY_W + 2;
  localparam int MAG_W = Y_W + 1;

  // Soft values for the pattern, scaled to the first rake symbol's normalisation
  localparam int SYMBOL_SOFT_W = 24;
  localparam int NORM_W = $clog2(Y_W);
  localparam int SHIFT_SPAN_W = CORDIC_OUT_W + Y_W;
  localparam int SOFT_LIMIT = (1 << (SYMBOL_SOFT_W - 1)) - 1;

  localparam logic signed [Y_W-1:0] Y_LIMIT = Y_W'(1 << (XY_W - 3));
  localparam logic signed [Y_W-1:0] XY_MAX = Y_W'((1 << (XY_W - 1)) - 1);
  localparam logic [SCALED_W-1:0] DETECT_LIMIT = SCALED_W'(2 << DETECT_FRAC);
  localparam int CFO_DROP = PHASE_ACC_W - CARRIER_PHASE_W;
  localparam logic signed [PHASE_ACC_W-1:0] CFO_HALF = PHASE_ACC_W'(1 << (CFO_DROP - 1));

  typedef enum logic [4:0] {
    SQ_IDLE      = 5'd0,
    SQ_WAIT      = 5'd1,
    SQ_NORM      = 5'd2,
    SQ_VECTOR    = 5'd3,
    SQ_ROTATE    = 5'd4,
    SQ_DIVIDE    = 5'd5,
    SQ_PROJECT   = 5'd6,
    SQ_SCALE     = 5'd7,
    SQ_DETECT    = 5'd8,
    SQ_ERROR     = 5'd9,
    SQ_LOOPS     = 5'd10,
    SQ_TARGET    = 5'd11,
    SQ_CORRELATE = 5'd12,
    SQ_DECIDE    = 5'd13,
    SQ_FINAL     = 5'd14,
    SQ_TIME      = 5'd15,
    SQ_UNITS     = 5'd16,
    SQ_LOW       = 5'd17,
    SQ_REPORT    = 5'd18,
    SQ_DONE      = 5'd19
  } seq_e;

  seq_e                                      seq_r;
  seq_e                                      seq_nxt;
  logic                                      start;
  logic        [ BANK_SYMBOL_W-1:0]          rake_symbol_r;

  // Rake sums of the symbol in hand
  logic                                      accept;
  logic                                      rake_valid;
  logic signed [           Y_W-1:0]          rake_y_re;
  logic signed [           Y_W-1:0]          rake_y_im;
  logic signed [           Y_W-1:0]          rake_yd_re;
  logic signed [           Y_W-1:0]          rake_yd_im;
  logic        [ BANK_SYMBOL_W-1:0]          rake_symbol;
  logic        [SAMPLE_INDEX_W-1:0]          rake_start;
  logic signed [           Y_W-1:0]          y_re_r;
  logic signed [           Y_W-1:0]          y_im_r;
  logic signed [           Y_W-1:0]          yd_re_r;
  logic signed [           Y_W-1:0]          yd_im_r;
  logic        [           Y_W-1:0]          y_abs_re_r;
  logic        [           Y_W-1:0]          y_abs_im_r;
  logic        [         MAG_W-1:0]          y_mag_r;
  logic        [ TIMING_GAIN_W-1:0]          gain_r;
  logic        [    BANK_TAP_W-1:0]          window_r;
  logic        [SAMPLE_INDEX_W-1:0]          start_r;
  logic                                      norm_fits;

  // CORDIC, the angle of y and then y_d turned by minus that angle
  logic                                      cordic_start;
  logic                                      cordic_vector;
  logic signed [          XY_W-1:0]          cordic_x;
  logic signed [          XY_W-1:0]          cordic_y;
  logic signed [       ANGLE_W-1:0]          cordic_angle;
  logic                                      cordic_busy;
  logic                                      cordic_done;
  logic signed [  CORDIC_OUT_W-1:0]          cordic_x_out;
  logic signed [  CORDIC_OUT_W-1:0]          unused_cordic_y;
  logic signed [       ANGLE_W-1:0]          cordic_angle_out;
  logic signed [       ANGLE_W-1:0]          y_angle_r;
  logic                                      angle_ready_r;
  logic        [  CORDIC_OUT_W-1:0]          y_gain_r;
  logic                                      projection_negative_r;
  logic        [  CORDIC_OUT_W-1:0]          projection_size;

  // Ratio of the projection to |y| and the timing detector
  logic                                      div_start;
  logic                                      div_busy;
  logic                                      div_done;
  logic        [       RATIO_W-1:0]          div_quotient;
  logic                                      div_saturated;
  logic        [       RATIO_W-1:0]          ratio_r;
  logic                                      ratio_saturated_r;
  logic        [      SCALED_W-1:0]          scaled_r;
  logic        [      SCALED_W-1:0]          scale_low_r;
  logic        [      SCALED_W-1:0]          scale_high_r;
  logic signed [      DETECT_W-1:0]          detect;

  // Loops
  logic                                      sum_phase_valid;
  logic signed [       ANGLE_W-1:0]          sum_phase;
  logic                                      positive;
  logic signed [  SUM_OFFSET_W-1:0]          symbol_offset;
  logic signed [         TAU_W-1:0]          tau;
  logic signed [      OFFSET_W-1:0]          planned;
  logic signed [       ANGLE_W-1:0]          unused_step;
  logic signed [   PHASE_ACC_W-1:0]          phase_acc;
  logic signed [   PHASE_ACC_W-1:0]          step_acc;
  logic                                      cand_valid;
  logic        [SAMPLE_INDEX_W-1:0]          cand_start;

  // Window accumulation and its weights
  logic        [     RAKE_TAPS-1:0][H_W-1:0] weight_h_re;
  logic        [     RAKE_TAPS-1:0][H_W-1:0] weight_h_im;
  logic        [     RAKE_TAPS-1:0][D_W-1:0] weight_d_re;
  logic        [     RAKE_TAPS-1:0][D_W-1:0] weight_d_im;
  logic        [ TIMING_GAIN_W-1:0]          weight_gain;
  logic        [ TIMING_GAIN_W-1:0]          group_gain_r;
  logic                                      group_open_r;
  logic                                      reloading;
  logic                                      reference_valid;
  logic        [       POWER_W-1:0]          reference_power;
  logic        [       SHIFT_W-1:0]          reference_shift;
  logic                                      final_done;
  logic        [        RAKE_W-1:0]          final_fp_rake;
  logic signed [        FRAC_W-1:0]          final_fp_frac;
  logic        [        PEAK_W-1:0]          final_fp_peak;
  logic signed [  SUM_OFFSET_W-1:0]          final_mean;
  logic        [WINDOW_COUNT_W-1:0]          window_count;
  logic        [WINDOW_COUNT_W-1:0]          unused_reloads;

  // Soft values
  logic        [        NORM_W-1:0]          norm_count_r;
  logic        [        NORM_W-1:0]          norm_ref_r;
  logic                                      norm_ref_valid_r;
  logic signed [  CORDIC_OUT_W-1:0]          projection_r;
  logic signed [  SHIFT_SPAN_W-1:0]          projection_wide;
  logic        [        NORM_W-1:0]          norm_reference;
  logic                                      shift_up_r;
  logic        [        NORM_W-1:0]          shift_size_r;
  logic signed [  SHIFT_SPAN_W-1:0]          soft_wide_r;
  logic signed [ SYMBOL_SOFT_W-1:0]          soft_value;
  logic signed [ SYMBOL_SOFT_W-1:0]          soft_value_r;

  // SFD pattern and lost preamble
  logic                                      corr_done;
  logic                                      match;
  logic                                      lost;
  logic                                      lost_ready;
  logic                                      lost_now;
  logic                                      coherent_valid;
  logic                                      coherent_judged;
  logic signed [               8:0]          coherent;
  logic                                      carry_on;

  // Reports
  logic                                      sfd_r;
  logic                                      lost_r;
  logic                                      grid_stop_r;
  logic        [        RAKE_W-1:0]          fp_rake_r;

  // Cheap magnitude from the parts' sizes, larger part plus half the smaller
  function automatic logic [MAG_W-1:0] magnitude(logic [Y_W-1:0] a, logic [Y_W-1:0] b);
    magnitude = (a > b) ? MAG_W'(a) + MAG_W'(b >> 1) : MAG_W'(b) + MAG_W'(a >> 1);
  endfunction

  // Size of a part, the negative limit included
  function automatic logic [Y_W-1:0] size_of(logic signed [Y_W-1:0] value);
    size_of = value[Y_W-1] ? Y_W'(-value) : Y_W'(value);
  endfunction

  // Clamp to the CORDIC input range
  function automatic logic signed [XY_W-1:0] clamp(logic signed [Y_W-1:0] value);
    if (value > XY_MAX) begin
      clamp = XY_W'(XY_MAX);
    end else if (value < -XY_MAX) begin
      clamp = -XY_W'(XY_MAX);
    end else begin
      clamp = XY_W'(value);
    end
  endfunction

  // Rake's view of a group
  logic         rake_accept;
  bank_result_t rake_result;

  assign start = seq_r == SQ_IDLE && i_est_done;

  // Rake groups from the first rake symbol on
  assign accept = i_bank_valid && i_bank_result.kind == BANK_PREAMBLE && $signed(
      i_bank_result.symbol - rake_symbol_r
  ) >= 0 && seq_r != SQ_IDLE && seq_r != SQ_DONE;

  // Renumber the window's taps from 0 for the rake. The taps beyond the window's ends go to the
  // window sum alone.
  always_comb begin
    rake_result = i_bank_result;
    rake_result.tap = i_bank_result.tap - 1'b1;
    rake_result.last = i_bank_result.tap == BANK_TAP_W'(RAKE_TAPS);
    rake_accept = accept && i_bank_result.tap != '0 && i_bank_result.tap <= BANK_TAP_W'(RAKE_TAPS);
  end

  al_rx_sfd_rake #(
      .H_W(H_W)
  ) u_rake (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_abort (i_abort),
      .i_h_re  (weight_h_re),
      .i_h_im  (weight_h_im),
      .i_d_re  (weight_d_re),
      .i_d_im  (weight_d_im),
      .i_valid (rake_accept),
      .i_result(rake_result),
      .o_valid (rake_valid),
      .o_y_re  (rake_y_re),
      .o_y_im  (rake_y_im),
      .o_yd_re (rake_yd_re),
      .o_yd_im (rake_yd_im),
      .o_symbol(rake_symbol),
      .o_start (rake_start)
  );

  // Window sum over every rake symbol, the weights in use and the final first path
  al_rx_sfd_window #(
      .H_W(H_W)
  ) u_window (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_fp_threshold  (i_fp_threshold),
      .i_noise_multiple(i_noise_multiple),
      .i_load          (start),
      .i_h_re          (i_rake_h_re),
      .i_h_im          (i_rake_h_im),
      .i_d_re          (i_rake_d_re),
      .i_d_im          (i_rake_d_im),
      .i_gain          (i_gain),
      .i_beat_valid    (accept),
      .i_beat_tap      (SPAN_W'(i_bank_result.tap)),
      .i_beat_re       (i_bank_result.re),
      .i_beat_im       (i_bank_result.im),
      .i_phase_valid   (sum_phase_valid),
      .i_phase         (sum_phase),
      .i_add           (seq_r == SQ_ERROR),
      .i_add_negative  (!positive),
      .i_add_offset    (symbol_offset),
      .i_final         (match),
      .o_h_re          (weight_h_re),
      .o_h_im          (weight_h_im),
      .o_d_re          (weight_d_re),
      .o_d_im          (weight_d_im),
      .o_gain          (weight_gain),
      .o_reloading     (reloading),
      .o_reference     (reference_valid),
      .o_power         (reference_power),
      .o_shift         (reference_shift),
      .o_cir_valid     (o_cir_valid),
      .o_cir_final     (o_cir_final),
      .o_cir_tap       (o_cir_tap),
      .o_cir_re        (o_cir_re),
      .o_cir_im        (o_cir_im),
      .o_final_done    (final_done),
      .o_fp_rake       (final_fp_rake),
      .o_fp_frac       (final_fp_frac),
      .o_fp_peak       (final_fp_peak),
      .o_mean_offset   (final_mean),
      .o_count         (window_count),
      .o_reloads       (unused_reloads)
  );

  // Take each symbol's gain with its weights, at the first beat of its group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      group_open_r <= 1'b0;
    end else if (rake_accept && rake_result.tap == '0) begin
      group_open_r <= 1'b1;
    end else if (rake_valid) begin
      group_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rake_accept && rake_result.tap == '0) begin
      group_gain_r <= weight_gain;
    end
  end

  // Next step of the symbol sequence
  assign carry_on = !lost_now && !match;

  always_comb begin
    seq_nxt = seq_r;
    case (seq_r)
      SQ_IDLE:      if (i_est_done) seq_nxt = SQ_WAIT;
      SQ_WAIT:      if (rake_valid) seq_nxt = SQ_NORM;
      SQ_NORM:      if (norm_fits) seq_nxt = SQ_VECTOR;
      SQ_VECTOR:    if (cordic_done) seq_nxt = SQ_ROTATE;
      SQ_ROTATE:    if (cordic_done) seq_nxt = SQ_DIVIDE;
      SQ_DIVIDE:    if (div_done) seq_nxt = SQ_PROJECT;
      SQ_PROJECT:   if (cordic_done) seq_nxt = SQ_SCALE;
      SQ_SCALE:     seq_nxt = SQ_DETECT;
      SQ_DETECT:    seq_nxt = SQ_ERROR;
      SQ_ERROR:     seq_nxt = SQ_LOOPS;
      SQ_LOOPS:     seq_nxt = SQ_TARGET;
      SQ_TARGET:    seq_nxt = SQ_CORRELATE;
      SQ_CORRELATE: if (corr_done && lost_ready) seq_nxt = SQ_DECIDE;
      SQ_DECIDE:    seq_nxt = lost_now ? SQ_DONE : (match ? SQ_FINAL : SQ_WAIT);
      SQ_FINAL:     if (final_done) seq_nxt = SQ_TIME;
      SQ_TIME:      seq_nxt = SQ_UNITS;
      SQ_UNITS:     seq_nxt = SQ_LOW;
      SQ_LOW:       seq_nxt = SQ_REPORT;
      SQ_REPORT:    seq_nxt = SQ_DONE;
      default:      ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      seq_r <= SQ_IDLE;
    end else begin
      seq_r <= seq_nxt;
    end
  end

  // Take the symbol's sums and halve them until y fits the CORDIC
  assign norm_fits = y_re_r < Y_LIMIT && y_re_r >= -Y_LIMIT && y_im_r < Y_LIMIT && y_im_r >= -Y_LIMIT;

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_WAIT && rake_valid) begin
      y_re_r     <= rake_y_re;
      y_im_r     <= rake_y_im;
      yd_re_r    <= rake_yd_re;
      yd_im_r    <= rake_yd_im;
      y_abs_re_r <= size_of(rake_y_re);
      y_abs_im_r <= size_of(rake_y_im);
      start_r    <= rake_start;
    end else if (seq_r == SQ_NORM && !norm_fits) begin
      y_re_r  <= y_re_r >>> 1;
      y_im_r  <= y_im_r >>> 1;
      yd_re_r <= yd_re_r >>> 1;
      yd_im_r <= yd_im_r >>> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_WAIT && rake_valid) begin
      norm_count_r <= '0;
    end else if (seq_r == SQ_NORM && !norm_fits) begin
      norm_count_r <= norm_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    y_mag_r <= magnitude(y_abs_re_r, y_abs_im_r);
    if (seq_r == SQ_WAIT && rake_valid) begin
      gain_r <= group_gain_r;
    end
  end

  // Angle of y, then the slope sum turned by minus that angle, then y turned by the symbol's phase
  always_comb begin
    cordic_start  = 1'b0;
    cordic_vector = 1'b1;
    cordic_x      = clamp(y_re_r);
    cordic_y      = clamp(y_im_r);
    cordic_angle  = -y_angle_r;
    if (seq_r == SQ_NORM && norm_fits) begin
      cordic_start = 1'b1;
    end else if (seq_r == SQ_VECTOR && cordic_done) begin
      cordic_start  = 1'b1;
      cordic_vector = 1'b0;
      cordic_x      = clamp(yd_re_r);
      cordic_y      = clamp(yd_im_r);
      cordic_angle  = -cordic_angle_out;
    end else if (seq_r == SQ_ROTATE && cordic_done) begin
      cordic_start  = 1'b1;
      cordic_vector = 1'b0;
      cordic_angle  = -sum_phase;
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
      .o_y     (unused_cordic_y),
      .o_angle (cordic_angle_out)
  );

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_VECTOR && cordic_done) begin
      y_angle_r <= cordic_angle_out;
      y_gain_r  <= cordic_x_out;
    end
    if (seq_r == SQ_ROTATE && cordic_done) begin
      projection_negative_r <= cordic_x_out[CORDIC_OUT_W-1];
    end
    if (seq_r == SQ_PROJECT && cordic_done) begin
      projection_r <= cordic_x_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      angle_ready_r <= 1'b0;
    end else begin
      angle_ready_r <= seq_r == SQ_VECTOR && cordic_done;
    end
  end

  // Undo this symbol's halving against the first rake symbol's, saturating to the soft width. The
  // shift is set up while the projection is formed and the value is shifted in the scale step, so
  // the detect step only saturates. The reference can change at the scale step, but only to the
  // count it stood for.
  assign norm_reference  = norm_ref_valid_r ? norm_ref_r : norm_count_r;
  assign projection_wide = SHIFT_SPAN_W'(projection_r);

  always_ff @(posedge i_clk) begin
    shift_up_r <= norm_count_r >= norm_reference;
    shift_size_r <= (norm_count_r >= norm_reference) ? norm_count_r - norm_reference
        : norm_reference - norm_count_r;
    soft_wide_r <= shift_up_r ? projection_wide <<< shift_size_r : projection_wide >>> shift_size_r;
  end

  always_comb begin
    if (soft_wide_r > SHIFT_SPAN_W'(SOFT_LIMIT)) begin
      soft_value = SYMBOL_SOFT_W'(SOFT_LIMIT);
    end else if (soft_wide_r < -SHIFT_SPAN_W'(SOFT_LIMIT)) begin
      soft_value = -SYMBOL_SOFT_W'(SOFT_LIMIT);
    end else begin
      soft_value = SYMBOL_SOFT_W'(soft_wide_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_IDLE) begin
      norm_ref_valid_r <= 1'b0;
    end else if (seq_r == SQ_SCALE && !norm_ref_valid_r) begin
      norm_ref_valid_r <= 1'b1;
      norm_ref_r <= norm_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_DETECT) begin
      soft_value_r <= soft_value;
    end
  end

  // Ratio of the projection to |y|, both with the CORDIC gain
  assign div_start = seq_r == SQ_ROTATE && cordic_done;
  assign projection_size = cordic_x_out[CORDIC_OUT_W-1] ? CORDIC_OUT_W'(-cordic_x_out)
      : CORDIC_OUT_W'(cordic_x_out);

  al_rx_chest_divider #(
      .NUM_W(CORDIC_OUT_W + DETECT_FRAC),
      .DEN_W(CORDIC_OUT_W),
      .QUO_W(RATIO_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (div_start),
      .i_num      ((CORDIC_OUT_W + DETECT_FRAC)'(projection_size) << DETECT_FRAC),
      .i_den      (y_gain_r),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_saturated(div_saturated)
  );

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_DIVIDE && div_done) begin
      ratio_r <= div_quotient;
      ratio_saturated_r <= div_saturated;
    end
  end

  // Timing detector in samples, later path positive, clamped to two samples. The products of the
  // quotient's halves with the gain are formed every cycle, so they hold the final quotient's
  // from the cycle after the division ends, and the scale step only adds them.
  always_ff @(posedge i_clk) begin
    scale_low_r  <= SCALED_W'(div_quotient[RATIO_LOW_W-1:0]) * SCALED_W'(gain_r);
    scale_high_r <= SCALED_W'(div_quotient[RATIO_W-1:RATIO_LOW_W]) * SCALED_W'(gain_r);
    if (seq_r == SQ_SCALE) begin
      scaled_r <= ((scale_high_r << RATIO_LOW_W) + scale_low_r) >> DETECT_FRAC;
    end
  end

  always_comb begin
    logic [SCALED_W-1:0] size;
    size = scaled_r;
    if (ratio_saturated_r || size > DETECT_LIMIT) begin
      size = DETECT_LIMIT;
    end
    detect = projection_negative_r ? DETECT_W'(size) : -DETECT_W'(size);
  end

  // Phase and timing loops, grid steps and candidates
  al_rx_sfd_loops u_loops (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_abort          (i_abort),
      .i_start          (start),
      .i_cfo            (i_cfo),
      .i_rake_phase     (i_rake_phase),
      .i_rake_symbol    (i_rake_symbol),
      .i_rake_base      (i_rake_base),
      .i_angle_ready    (angle_ready_r),
      .i_detect         (seq_r == SQ_DETECT),
      .i_error          (seq_r == SQ_ERROR),
      .i_loops          (seq_r == SQ_LOOPS),
      .i_target         (seq_r == SQ_TARGET),
      .i_decide         (seq_r == SQ_DECIDE),
      .i_carry_on       (carry_on),
      .i_y_angle        (y_angle_r),
      .i_detect_value   (detect),
      .i_detect_zero    (y_gain_r == '0),
      .i_start_index    (start_r),
      .o_sum_phase_valid(sum_phase_valid),
      .o_sum_phase      (sum_phase),
      .o_positive       (positive),
      .o_step_valid     (o_step_valid),
      .o_step_late      (o_step_late),
      .o_cand_valid     (cand_valid),
      .o_cand_start     (cand_start),
      .o_symbol_offset  (symbol_offset),
      .o_tau            (tau),
      .o_planned        (planned),
      .o_drift          (o_sfd_drift),
      .o_step           (unused_step),
      .o_phase_acc      (phase_acc),
      .o_step_acc       (step_acc)
  );

  // SFD pattern on the soft values
  al_rx_sfd_rule #(
      .VALUE_W(SYMBOL_SOFT_W)
  ) u_rule (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_abort          (i_abort),
      .i_clear          (seq_r == SQ_IDLE),
      .i_sfd_pol        (i_sfd_pol),
      .i_push           (seq_r == SQ_ERROR),
      .i_soft           (soft_value_r),
      .i_coherent_valid (coherent_valid),
      .i_coherent_judged(coherent_judged),
      .i_coherent       (coherent),
      .i_target         (seq_r == SQ_TARGET),
      .i_correlate      (seq_r == SQ_CORRELATE),
      .i_decide         (seq_r == SQ_DECIDE),
      .o_done           (corr_done),
      .o_match          (match)
  );

  // Lost preamble on the last 32 rake magnitudes
  al_rx_sfd_lost #(
      .MAG_W(MAG_W),
      .POWER_W(POWER_W),
      .SHIFT_W(SHIFT_W),
      .COUNT_W(WINDOW_COUNT_W),
      .PROJECTION_W(CORDIC_OUT_W),
      .NORM_W(NORM_W)
  ) u_lost (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_abort          (i_abort),
      .i_clear          (seq_r == SQ_IDLE),
      .i_reload         (reference_valid),
      .i_power          (reference_power),
      .i_shift          (reference_shift),
      .i_count          (window_count),
      .i_mag            (y_mag_r),
      .i_push           (seq_r == SQ_ERROR),
      .i_project        (seq_r == SQ_PROJECT && cordic_done),
      .i_projection     (cordic_x_out),
      .i_norm           (norm_count_r),
      .o_ready          (lost_ready),
      .o_lost           (lost),
      .o_coherent_valid (coherent_valid),
      .o_coherent_judged(coherent_judged),
      .o_coherent       (coherent)
  );

  assign lost_now = seq_r == SQ_DECIDE && lost;

  // Take the first path a cycle after the decision, so that its index reaches the position through
  // a register of this unit
  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_FINAL && final_done) begin
      fp_rake_r <= final_fp_rake;
    end
  end

  // RMARKER arrival, first-path index and the phase handed on
  al_rx_sfd_time u_time (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_time       (seq_r == SQ_TIME),
      .i_units      (seq_r == SQ_UNITS),
      .i_low        (seq_r == SQ_LOW),
      .i_report     (seq_r == SQ_REPORT),
      .i_origin_time(i_origin_time),
      .i_cand_start (cand_start),
      .i_window     (window_r),
      .i_fp_rake    (fp_rake_r),
      .i_tau        (tau),
      .i_planned    (planned),
      .i_mean_offset(final_mean),
      .i_fp_frac    (final_fp_frac),
      .i_phase_acc  (phase_acc),
      .i_step_acc   (step_acc),
      .o_arrival    (o_sfd_arrival),
      .o_fp_index   (o_sfd_fp_index),
      .o_phase      (o_sfd_phase),
      .o_timing     (o_sfd_timing)
  );

  always_ff @(posedge i_clk) begin
    if (start) begin
      window_r      <= i_window;
      rake_symbol_r <= i_rake_symbol;
    end
  end

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sfd_r       <= 1'b0;
      lost_r      <= 1'b0;
      grid_stop_r <= 1'b0;
    end else begin
      sfd_r       <= seq_r == SQ_REPORT;
      lost_r      <= lost_now;
      grid_stop_r <= seq_r == SQ_REPORT || lost_now;
    end
  end

  assign o_grid_stop = grid_stop_r;
  assign o_sfd = sfd_r;
  assign o_sfd_peak = final_fp_peak;
  assign o_sfd_cfo = CARRIER_PHASE_W'((step_acc + CFO_HALF) >>> CFO_DROP);
  assign o_lost = lost_r;
  assign o_cand_valid = cand_valid;
  assign o_cand_start = cand_start;
  assign o_sfd_start = cand_start;
  assign o_sfd_fp_rake = fp_rake_r;

`ifndef SYNTHESIS
  // The scale step adds the products of the quotient it took
  a_scale_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   seq_r == SQ_SCALE |-> (scale_high_r << RATIO_LOW_W) + scale_low_r
                   == SCALED_W'(ratio_r) * SCALED_W'(gain_r));

  // Rake symbols arrive one at a time, in order, while the sequence waits
  a_sums_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   rake_valid |-> seq_r == SQ_WAIT);
  a_symbol_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   seq_r == SQ_WAIT && rake_valid |-> rake_symbol == u_loops.expect_r);

  // Weights change only between rake groups
  a_weights_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) group_open_r || accept |-> !reloading);

  // The estimate is taken once per window
  a_est_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_est_done |-> seq_r == SQ_IDLE);

  // One event per window
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) sfd_r || lost_r |=> seq_r == SQ_DONE);

  // The CORDIC and the divider are free when started
  a_cordic_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_start |-> !cordic_busy);
  a_divider_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);

  // The projection outlasts the division, so its result is taken in its own step
  a_projection_after_division :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) seq_r == SQ_DIVIDE |-> !cordic_done);

  // The first path is taken before it is timed
  a_fp_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) seq_r == SQ_TIME |-> fp_rake_r == final_fp_rake);

  // The detect step saturates the value it would have shifted itself
  function automatic logic signed [SHIFT_SPAN_W-1:0] rescaled(
      logic signed [CORDIC_OUT_W-1:0] projection, logic [NORM_W-1:0] count,
      logic [NORM_W-1:0] reference);
    rescaled = SHIFT_SPAN_W'(projection);
    if (count >= reference) begin
      rescaled = rescaled <<< (count - reference);
    end else begin
      rescaled = rescaled >>> (reference - count);
    end
  endfunction

  a_soft_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   seq_r == SQ_DETECT
                   |-> soft_wide_r == rescaled(
      projection_r, norm_count_r, norm_reference
  ));
`endif

endmodule
