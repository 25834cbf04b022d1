// First path, rake taps and timing gain from the accumulated CIR

module al_rx_chest_taps
  import al_rx_pkg::*;
#(
    parameter  int CIR_W     = 16,
    parameter  int H_W       = 12,
    parameter  int RAKE_LEAD = 4,
    parameter  int FP_SPAN   = 24,
    parameter  int FRAC_W    = 6,
    parameter  int GAIN_W    = 16,
    localparam int MAG_W     = CIR_W,
    localparam int D_W       = H_W + 1,
    localparam int RAKE_W    = $clog2(RAKE_TAPS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Strongest tap and the first-path fraction
    input logic                   i_start,
    input logic [      MAG_W-1:0] i_max,
    input logic [ BANK_TAP_W-1:0] i_max_tap,
    input logic [THRESHOLD_W-1:0] i_fp_threshold,

    // CIR read port
    output logic                    o_rd_valid,
    output logic [  BANK_TAP_W-1:0] o_rd_tap,
    input  logic                    i_rd_valid,
    input  logic signed [CIR_W-1:0] i_rd_re,
    input  logic signed [CIR_W-1:0] i_rd_im,

    // Results, held until the next start
    output logic                                       o_busy,
    output logic                                       o_done,
    output logic        [ BANK_TAP_W-1:0]              o_fp_tap,
    output logic signed [     FRAC_W-1:0]              o_fp_frac,
    output logic        [      MAG_W-1:0]              o_fp_mag,
    output logic        [ BANK_TAP_W-1:0]              o_window,
    output logic        [     RAKE_W-1:0]              o_fp_rake,
    output logic        [  RAKE_TAPS-1:0][  H_W-1:0]   o_rake_h_re,
    output logic        [  RAKE_TAPS-1:0][  H_W-1:0]   o_rake_h_im,
    output logic        [  RAKE_TAPS-1:0][  D_W-1:0]   o_rake_d_re,
    output logic        [  RAKE_TAPS-1:0][  D_W-1:0]   o_rake_d_im,
    output logic        [     GAIN_W-1:0]              o_gain
);

  localparam int EXT_TAPS = RAKE_TAPS + 2;
  localparam int EXT_W = $clog2(EXT_TAPS);
  localparam int POS_W = BANK_TAP_W + 2;
  localparam int SHIFT_W = $clog2(CIR_W);
  localparam int POWER_STEPS = 2 * RAKE_TAPS;
  localparam int POWER_STEP_W = $clog2(POWER_STEPS);
  localparam int SQUARE_W = 2 * D_W;
  localparam int PH_W = 2 * H_W + 1 + RAKE_W;
  localparam int PD_W = 2 * D_W + 1 + RAKE_W;
  localparam int GAIN_FRAC = 12;
  localparam int NUM_W = PH_W + 2 + GAIN_FRAC;
  localparam int DEN_W = PD_W;
  localparam int QUOTIENT_W = GAIN_W;
  localparam int DIFF_W = MAG_W + 2;
  localparam int UNITS_SHIFT = 5;
  // The placement takes half the first-path fraction, so a weak first path still opens the window
  localparam int THRESHOLD_SHIFT = THRESHOLD_W + 1;
  localparam int FRACTION_LOW_W = THRESHOLD_W / 2;
  localparam int FRACTION_PART_W = MAG_W + FRACTION_LOW_W;
  localparam int POWER_LOW_W = 16;
  localparam int POWER_TOP_W = SQUARE_W + 1 - POWER_LOW_W;
  localparam logic signed [POS_W-1:0] LAST_TAP = POS_W'(BANK_TAPS - 1);
  localparam logic signed [POS_W-1:0] SPAN = POS_W'(FP_SPAN);
  localparam logic signed [POS_W-1:0] LEAD = POS_W'(RAKE_LEAD);
  localparam logic signed [POS_W-1:0] LAST_WINDOW = POS_W'(BANK_TAPS - RAKE_TAPS);
  localparam logic [EXT_W-1:0] LAST_EXT = EXT_W'(EXT_TAPS - 1);
  localparam logic [POWER_STEP_W-1:0] LAST_POWER = POWER_STEP_W'(POWER_STEPS - 1);
  localparam logic signed [H_W-1:0] H_MAX = {1'b0, {(H_W - 1) {1'b1}}};
  localparam logic signed [H_W-1:0] H_MIN = {1'b1, {(H_W - 1) {1'b0}}};

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SCAN   = 3'd1,
    ST_FRAC   = 3'd2,
    ST_LOAD   = 3'd3,
    ST_DIFF   = 3'd4,
    ST_POWER  = 3'd5,
    ST_GAIN   = 3'd6
  } state_e;

  typedef logic signed [CIR_W-1:0] cir_t;

  // Magnitude from the larger and smaller part sizes, the larger of L and 7/8 L + S/2 as in the
  // accumulation. The blend exceeds L exactly when S/2 exceeds L/8, so that test needs no sum.
  function automatic logic [MAG_W-1:0] magnitude(logic [CIR_W-1:0] larger, logic [CIR_W-1:0] smaller);
    logic [MAG_W-1:0] blend;
    blend = MAG_W'(larger) - MAG_W'(larger >> 3) + MAG_W'(smaller >> 1);
    magnitude = ((smaller >> 1) > (larger >> 3)) ? blend : MAG_W'(larger);
  endfunction

  function automatic logic [CIR_W-1:0] absolute(cir_t value);
    absolute = value[CIR_W-1] ? CIR_W'(-value) : CIR_W'(value);
  endfunction

  // Scale a CIR component to a rake tap, rounding half up and saturating
  function automatic logic signed [H_W-1:0] scale(cir_t value, logic [SHIFT_W-1:0] shift);
    logic signed [CIR_W:0] rounded;
    logic signed [CIR_W:0] half;
    half = (shift == '0) ? '0 : ((CIR_W + 1)'(1) <<< (shift - 1'b1));
    rounded = ((CIR_W + 1)'(value) + half) >>> shift;
    if (rounded > (CIR_W + 1)'(H_MAX)) begin
      scale = H_MAX;
    end else if (rounded < (CIR_W + 1)'(H_MIN)) begin
      scale = H_MIN;
    end else begin
      scale = H_W'(rounded);
    end
  endfunction

  state_e                               state_r;
  state_e                               state_nxt;
  logic               [      MAG_W-1:0] threshold_r;
  logic               [ BANK_TAP_W-1:0] max_tap_r;
  logic               [    SHIFT_W-1:0] shift_r;

  // Read tokens, a position may lie outside the bank and then reads as zero
  logic                                 issue_r;
  logic                                 issue_nxt;
  logic signed        [      POS_W-1:0] issue_pos_r;
  logic signed        [      POS_W-1:0] issue_last_r;
  logic                                 issue_inside;
  logic                                 token_r;
  logic                                 token_zero_r;
  logic signed        [      POS_W-1:0] token_pos_r;
  logic                                 token_load_r;
  logic                                 token_valid;

  // Read data registered once more, with its token
  logic                                 data_valid_r;
  logic                                 data_load_r;
  logic                                 data_zero_r;
  logic signed        [      POS_W-1:0] data_pos_r;
  logic signed        [      CIR_W-1:0] data_re_r;
  logic signed        [      CIR_W-1:0] data_im_r;
  logic               [      CIR_W-1:0] data_abs_re_r;
  logic               [      CIR_W-1:0] data_abs_im_r;

  // Scan data a stage later, ordered by part size
  logic                                 size_valid_r;
  logic                                 size_zero_r;
  logic signed        [      POS_W-1:0] size_pos_r;
  logic               [      CIR_W-1:0] size_larger_r;
  logic               [      CIR_W-1:0] size_smaller_r;
  logic                                 scan_data;
  logic                                 load_data;

  // Scan window of three magnitudes
  logic               [            2:0] seen_r;
  logic               [      MAG_W-1:0] mag_new;
  logic               [      MAG_W-1:0] older_r;
  logic               [      MAG_W-1:0] centre_r;
  logic               [      MAG_W-1:0] newer_r;
  logic signed        [      POS_W-1:0] centre_pos_r;
  logic                                 scan_test;
  logic                                 scan_hit;

  // Results
  logic               [ BANK_TAP_W-1:0] fp_tap_r;
  logic signed        [     FRAC_W-1:0] fp_frac_r;
  logic               [      MAG_W-1:0] fp_a_r;
  logic               [      MAG_W-1:0] fp_b_r;
  logic               [      MAG_W-1:0] fp_c_r;
  logic               [ BANK_TAP_W-1:0] window_r;
  logic               [      EXT_W-1:0] ext_count_r;
  logic signed        [        H_W-1:0] ext_re_r       [EXT_TAPS];
  logic signed        [        H_W-1:0] ext_im_r       [EXT_TAPS];
  logic signed        [        D_W-1:0] d_re_r         [RAKE_TAPS];
  logic signed        [        D_W-1:0] d_im_r         [RAKE_TAPS];
  logic               [     GAIN_W-1:0] gain_r;

  // Tap powers
  logic               [POWER_STEP_W-1:0] power_step_r;
  logic                                 power_issue_r;
  logic                                 p0_valid_r;
  logic                                 p0_delta_r;
  logic signed        [        D_W-1:0] p0_re_r;
  logic signed        [        D_W-1:0] p0_im_r;
  logic                                 p1_valid_r;
  logic                                 p1_delta_r;
  logic               [     SQUARE_W-1:0] p1_rr_r;
  logic               [     SQUARE_W-1:0] p1_ii_r;
  logic                                 p2_valid_r;
  logic                                 p2_delta_r;
  logic               [   SQUARE_W:0]   p2_sum_r;
  logic                                 p3_valid_r;
  logic                                 p3_delta_r;
  logic               [POWER_TOP_W-1:0] p3_top_r;
  logic                                 p3_carry_r;
  logic               [POWER_LOW_W:0]   power_low_next;
  logic               [POWER_LOW_W-1:0] power_h_low_r;
  logic               [POWER_LOW_W-1:0] power_d_low_r;
  logic          [PH_W-POWER_LOW_W-1:0] power_h_high_r;
  logic          [PD_W-POWER_LOW_W-1:0] power_d_high_r;
  logic               [       PH_W-1:0] power_h;
  logic               [       PD_W-1:0] power_d;
  logic                                 power_tail_r;

  // Divider, shared by the fraction and the gain
  logic                                 div_start;
  logic               [      NUM_W-1:0] div_num;
  logic               [      DEN_W-1:0] div_den;
  logic                                 div_busy;
  logic                                 div_done;
  logic               [ QUOTIENT_W-1:0] div_quotient;
  logic                                 div_saturated;
  logic               [     DIFF_W-1:0] curvature;
  logic               [     DIFF_W-1:0] slope;
  logic               [            1:0] div_step_r;
  logic               [      NUM_W-1:0] prep_num_r;
  logic               [      DEN_W-1:0] prep_den_r;
  logic                                 prep_flat_r;
  logic                                 done_r;
  logic signed        [      POS_W-1:0] scan_first;
  logic signed        [      POS_W-1:0] window_first;
  logic        [FRACTION_PART_W-1:0]    threshold_low_r;
  logic        [FRACTION_PART_W-1:0]    threshold_high_r;
  logic signed        [   SQUARE_W-1:0] square_re;
  logic signed        [   SQUARE_W-1:0] square_im;

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_start) state_nxt = ST_SCAN;
      ST_SCAN:  if (scan_hit) state_nxt = ST_FRAC;
      ST_FRAC:  if (div_done || (div_step_r == 2'd1 && prep_flat_r)) state_nxt = ST_LOAD;
      ST_LOAD:  if (load_data && ext_count_r == LAST_EXT) state_nxt = ST_DIFF;
      ST_DIFF:  state_nxt = ST_POWER;
      ST_POWER: if (power_tail_r) state_nxt = ST_GAIN;
      ST_GAIN:  if (div_done) state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Threshold and tap scale from the strongest tap. The threshold's product is formed over two
  // cycles from the fraction's halves, which ends before the scan's first compare.
  always_ff @(posedge i_clk) begin
    threshold_r <= MAG_W'(((MAG_W + THRESHOLD_W)'(threshold_high_r) << FRACTION_LOW_W)
        + (MAG_W + THRESHOLD_W)'(threshold_low_r) >> THRESHOLD_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      max_tap_r <= i_max_tap;
      threshold_low_r <= FRACTION_PART_W'(i_max) * FRACTION_PART_W'(i_fp_threshold[FRACTION_LOW_W-1:0]);
      threshold_high_r <= FRACTION_PART_W'(i_max)
          * FRACTION_PART_W'(i_fp_threshold[THRESHOLD_W-1:FRACTION_LOW_W]);
      shift_r <= '0;
      for (int b = 0; b < MAG_W; b++) begin
        if (i_max[b] && b >= H_W - 1) begin
          shift_r <= SHIFT_W'(b - (H_W - 2));
        end
      end
    end
  end

  // Issue reads from one tap before the span to one after the strongest tap, then over the window
  assign scan_first = ($signed({2'b00, i_max_tap}) >= SPAN) ? $signed({2'b00, i_max_tap}) - SPAN - 1'b1 : -POS_W'(1);
  assign issue_inside = issue_pos_r >= 0 && issue_pos_r <= LAST_TAP;

  // Start the window 4 taps before the placement path, but late enough to leave the strongest path
  // 4 taps of room at the window's end for its pulse and its drift
  always_comb begin
    logic signed [POS_W-1:0] start;
    start = $signed({2'b00, fp_tap_r}) - LEAD;
    if (start < $signed({2'b00, max_tap_r}) - SPAN) begin
      start = $signed({2'b00, max_tap_r}) - SPAN;
    end
    if (start < 0) begin
      start = '0;
    end else if (start > LAST_WINDOW) begin
      start = LAST_WINDOW;
    end
    window_first = start;
  end

  always_comb begin
    issue_nxt = issue_r;
    if (state_r == ST_IDLE && i_start) begin
      issue_nxt = 1'b1;
    end else if (state_r == ST_SCAN && scan_hit) begin
      issue_nxt = 1'b0;
    end else if (state_r == ST_FRAC && state_nxt == ST_LOAD) begin
      issue_nxt = 1'b1;
    end else if (issue_r && issue_pos_r == issue_last_r) begin
      issue_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      issue_r <= 1'b0;
      token_r <= 1'b0;
      data_valid_r <= 1'b0;
      size_valid_r <= 1'b0;
    end else begin
      data_valid_r <= token_valid;
      size_valid_r <= data_valid_r && !data_load_r;
      issue_r <= issue_nxt;
      token_r <= issue_r && (state_r == ST_SCAN || state_r == ST_LOAD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      issue_pos_r  <= scan_first;
      issue_last_r <= $signed({2'b00, i_max_tap}) + 1'b1;
    end else if (state_r == ST_FRAC && state_nxt == ST_LOAD) begin
      issue_pos_r  <= window_first - 1'b1;
      issue_last_r <= window_first + POS_W'(RAKE_TAPS);
    end else if (issue_r) begin
      issue_pos_r <= issue_pos_r + 1'b1;
    end
    token_zero_r <= !issue_inside;
    token_pos_r  <= issue_pos_r;
    token_load_r <= state_r == ST_LOAD;
    data_load_r  <= token_load_r;
    data_zero_r  <= token_zero_r;
    data_pos_r   <= token_pos_r;
    data_re_r    <= i_rd_re;
    data_im_r    <= i_rd_im;
    data_abs_re_r <= absolute(i_rd_re);
    data_abs_im_r <= absolute(i_rd_im);
    size_zero_r    <= data_zero_r;
    size_pos_r     <= data_pos_r;
    size_larger_r  <= (data_abs_re_r > data_abs_im_r) ? data_abs_re_r : data_abs_im_r;
    size_smaller_r <= (data_abs_re_r > data_abs_im_r) ? data_abs_im_r : data_abs_re_r;
  end

  assign o_rd_valid = issue_r && issue_inside && (state_r == ST_SCAN || state_r == ST_LOAD);
  assign o_rd_tap = BANK_TAP_W'(issue_pos_r);
  assign token_valid = token_r && (token_zero_r || i_rd_valid);
  assign scan_data = size_valid_r && state_r == ST_SCAN;
  assign load_data = data_valid_r && data_load_r && state_r == ST_LOAD;

  // Slide the magnitudes through the window and test its centre
  assign mag_new = size_zero_r ? '0 : magnitude(size_larger_r, size_smaller_r);
  assign scan_test = state_r == ST_SCAN && seen_r[2];
  assign scan_hit = scan_test && ((centre_r > older_r && centre_r >= newer_r && centre_r >= threshold_r)
                                  || centre_pos_r == $signed({2'b00, max_tap_r}));

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      seen_r <= '0;
    end else if (scan_data) begin
      seen_r   <= {seen_r[1:0], 1'b1};
      older_r  <= centre_r;
      centre_r <= newer_r;
      newer_r  <= mag_new;
      centre_pos_r <= size_pos_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_hit && state_r == ST_SCAN) begin
      fp_tap_r <= BANK_TAP_W'(centre_pos_r);
      fp_a_r   <= older_r;
      fp_b_r   <= centre_r;
      fp_c_r   <= newer_r;
    end
  end

  // Fraction by parabolic interpolation, 16 (c - a) / (2b - a - c) rounded, in units
  assign curvature = (DIFF_W'(fp_b_r) << 1) - DIFF_W'(fp_a_r) - DIFF_W'(fp_c_r);
  assign slope = (fp_c_r >= fp_a_r) ? DIFF_W'(fp_c_r - fp_a_r) : DIFF_W'(fp_a_r - fp_c_r);

  // Operands of each division are registered a cycle before its start
  always_ff @(posedge i_clk) begin
    if (state_r != ST_FRAC && state_r != ST_GAIN) begin
      div_step_r <= '0;
    end else if (div_step_r != 2'd2) begin
      div_step_r <= div_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FRAC && div_step_r == '0) begin
      prep_num_r  <= (NUM_W'(slope) << UNITS_SHIFT) + NUM_W'(curvature);
      prep_den_r  <= DEN_W'(curvature) << 1;
      prep_flat_r <= curvature == '0;
    end else if (state_r == ST_GAIN && div_step_r == '0) begin
      prep_num_r  <= (NUM_W'(power_h) + (NUM_W'(power_h) << 1)) << (GAIN_FRAC - 1);
      prep_den_r  <= DEN_W'(power_d);
      prep_flat_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCAN) begin
      fp_frac_r <= '0;
    end else if (state_r == ST_FRAC && div_done) begin
      fp_frac_r <= (fp_c_r >= fp_a_r) ? FRAC_W'(div_quotient) : -FRAC_W'(div_quotient);
    end
  end

  // Load the window with one tap on either side, scaled to the tap width
  always_ff @(posedge i_clk) begin
    if (state_r == ST_FRAC) begin
      ext_count_r <= '0;
      window_r <= BANK_TAP_W'(window_first);
    end else if (load_data) begin
      ext_count_r <= ext_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_data) begin
      ext_re_r[ext_count_r] <= data_zero_r ? '0 : scale(data_re_r, shift_r);
      ext_im_r[ext_count_r] <= data_zero_r ? '0 : scale(data_im_r, shift_r);
    end
  end

  // Central differences of the window
  always_ff @(posedge i_clk) begin
    if (state_r == ST_DIFF) begin
      for (int j = 0; j < RAKE_TAPS; j++) begin
        d_re_r[j] <= D_W'(ext_re_r[j+2]) - D_W'(ext_re_r[j]);
        d_im_r[j] <= D_W'(ext_im_r[j+2]) - D_W'(ext_im_r[j]);
      end
    end
  end

  // Powers of the taps and of their differences, one tap a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      power_issue_r <= 1'b0;
      p0_valid_r <= 1'b0;
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
      power_tail_r <= 1'b0;
    end else begin
      if (state_r == ST_DIFF) begin
        power_issue_r <= 1'b1;
      end else if (power_step_r == LAST_POWER) begin
        power_issue_r <= 1'b0;
      end
      p0_valid_r <= power_issue_r;
      p1_valid_r <= p0_valid_r;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
      power_tail_r <= p3_valid_r && !p2_valid_r;
    end
  end

  // Sum the powers in two halves, the high half a cycle behind with the low half's carry
  assign power_low_next = {1'b0, p2_delta_r ? power_d_low_r : power_h_low_r}
      + {1'b0, p2_sum_r[POWER_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DIFF) begin
      power_step_r <= '0;
      power_h_low_r <= '0;
      power_d_low_r <= '0;
      power_h_high_r <= '0;
      power_d_high_r <= '0;
    end else begin
      if (power_issue_r) begin
        power_step_r <= power_step_r + 1'b1;
      end
      if (p2_valid_r && p2_delta_r) begin
        power_d_low_r <= power_low_next[POWER_LOW_W-1:0];
      end
      if (p2_valid_r && !p2_delta_r) begin
        power_h_low_r <= power_low_next[POWER_LOW_W-1:0];
      end
      if (p3_valid_r && p3_delta_r) begin
        power_d_high_r <= power_d_high_r + (PD_W - POWER_LOW_W)'(p3_top_r) + (PD_W - POWER_LOW_W)'(p3_carry_r);
      end
      if (p3_valid_r && !p3_delta_r) begin
        power_h_high_r <= power_h_high_r + (PH_W - POWER_LOW_W)'(p3_top_r) + (PH_W - POWER_LOW_W)'(p3_carry_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    p3_delta_r <= p2_delta_r;
    p3_top_r   <= p2_sum_r[SQUARE_W:POWER_LOW_W];
    p3_carry_r <= power_low_next[POWER_LOW_W];
  end

  assign power_h = {power_h_high_r, power_h_low_r};
  assign power_d = {power_d_high_r, power_d_low_r};

  always_ff @(posedge i_clk) begin
    logic [RAKE_W-1:0] j;
    j = power_step_r[RAKE_W-1:0];
    p0_delta_r <= power_step_r[RAKE_W];
    p0_re_r <= power_step_r[RAKE_W] ? d_re_r[j] : D_W'(ext_re_r[j+1]);
    p0_im_r <= power_step_r[RAKE_W] ? d_im_r[j] : D_W'(ext_im_r[j+1]);
    p1_delta_r <= p0_delta_r;
    p1_rr_r <= SQUARE_W'(square_re);
    p1_ii_r <= SQUARE_W'(square_im);
    p2_delta_r <= p1_delta_r;
    p2_sum_r <= (SQUARE_W + 1)'(p1_rr_r) + (SQUARE_W + 1)'(p1_ii_r);
  end

  assign square_re = SQUARE_W'(p0_re_r) * SQUARE_W'(p0_re_r);
  assign square_im = SQUARE_W'(p0_im_r) * SQUARE_W'(p0_im_r);

  // Gain of the timing detector, 1.5 P_h / P_d with 12 fractional bits
  assign div_start = (state_r == ST_FRAC || state_r == ST_GAIN) && div_step_r == 2'd1 && !prep_flat_r;
  assign div_num = prep_num_r;
  assign div_den = prep_den_r;

  al_rx_chest_divider #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUOTIENT_W)
  ) u_divider (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (div_start),
      .i_num      (div_num),
      .i_den      (div_den),
      .o_busy     (div_busy),
      .o_done     (div_done),
      .o_quotient (div_quotient),
      .o_saturated(div_saturated)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ST_GAIN && div_done) begin
      gain_r <= div_quotient;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= state_r == ST_GAIN && div_done;
    end
  end

  // Outputs
  always_comb begin
    for (int j = 0; j < RAKE_TAPS; j++) begin
      o_rake_h_re[j] = ext_re_r[j+1];
      o_rake_h_im[j] = ext_im_r[j+1];
      o_rake_d_re[j] = d_re_r[j];
      o_rake_d_im[j] = d_im_r[j];
    end
  end

  assign o_busy = state_r != ST_IDLE;
  assign o_done = done_r;
  assign o_fp_tap = fp_tap_r;
  assign o_fp_frac = fp_frac_r;
  assign o_fp_mag = fp_b_r;
  assign o_window = window_r;
  assign o_fp_rake = RAKE_W'(fp_tap_r - window_r);
  assign o_gain = gain_r;

`ifndef SYNTHESIS
  // A start finds the unit idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  // Divisions never overlap, and the fraction never saturates
  a_divider_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> !div_busy);
  a_fraction_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) state_r == ST_FRAC && div_done |-> !div_saturated);

  // The fraction stays within half a sample
  a_fraction_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_FRAC && div_done |-> div_quotient <= QUOTIENT_W'(1 << (UNITS_SHIFT - 1)));

  // The first path lies in the rake window
  a_fp_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_DIFF |-> fp_tap_r >= window_r && fp_tap_r - window_r < BANK_TAP_W'(RAKE_TAPS));

  // The threshold is the whole product by the time the scan compares it
  logic [MAG_W-1:0] threshold_expect_r;
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      threshold_expect_r <= MAG_W'(((MAG_W + THRESHOLD_W)'(i_max) * (MAG_W + THRESHOLD_W)'(i_fp_threshold))
          >> THRESHOLD_SHIFT);
    end
  end

  a_threshold_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   scan_test |-> threshold_r == threshold_expect_r);

  // The fallback hit at the strongest tap needs no other peak
  a_scan_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   scan_test |-> centre_pos_r <= $signed({2'b00, max_tap_r}));
`endif

endmodule
