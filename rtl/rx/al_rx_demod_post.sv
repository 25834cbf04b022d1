// Demodulator symbol decisions and tracking loops

module al_rx_demod_post
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input burst_mode_e i_burst_mode,

    // Both halves' rake sums and the symbol's layout
    input logic             i_load,
    input rake_sums_t [1:0] i_sums,
    input logic             i_long,
    input logic             i_hop,
    input slip_e            i_slip,
    input logic             i_new_weights,

    // Run on the loaded symbol, the first one with the SFD's phase and carrier offset
    input  logic                              i_go,
    input  logic                              i_first,
    input  logic                              i_payload_first,
    input  logic        [     PHASE_IN_W-1:0] i_init_phase,
    input  logic signed [CARRIER_PHASE_W-1:0] i_init_cfo,
    input  logic signed [     DRIFT_IN_W-1:0] i_init_drift,
    input  logic signed [    TIMING_IN_W-1:0] i_init_timing,
    output logic                              o_busy,

    // Soft pair
    output logic                     o_pair_valid,
    output logic signed [SOFT_W-1:0] o_g0,
    output logic signed [SOFT_W-1:0] o_g1,

    // Grid slip request, taken with the next descriptor
    output logic o_slip_req,
    output logic o_slip_late,
    input  logic i_slip_take
);

  localparam int STEP_W = 7;
  localparam int CENTRE_SHIFT_W = 4;
  localparam int LOG_NB_LONG = 6;
  localparam int LOG_NB_SHORT = 4;
  localparam int LOG_HALF_LONG = 9;
  localparam int LOG_HALF_SHORT = 7;
  localparam int LOG_SYMBOL_LONG = 10;
  localparam int LOG_SYMBOL_SHORT = 8;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic signed [MUL_A_W-1:0] value_t;
  typedef logic signed [MUL_B_W-1:0] factor_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic [TURN_W-1:0] phase_t;
  typedef logic signed [TAU_W-1:0] tau_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic [AMP_W-1:0] amp_t;
  typedef logic signed [NORM_FRAC+1:0] err_t;

  // Schedule of one symbol: products are readable six steps after their operands
  localparam step_t STEP_PHASE = step_t'(0);
  localparam step_t STEP_ADVANCE = step_t'(1);
  localparam step_t STEP_SUM = step_t'(2);
  localparam step_t STEP_UPDATE = step_t'(3);
  localparam step_t STEP_CENTRE = step_t'(4);
  localparam step_t STEP_OFFSET = step_t'(5);
  localparam step_t STEP_HALF0 = step_t'(6);
  localparam step_t STEP_HALF1 = step_t'(7);
  localparam step_t STEP_TRIG = step_t'(8);
  localparam step_t STEP_WEIGHTS = step_t'(11);
  localparam step_t STEP_MAG0 = step_t'(31);
  localparam step_t STEP_MAG1 = step_t'(35);
  localparam step_t STEP_DECIDE = step_t'(36);
  localparam step_t STEP_RECIP = step_t'(37);
  localparam step_t STEP_CLAMP = step_t'(60);
  localparam step_t STEP_GAINS = step_t'(61);
  localparam step_t STEP_FINISH = step_t'(62);
  localparam step_t STEP_SLIP = step_t'(63);

  localparam norm_t ERR_LIMIT = norm_t'(NORM_ONE);
  localparam norm_t SOFT_ROUND = norm_t'(1 << (SOFT_SHIFT - 1));
  localparam logic signed [SOFT_W-1:0] SOFT_HIGH = SOFT_W'(SOFT_MAX);
  localparam logic signed [SOFT_W-1:0] SOFT_LOW = SOFT_W'(-SOFT_MAX);
  localparam amp_t AMP_FLOOR = amp_t'(1);
  localparam int TRIG_SHIFT = TURN_W - TRIG_INDEX_W;
  localparam phase_t TRIG_ROUND = phase_t'(1) << (TRIG_SHIFT - 1);
  localparam factor_t WEIGHT_ONE = factor_t'(1 << WEIGHT_FRAC);
  localparam factor_t WEIGHT_HALF = factor_t'(1 << (WEIGHT_FRAC - 1));
  localparam tau_t TAU_ONE = tau_t'(1) <<< TAU_FRAC;
  localparam tau_t TAU_LIMIT = tau_t'(1) <<< TAU_FRAC;
  localparam tau_t TAU_BOUND = tau_t'(2) <<< TAU_FRAC;
  localparam tau_t SLIP_LEVEL = (tau_t'(1) <<< (TAU_FRAC - 1))
      + (tau_t'(1) <<< (TAU_FRAC - SLIP_MARGIN_SHIFT));
  localparam tau_t DRIFT_LIMIT = tau_t'(1) <<< DRIFT_LIMIT_SHIFT;

  // Control
  logic busy_r;
  logic busy_nxt;
  step_t step_r;
  logic pair_valid_r;
  logic pending_r;
  logic pending_nxt;
  logic outstanding_r;
  logic outstanding_nxt;
  logic late_r;
  logic late_nxt;

  // Symbol inputs
  rake_sums_t [1:0] sums_r;
  logic long_r;
  logic hop_r;
  slip_e slip_r;
  logic new_weights_r;
  logic first_r;
  logic payload_first_r;
  logic prev_long_r;

  // Carrier loop
  phase_t theta_r;
  phase_t half_theta_r[2];
  freq_t freq_r;
  freq_t corr_r;
  trig_t cos_r[2];
  trig_t sin_r[2];

  // Timing loop
  tau_t tau_r;
  tau_t drift_r;
  tau_t tau_corr_r;
  factor_t tau_w_r;
  factor_t w_minus_r;
  factor_t w_zero_r;
  factor_t w_plus_r;
  factor_t d_minus_r;
  factor_t d_zero_r;
  factor_t d_plus_r;

  // Amplitude and its reciprocal
  amp_t amp_r;
  logic [RECIP_W-1:0] recip_r;
  logic [AMP_EXP_W-1:0] exp_r;

  // Shared multiplier
  value_t mul_a;
  factor_t mul_b;
  mac_dest_e mul_dest;
  mac_mode_e mul_mode;
  mac_results_t results;

  logic chosen_r;
  logic negative_r;
  value_t g0v_r;
  value_t g1v_r;

  value_t y0r;
  value_t y0i;
  value_t y1r;
  value_t y1i;
  value_t a0;
  value_t a1;
  value_t q0;
  value_t q1;
  value_t gr;
  value_t gi;
  value_t dt;
  value_t mag0_r;
  value_t mag1_r;
  value_t minus_a0_r;
  value_t amp_step_r;
  value_t q_chosen;
  factor_t tau2;
  freq_t freq_init;
  tau_t drift_init;
  tau_t tau_init;
  logic [CENTRE_SHIFT_W-1:0] log_nb;
  logic [CENTRE_SHIFT_W-1:0] log_half;
  freq_t centre_base;
  freq_t centre_hop;
  freq_t centre_half;
  phase_t advance_base;
  phase_t advance_slip;
  phase_t advance_base_r;
  phase_t advance_slip_r;
  logic advance_carry_r;
  phase_t advance_r;
  phase_t advance_sum_r;
  freq_t centre_base_r;
  freq_t centre_hop_r;
  freq_t centre_half_r;
  phase_t centre_off_r;
  tau_t tau_slip;
  tau_t tau_base;
  tau_t tau_base_r;
  tau_t tau_step_r;
  value_t mag_chosen_r;
  freq_t freq_gain_r;
  tau_t drift_gain_r;
  err_t err_clamped_r;
  err_t dt_clamped_r;
  logic [TRIG_INDEX_W-1:0] trig_index[2];
  amp_t amp_start;
  logic [AMP_EXP_W-1:0] amp_exp;
  logic [RECIP_INDEX_W-1:0] amp_index;

  // Soft value of a normalised value, rounded half up and saturated
  function automatic logic signed [SOFT_W-1:0] soft_of(norm_t value);
    norm_t rounded;
    rounded = (value + SOFT_ROUND) >>> SOFT_SHIFT;
    if (rounded > norm_t'(SOFT_MAX)) return SOFT_HIGH;
    if (rounded < -norm_t'(SOFT_MAX)) return SOFT_LOW;
    return SOFT_W'(rounded);
  endfunction

  function automatic value_t abs_value(value_t value);
    return value[MUL_A_W-1] ? -value : value;
  endfunction

  // Normalised error limited to one unit
  function automatic err_t limit_one(norm_t value);
    if (value > ERR_LIMIT) return err_t'(ERR_LIMIT);
    if (value < -ERR_LIMIT) return -err_t'(ERR_LIMIT);
    return err_t'(value);
  endfunction

  // Scale the landed sums to their working range
  assign y0r = value_t'(results.y0r >>> WEIGHT_FRAC);
  assign y0i = value_t'(results.y0i >>> WEIGHT_FRAC);
  assign y1r = value_t'(results.y1r >>> WEIGHT_FRAC);
  assign y1i = value_t'(results.y1i >>> WEIGHT_FRAC);
  assign a0 = value_t'(results.a0 >>> TRIG_FRAC);
  assign a1 = value_t'(results.a1 >>> TRIG_FRAC);
  assign q0 = value_t'(results.q0 >>> TRIG_FRAC);
  assign q1 = value_t'(results.q1 >>> TRIG_FRAC);
  assign gr = value_t'(results.gr >>> WEIGHT_FRAC);
  assign gi = value_t'(results.gi >>> WEIGHT_FRAC);
  assign dt = value_t'(results.dt >>> TRIG_FRAC);
  assign tau2 = factor_t'(results.tau2 >>> WEIGHT_FRAC);
  assign q_chosen = chosen_r ? q1 : q0;

  // Convert the step per preamble symbol to a frequency per sample, 2^20 / 1016 = 2^10 + 2^3 + 2^-4
  assign freq_init = (freq_t'(i_init_cfo) <<< 10) + (freq_t'(i_init_cfo) <<< 3)
      + (freq_t'(i_init_cfo) >>> 4);

  // Convert the drift per preamble symbol to 256 samples, 2^4 256 / 1016 = 2^2 + 2^-5 + 2^-12
  assign drift_init = (tau_t'(i_init_drift) <<< 2) + (tau_t'(i_init_drift) >>> 5)
      + (tau_t'(i_init_drift) >>> 12);

  // Start the timing offset where the preamble left it
  assign tau_init = tau_t'(i_init_timing) <<< (TAU_FRAC - TIMING_IN_FRAC);

  // Advance the carrier and the timing from the previous symbol's start, the slip's carrier term
  // as an addend and a carry
  always_comb begin
    advance_base = phase_t'(prev_long_r ? (freq_r <<< LOG_SYMBOL_LONG) : (freq_r <<< LOG_SYMBOL_SHORT));
    case (slip_r)
      SLIP_LATE:  advance_slip = phase_t'(freq_r);
      SLIP_EARLY: advance_slip = ~phase_t'(freq_r);
      default:    advance_slip = '0;
    endcase
    case (slip_r)
      SLIP_LATE:  tau_slip = -TAU_ONE;
      SLIP_EARLY: tau_slip = TAU_ONE;
      default:    tau_slip = '0;
    endcase
    tau_base = (prev_long_r ? (drift_r <<< (LOG_SYMBOL_LONG - LOG_DRIFT_SAMPLES)) : drift_r) + tau_slip;
  end

  // Place the burst centres 2 h Nb + b Ls + Nb samples after the symbol's start
  always_comb begin
    if (long_r) log_nb = CENTRE_SHIFT_W'(LOG_NB_LONG + int'(i_burst_mode == BURST_PRF124));
    else log_nb = CENTRE_SHIFT_W'(LOG_NB_SHORT + int'(i_burst_mode == BURST_PRF124));
    log_half = long_r ? CENTRE_SHIFT_W'(LOG_HALF_LONG) : CENTRE_SHIFT_W'(LOG_HALF_SHORT);
    centre_base = freq_r <<< log_nb;
    centre_hop = hop_r ? (freq_r <<< (log_nb + 1'b1)) : '0;
    centre_half = freq_r <<< log_half;
  end

  // Round the phases to an index, 256 per turn
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      trig_index[half] = TRIG_INDEX_W'((half_theta_r[half] + TRIG_ROUND) >> TRIG_SHIFT);
    end
  end

  // Set the amplitude from the first symbol and again from the first on new rake weights, whose
  // scale differs, and scale it by Nb at the payload's first
  always_comb begin
    amp_start = amp_r;
    if (first_r || new_weights_r) amp_start = (mag1_r > mag0_r) ? amp_t'(mag1_r) : amp_t'(mag0_r);
    else if (payload_first_r && !long_r) amp_start = amp_r >> 2;
    if (amp_start < AMP_FLOOR) amp_start = AMP_FLOOR;
  end

  // Take the amplitude's reciprocal as mantissa and exponent
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the mantissa bits below the leading one are read
    amp_t normalised;
    /* verilator lint_on UNUSEDSIGNAL */
    amp_exp = '0;
    for (int bit_index = 0; bit_index < AMP_W; bit_index++) begin
      if (amp_r[bit_index]) amp_exp = AMP_EXP_W'(bit_index);
    end
    normalised = amp_r << (AMP_EXP_W'(AMP_W - 1) - amp_exp);
    amp_index  = normalised[AMP_W-2-:RECIP_INDEX_W];
  end

  // Choose the multiplier operands of each step
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    mul_dest = MAC_NONE;
    mul_mode = MAC_LOAD;
    if (busy_r) begin
      case (step_r)
        // Square the timing offset for the interpolation weights
        step_t'(5): begin
          mul_a = value_t'(tau_w_r);
          mul_b = tau_w_r;
          mul_dest = MAC_TAU2;
        end

        // Interpolate each half's rake output to the timing offset
        step_t'(12): begin
          mul_a = value_t'(sums_r[0][T_EARLY].re);
          mul_b = w_minus_r;
          mul_dest = MAC_Y0R;
        end
        step_t'(13): begin
          mul_a = value_t'(sums_r[0][T_ON].re);
          mul_b = w_zero_r;
          mul_dest = MAC_Y0R;
          mul_mode = MAC_ADD;
        end
        step_t'(14): begin
          mul_a = value_t'(sums_r[0][T_LATE].re);
          mul_b = w_plus_r;
          mul_dest = MAC_Y0R;
          mul_mode = MAC_ADD;
        end
        step_t'(15): begin
          mul_a = value_t'(sums_r[0][T_EARLY].im);
          mul_b = w_minus_r;
          mul_dest = MAC_Y0I;
        end
        step_t'(16): begin
          mul_a = value_t'(sums_r[0][T_ON].im);
          mul_b = w_zero_r;
          mul_dest = MAC_Y0I;
          mul_mode = MAC_ADD;
        end
        step_t'(17): begin
          mul_a = value_t'(sums_r[0][T_LATE].im);
          mul_b = w_plus_r;
          mul_dest = MAC_Y0I;
          mul_mode = MAC_ADD;
        end
        step_t'(18): begin
          mul_a = value_t'(sums_r[1][T_EARLY].re);
          mul_b = w_minus_r;
          mul_dest = MAC_Y1R;
        end
        step_t'(19): begin
          mul_a = value_t'(sums_r[1][T_ON].re);
          mul_b = w_zero_r;
          mul_dest = MAC_Y1R;
          mul_mode = MAC_ADD;
        end
        step_t'(20): begin
          mul_a = value_t'(sums_r[1][T_LATE].re);
          mul_b = w_plus_r;
          mul_dest = MAC_Y1R;
          mul_mode = MAC_ADD;
        end
        step_t'(21): begin
          mul_a = value_t'(sums_r[1][T_EARLY].im);
          mul_b = w_minus_r;
          mul_dest = MAC_Y1I;
        end
        step_t'(22): begin
          mul_a = value_t'(sums_r[1][T_ON].im);
          mul_b = w_zero_r;
          mul_dest = MAC_Y1I;
          mul_mode = MAC_ADD;
        end
        step_t'(23): begin
          mul_a = value_t'(sums_r[1][T_LATE].im);
          mul_b = w_plus_r;
          mul_dest = MAC_Y1I;
          mul_mode = MAC_ADD;
        end

        // Derotate both halves, z = y (cos - j sin)
        step_t'(24): begin
          mul_a = y0r;
          mul_b = factor_t'(cos_r[0]);
          mul_dest = MAC_A0;
        end
        step_t'(25): begin
          mul_a = y0i;
          mul_b = factor_t'(sin_r[0]);
          mul_dest = MAC_A0;
          mul_mode = MAC_ADD;
        end
        step_t'(26): begin
          mul_a = y0i;
          mul_b = factor_t'(cos_r[0]);
          mul_dest = MAC_Q0;
        end
        step_t'(27): begin
          mul_a = y0r;
          mul_b = -factor_t'(sin_r[0]);
          mul_dest = MAC_Q0;
          mul_mode = MAC_ADD;
        end
        step_t'(28): begin
          mul_a = y1r;
          mul_b = factor_t'(cos_r[1]);
          mul_dest = MAC_A1;
        end
        step_t'(29): begin
          mul_a = y1i;
          mul_b = factor_t'(sin_r[1]);
          mul_dest = MAC_A1;
          mul_mode = MAC_ADD;
        end
        step_t'(30): begin
          mul_a = y1i;
          mul_b = factor_t'(cos_r[1]);
          mul_dest = MAC_Q1;
        end
        step_t'(31): begin
          mul_a = y1r;
          mul_b = -factor_t'(sin_r[1]);
          mul_dest = MAC_Q1;
          mul_mode = MAC_ADD;
        end

        // Take the slope of the chosen half's output against the timing offset
        step_t'(37): begin
          mul_a = value_t'(sums_r[chosen_r][T_EARLY].re);
          mul_b = d_minus_r;
          mul_dest = MAC_GR;
        end
        step_t'(38): begin
          mul_a = value_t'(sums_r[chosen_r][T_ON].re);
          mul_b = d_zero_r;
          mul_dest = MAC_GR;
          mul_mode = MAC_ADD;
        end
        step_t'(39): begin
          mul_a = value_t'(sums_r[chosen_r][T_LATE].re);
          mul_b = d_plus_r;
          mul_dest = MAC_GR;
          mul_mode = MAC_ADD;
        end
        step_t'(40): begin
          mul_a = value_t'(sums_r[chosen_r][T_EARLY].im);
          mul_b = d_minus_r;
          mul_dest = MAC_GI;
        end
        step_t'(41): begin
          mul_a = value_t'(sums_r[chosen_r][T_ON].im);
          mul_b = d_zero_r;
          mul_dest = MAC_GI;
          mul_mode = MAC_ADD;
        end
        step_t'(42): begin
          mul_a = value_t'(sums_r[chosen_r][T_LATE].im);
          mul_b = d_plus_r;
          mul_dest = MAC_GI;
          mul_mode = MAC_ADD;
        end
        // Normalise by the amplitude, the errors with the sign of the decided polarity
        step_t'(43): begin
          mul_a = g0v_r;
          mul_b = factor_t'({1'b0, recip_r});
          mul_dest = MAC_G0N;
          mul_mode = MAC_NORM;
        end
        step_t'(44): begin
          mul_a = g1v_r;
          mul_b = factor_t'({1'b0, recip_r});
          mul_dest = MAC_G1N;
          mul_mode = MAC_NORM;
        end
        step_t'(45): begin
          mul_a = q_chosen;
          mul_b = negative_r ? -factor_t'({1'b0, recip_r}) : factor_t'({1'b0, recip_r});
          mul_dest = MAC_ERRN;
          mul_mode = MAC_NORM;
        end

        // Project the slope on the chosen half's carrier
        step_t'(47): begin
          mul_a = gr;
          mul_b = factor_t'(cos_r[chosen_r]);
          mul_dest = MAC_DT;
        end
        step_t'(48): begin
          mul_a = gi;
          mul_b = factor_t'(sin_r[chosen_r]);
          mul_dest = MAC_DT;
          mul_mode = MAC_ADD;
        end
        step_t'(54): begin
          mul_a = dt;
          mul_b = negative_r ? -factor_t'({1'b0, recip_r}) : factor_t'({1'b0, recip_r});
          mul_dest = MAC_DTN;
          mul_mode = MAC_NORM;
        end
        default: ;
      endcase
    end
  end

  al_rx_demod_mac u_mac (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (i_abort),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .i_dest   (mul_dest),
      .i_mode   (mul_mode),
      .i_exp    (exp_r),
      .o_results(results)
  );

  always_comb begin
    busy_nxt = busy_r;
    pending_nxt = pending_r;
    outstanding_nxt = outstanding_r;
    late_nxt = late_r;

    if (i_go) busy_nxt = 1'b1;
    if (busy_r && step_r == STEP_SLIP) busy_nxt = 1'b0;

    // Clear the slip once the slipped symbol arrives
    if (busy_r && step_r == STEP_PHASE && slip_r != SLIP_NONE) outstanding_nxt = 1'b0;

    // Ask for a slip once the offset passes half a sample
    if (busy_r && step_r == STEP_SLIP && !outstanding_r
        && (tau_r > SLIP_LEVEL || tau_r < -SLIP_LEVEL)) begin
      pending_nxt = 1'b1;
      outstanding_nxt = 1'b1;
      late_nxt = (tau_r > SLIP_LEVEL);
    end

    // Hand the slip to the next descriptor
    if (i_slip_take) pending_nxt = 1'b0;

    if (i_abort || (i_go && i_first)) begin
      pending_nxt = 1'b0;
      outstanding_nxt = 1'b0;
    end
    if (i_abort) busy_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      pair_valid_r <= 1'b0;
      pending_r <= 1'b0;
      outstanding_r <= 1'b0;
      late_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      step_r <= (i_go || !busy_r) ? '0 : step_r + 1'b1;
      pair_valid_r <= busy_r && step_r == STEP_FINISH && !i_abort;
      pending_r <= pending_nxt;
      outstanding_r <= outstanding_nxt;
      late_r <= late_nxt;
    end
  end

  // Latch the symbol's inputs
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      sums_r <= i_sums;
      long_r <= i_long;
      hop_r  <= i_hop;
      slip_r <= i_slip;
      new_weights_r <= i_new_weights;
    end
    if (i_go) begin
      first_r <= i_first;
      payload_first_r <= i_payload_first;
    end
  end

  // Run the loops and decisions, one step at a time
  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      case (step_r)
        STEP_PHASE: begin
          if (first_r) begin
            theta_r <= {i_init_phase, (TURN_W - PHASE_IN_W)'(0)};
            freq_r <= freq_init;
            corr_r <= '0;
            tau_r <= tau_init;
            drift_r <= drift_init;
            tau_corr_r <= '0;
          end
          advance_base_r <= advance_base;
          advance_slip_r <= advance_slip;
          advance_carry_r <= (slip_r == SLIP_EARLY);
          tau_base_r <= tau_base;
          prev_long_r <= long_r;
        end
        STEP_ADVANCE: begin
          advance_r  <= advance_base_r + advance_slip_r + phase_t'(advance_carry_r);
          tau_step_r <= tau_base_r + tau_corr_r;
        end
        STEP_SUM: advance_sum_r <= advance_r + phase_t'(corr_r);
        STEP_UPDATE: begin
          if (!first_r) begin
            theta_r <= theta_r + advance_sum_r;
            tau_r   <= tau_r + tau_step_r;
          end
        end
        STEP_CENTRE: begin
          centre_base_r <= centre_base;
          centre_hop_r <= centre_hop;
          centre_half_r <= centre_half;
          if (tau_r > TAU_LIMIT) tau_w_r <= WEIGHT_ONE;
          else if (tau_r < -TAU_LIMIT) tau_w_r <= -WEIGHT_ONE;
          else tau_w_r <= factor_t'(tau_r >>> (TAU_FRAC - WEIGHT_FRAC));
        end
        STEP_OFFSET: centre_off_r <= phase_t'(centre_base_r) + phase_t'(centre_hop_r);
        STEP_HALF0: half_theta_r[0] <= theta_r + centre_off_r;
        STEP_HALF1: half_theta_r[1] <= half_theta_r[0] + phase_t'(centre_half_r);
        STEP_TRIG: begin
          for (int half = 0; half < 2; half++) begin
            cos_r[half] <= sine(trig_index[half] + TRIG_INDEX_W'(64));
            sin_r[half] <= sine(trig_index[half]);
          end
        end
        STEP_WEIGHTS: begin
          w_minus_r <= (tau2 - tau_w_r) >>> 1;
          w_zero_r  <= WEIGHT_ONE - tau2;
          w_plus_r  <= (tau2 + tau_w_r) >>> 1;
          d_minus_r <= tau_w_r - WEIGHT_HALF;
          d_zero_r  <= -(tau_w_r <<< 1);
          d_plus_r  <= tau_w_r + WEIGHT_HALF;
        end
        STEP_MAG0: begin
          mag0_r <= abs_value(a0);
          minus_a0_r <= -a0;
        end
        STEP_MAG1: mag1_r <= abs_value(a1);
        STEP_DECIDE: begin
          chosen_r <= (mag1_r > mag0_r);
          mag_chosen_r <= (mag1_r > mag0_r) ? mag1_r : mag0_r;
          negative_r <= (mag1_r > mag0_r) ? a1[MUL_A_W-1] : a0[MUL_A_W-1];
          g0v_r <= mag1_r - mag0_r;
          g1v_r <= minus_a0_r - a1;
          amp_r <= amp_start;
        end
        STEP_RECIP: begin
          recip_r <= RECIPROCAL[amp_index];
          exp_r <= amp_exp;
          amp_step_r <= (mag_chosen_r - value_t'(amp_r)) >>> AMP_SHIFT;
        end
        STEP_CLAMP: begin
          err_clamped_r <= limit_one(results.errn);
          dt_clamped_r  <= limit_one(results.dtn);
        end
        STEP_GAINS: begin
          corr_r <= freq_t'(err_clamped_r) <<< KP_SHIFT;
          freq_gain_r <= freq_t'(err_clamped_r) <<< (long_r ? KI_SHIFT_LONG : KI_SHIFT_SHORT);
          tau_corr_r <= tau_t'(dt_clamped_r) <<< TAU_KP_SHIFT;
          drift_gain_r <= tau_t'(dt_clamped_r) <<< (long_r ? TAU_KI_SHIFT_LONG : TAU_KI_SHIFT_SHORT);
        end
        STEP_FINISH: begin
          freq_r  <= freq_r + freq_gain_r;
          drift_r <= drift_r + drift_gain_r;
          amp_r   <= amp_t'(value_t'(amp_r) + amp_step_r);
        end

        // Limit the drift to what one slip per symbol in flight can follow. The drift handed
        // over starts from the carrier estimate, but a false SFD can still give one far beyond
        // any clock offset, and tau would then outrun the slips.
        STEP_SLIP: begin
          if (drift_r > DRIFT_LIMIT) drift_r <= DRIFT_LIMIT;
          else if (drift_r < -DRIFT_LIMIT) drift_r <= -DRIFT_LIMIT;
        end
        default:   ;
      endcase
    end
  end

  // Form the soft pair
  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == STEP_CLAMP) begin
      o_g0 <= soft_of(results.g0n);
      o_g1 <= soft_of(results.g1n);
    end
  end

  assign o_busy = busy_r;
  assign o_pair_valid = pair_valid_r;
  assign o_slip_req = pending_r;
  assign o_slip_late = late_r;

`ifndef SYNTHESIS
  // One symbol at a time, and its sums stay until it has used them
  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_go |-> !busy_r);
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_load |-> !busy_r);
  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> step_r <= STEP_SLIP);
  a_pair_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair_valid |=> !o_pair_valid);

  // A slip is asked once, taken once and seen once
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slip_take |-> pending_r);
  a_pending_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> outstanding_r);

  // Soft values within the decoder's range, and a usable amplitude
  a_soft_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pair_valid |-> o_g0 >= SOFT_LOW && o_g1 >= SOFT_LOW);
  a_amp_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && step_r == STEP_RECIP |-> amp_r != '0);
  a_tau_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && step_r != STEP_PHASE |-> tau_r <= TAU_BOUND && tau_r >= -TAU_BOUND);
  a_drift_limited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && step_r == STEP_PHASE && !first_r
                   |-> drift_r <= DRIFT_LIMIT && drift_r >= -DRIFT_LIMIT);
`endif

endmodule
