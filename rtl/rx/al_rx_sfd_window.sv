// Rake window weight reloads and final first path

module al_rx_sfd_window
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int H_W      = 12,
    localparam int D_W      = H_W + 1,
    localparam int RAKE_W   = $clog2(RAKE_TAPS),
    localparam int SPAN_W   = $clog2(RAKE_TAPS + 2),
    localparam int ANGLE_W  = 16,
    localparam int GAIN_W   = 16,
    localparam int FRAC_W   = 6,
    localparam int PEAK_W   = 16,
    localparam int OFFSET_W = 18,
    localparam int COUNT_W  = 12,
    localparam int STREAM_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window settings
    input logic [THRESHOLD_W-1:0] i_fp_threshold,
    input logic [    NOISE_W-1:0] i_noise_multiple,

    // Weights of the channel estimate, taken at the load
    input logic                          i_load,
    input logic [RAKE_TAPS-1:0][H_W-1:0] i_h_re,
    input logic [RAKE_TAPS-1:0][H_W-1:0] i_h_im,
    input logic [RAKE_TAPS-1:0][D_W-1:0] i_d_re,
    input logic [RAKE_TAPS-1:0][D_W-1:0] i_d_im,
    input logic [   GAIN_W-1:0]          i_gain,

    // Bank results of each rake symbol, the window's taps and one beyond each end
    input logic                         i_beat_valid,
    input logic        [    SPAN_W-1:0] i_beat_tap,
    input logic signed [BANK_ACC_W-1:0] i_beat_re,
    input logic signed [BANK_ACC_W-1:0] i_beat_im,

    // Predicted phase of the symbol whose beats were taken last
    input logic                      i_phase_valid,
    input logic signed [ANGLE_W-1:0] i_phase,

    // Add that symbol with its sign and the path's offset on its grid (samples x 2^-12)
    input logic                       i_add,
    input logic                       i_add_negative,
    input logic signed [OFFSET_W-1:0] i_add_offset,

    // The SFD was found at the symbol of the last add
    input logic i_final,

    // Weights in use
    output logic [RAKE_TAPS-1:0][H_W-1:0] o_h_re,
    output logic [RAKE_TAPS-1:0][H_W-1:0] o_h_im,
    output logic [RAKE_TAPS-1:0][D_W-1:0] o_d_re,
    output logic [RAKE_TAPS-1:0][D_W-1:0] o_d_im,
    output logic [   GAIN_W-1:0]          o_gain,
    output logic                          o_reloading,

    // Power of reloaded weights on the summed path, the noise floor's part taken out, and their
    // scale, for the predicted rake response
    output logic                  o_reference,
    output logic [2*H_W+RAKE_W:0] o_power,
    output logic [           4:0] o_shift,

    // Every weight load once more as a stream, the final one flagged
    output logic                       o_cir_valid,
    output logic                       o_cir_final,
    output logic        [  RAKE_W-1:0] o_cir_tap,
    output logic signed [STREAM_W-1:0] o_cir_re,
    output logic signed [STREAM_W-1:0] o_cir_im,

    // First path on the whole sum, held from o_final_done
    output logic                       o_final_done,
    output logic        [  RAKE_W-1:0] o_fp_rake,
    output logic signed [  FRAC_W-1:0] o_fp_frac,
    output logic        [  PEAK_W-1:0] o_fp_peak,
    output logic signed [OFFSET_W-1:0] o_mean_offset,
    output logic        [ COUNT_W-1:0] o_count,
    output logic        [ COUNT_W-1:0] o_reloads
);

  // Sums over up to 2,800 symbols
  localparam int SUM_W = 25;
  localparam int MAG_W = SUM_W + 1;
  localparam int FLOOR_SUM_W = MAG_W + RAKE_W;
  localparam int NOISE_T_W = MAG_W + NOISE_W - NOISE_FRAC;
  localparam int SHIFT_W = 5;
  localparam int SQUARE_W = 2 * D_W;
  localparam int PH_W = 2 * H_W + 1 + RAKE_W;
  localparam int PD_W = 2 * D_W + 1 + RAKE_W;
  localparam int GAIN_FRAC = 12;
  localparam int GAIN_NUM_W = PH_W + 2 + GAIN_FRAC;
  localparam int OFFSET_SUM_W = OFFSET_W + COUNT_W;
  localparam int FLOOR_FRAC = 4;
  localparam int FLOOR_H_W = 16;
  localparam int NOISE_PW_W = 2 * FLOOR_H_W - 2 * FLOOR_FRAC + RAKE_W + 1;
  localparam int NOISE_STEPS = RAKE_W + 1;
  localparam int MEAN_Q_W = OFFSET_W;
  localparam int LAST_PASS = RAKE_TAPS;
  localparam logic [3:0] THRESHOLD_READY = 4'(THRESHOLD_W);
  localparam logic [3:0] SETTLE_LAST = THRESHOLD_READY + 4'd1;

  localparam logic signed [H_W-1:0] H_MAX = {1'b0, {(H_W - 1) {1'b1}}};
  localparam logic signed [H_W-1:0] H_MIN = {1'b1, {(H_W - 1) {1'b0}}};
  localparam logic [RAKE_W-1:0] LAST_TAP = RAKE_W'(RAKE_TAPS - 1);
  localparam logic [SPAN_W-1:0] SPAN_LAST = SPAN_W'(RAKE_TAPS + 1);
  localparam logic signed [FRAC_W-1:0] FRAC_MAX = {1'b0, {(FRAC_W - 1) {1'b1}}};

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_RUN    = 4'd1,
    ST_ADD    = 4'd2,
    ST_SETTLE = 4'd3,
    ST_THRESH = 4'd4,
    ST_RELOAD = 4'd5,
    ST_PREP   = 4'd6,
    ST_DIVIDE = 4'd7,
    ST_GAIN   = 4'd8,
    ST_FINAL  = 4'd9,
    ST_DONE   = 4'd10
  } state_e;

  // Scale a sum to a weight: add the rounding half in one stage, shift and saturate in the next
  function automatic logic signed [SUM_W:0] round_half(sum_t value, logic [SHIFT_W-1:0] shift);
    logic signed [SUM_W:0] half;
    half = (shift == '0) ? '0 : ((SUM_W + 1)'(1) <<< (shift - 1'b1));
    round_half = (SUM_W + 1)'(value) + half;
  endfunction

  function automatic logic signed [H_W-1:0] scale(logic signed [SUM_W:0] value,
                                                  logic [SHIFT_W-1:0] shift);
    logic signed [SUM_W:0] shifted;
    shifted = value >>> shift;
    if (shifted > (SUM_W + 1)'(H_MAX)) begin
      scale = H_MAX;
    end else if (shifted < (SUM_W + 1)'(H_MIN)) begin
      scale = H_MIN;
    end else begin
      scale = H_W'(shifted);
    end
  endfunction

  state_e                              state_r;
  state_e                              state_nxt;
  logic        [      THRESHOLD_W-1:0] fp_threshold_r;
  logic        [          NOISE_W-1:0] noise_multiple_r;

  // Count and offsets of the summed symbols
  logic        [          COUNT_W-1:0] count_r;
  logic signed [     OFFSET_SUM_W-1:0] offset_sum_r;
  logic signed [         OFFSET_W-1:0] add_offset_r;
  logic                                add_first_r;
  logic                                final_r;

  // Window sum results and the magnitudes
  logic                                mag_valid;
  logic        [           SPAN_W-1:0] mag_tap;
  logic        [            MAG_W-1:0] mag_new;
  logic        [            MAG_W-1:0] mag_r            [RAKE_TAPS];
  logic        [            MAG_W-1:0] mag_before_r;
  logic        [            MAG_W-1:0] mag_after_r;
  logic                                pass_done;
  logic        [            MAG_W-1:0] max_mag;
  logic        [           RAKE_W-1:0] max_tap;
  logic        [            SUM_W-1:0] largest;
  logic        [      FLOOR_SUM_W-1:0] floor_sum;
  sum_t                                read_re;
  sum_t                                read_im;
  logic        [          COUNT_W-1:0] reloads_r;

  // Thresholds and the weights' scale
  logic        [            MAG_W-1:0] floor_r;
  logic        [          SHIFT_W-1:0] shift_r;
  logic        [                  3:0] settle_r;
  logic        [MAG_W+THRESHOLD_W-1:0] fraction_acc_r;
  logic        [    MAG_W+NOISE_W-1:0] noise_acc_r;
  logic        [            MAG_W-1:0] fraction_t_r;
  logic        [        NOISE_T_W-1:0] noise_t_r;
  logic                                reload_due;

  // Reload pass: read, weight, difference, squares, powers
  logic                                q_run_r;
  logic        [             RAKE_W:0] q_issue_r;
  logic                                q1_valid_r;
  logic        [             RAKE_W:0] q1_pos_r;
  logic signed [              SUM_W:0] q1_re_r;
  logic signed [              SUM_W:0] q1_im_r;
  logic                                q1_keep_r;
  logic                                q2_valid_r;
  logic        [             RAKE_W:0] q2_pos_r;
  logic signed [              H_W-1:0] h_cur_re_r;
  logic signed [              H_W-1:0] h_cur_im_r;
  logic signed [              H_W-1:0] h_prev_re_r;
  logic signed [              H_W-1:0] h_prev_im_r;
  logic signed [              H_W-1:0] h_prev2_re_r;
  logic signed [              H_W-1:0] h_prev2_im_r;
  logic                                q3_valid_r;
  logic        [             RAKE_W:0] q3_pos_r;
  logic signed [              D_W-1:0] d_new_re_r;
  logic signed [              D_W-1:0] d_new_im_r;
  logic        [         SQUARE_W-1:0] sq_h_re_r;
  logic        [         SQUARE_W-1:0] sq_h_im_r;
  logic                                q4_valid_r;
  logic                                q4_last_r;
  logic        [         SQUARE_W-1:0] sq_d_re_r;
  logic        [         SQUARE_W-1:0] sq_d_im_r;
  logic                                q5_valid_r;
  logic                                q5_last_r;
  logic        [             PH_W-1:0] power_h_r;
  logic        [             RAKE_W:0] keep_count_r;
  logic        [        FLOOR_H_W-1:0] floor_h_r;
  logic        [      2*FLOOR_H_W-1:0] floor_square_r;
  logic        [       NOISE_PW_W-1:0] noise_power_r;
  logic        [       NOISE_PW_W-1:0] noise_part_r;
  logic        [       NOISE_PW_W-1:0] noise_sum_r;
  logic        [         NOISE_PW_W:0] noise_left_r;
  logic        [             RAKE_W:0] noise_count_r;
  logic        [                  3:0] noise_step_r;
  logic        [             PH_W-1:0] response_r;
  logic                                reference_r;
  logic        [             PD_W-1:0] power_d_r;
  logic                                q_done_r;
  logic                                q_seen_r;

  // Weights in use
  logic signed [              H_W-1:0] h_re_r           [RAKE_TAPS];
  logic signed [              H_W-1:0] h_im_r           [RAKE_TAPS];
  logic signed [              D_W-1:0] d_re_r           [RAKE_TAPS];
  logic signed [              D_W-1:0] d_im_r           [RAKE_TAPS];
  logic        [           GAIN_W-1:0] gain_r;

  // Dividers: gain or fraction, mean offset, peak
  logic                                div_a_start;
  logic        [       GAIN_NUM_W-1:0] div_a_num_r;
  logic        [             PD_W-1:0] div_a_den_r;
  logic                                div_a_busy;
  logic                                div_a_done;
  logic        [           GAIN_W-1:0] div_a_quotient;
  logic                                div_a_saturated;
  logic                                div_b_start;
  logic                                div_b_busy;
  logic                                div_b_done;
  logic        [         MEAN_Q_W-1:0] div_b_quotient;
  logic                                div_b_saturated;
  logic                                div_c_start;
  logic                                div_c_busy;
  logic                                div_c_done;
  logic        [           PEAK_W-1:0] div_c_quotient;
  logic                                div_c_saturated;

  // Final decision
  logic        [                  3:0] f_step_r;
  logic        [        RAKE_TAPS-1:0] qualify_r;
  logic        [           RAKE_W-1:0] first;
  logic        [           RAKE_W-1:0] fp_r;
  logic        [            MAG_W-1:0] left_r;
  logic        [            MAG_W-1:0] centre_r;
  logic        [            MAG_W-1:0] right_r;
  logic        [            MAG_W+1:0] curve_r;
  logic                                slope_negative_r;
  logic        [            MAG_W-1:0] slope;
  logic        [            MAG_W-1:0] rise_r;
  logic        [            MAG_W-1:0] fall_r;
  logic                                flat_r;
  logic                                frac_pending_r;
  logic                                mean_pending_r;
  logic                                peak_pending_r;
  logic                                mean_negative_r;
  logic signed [           FRAC_W-1:0] fp_frac_r;
  logic signed [         OFFSET_W-1:0] mean_r;
  logic        [           PEAK_W-1:0] fp_peak_r;
  logic                                final_done_r;

  // Stream of the weights
  logic                                stream_r;
  logic                                stream_final_r;
  logic        [           RAKE_W-1:0] stream_tap_r;
  logic                                stream_start;

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (i_load) state_nxt = ST_RUN;
      ST_RUN:    if (i_add) state_nxt = ST_ADD;
      ST_ADD:    if (pass_done) state_nxt = ST_SETTLE;
      ST_SETTLE: state_nxt = ST_THRESH;
      ST_THRESH: begin
        if (settle_r == SETTLE_LAST) begin
          if (final_r) begin
            state_nxt = ST_FINAL;
          end else if (reload_due) begin
            state_nxt = ST_RELOAD;
          end else begin
            state_nxt = ST_RUN;
          end
        end
      end
      ST_RELOAD: if (q_done_r) state_nxt = ST_PREP;
      ST_PREP:   state_nxt = ST_DIVIDE;
      ST_DIVIDE: state_nxt = ST_GAIN;
      ST_GAIN:   if (div_a_done) state_nxt = ST_RUN;
      ST_FINAL: begin
        if (q_seen_r && !frac_pending_r && !mean_pending_r && !peak_pending_r && f_step_r == 4'd6) begin
          state_nxt = ST_DONE;
        end
      end
      ST_DONE:   ;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= ST_IDLE;
    end else if (i_load) begin
      state_r <= ST_RUN;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Take the settings at the load, next to the products that use them
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      fp_threshold_r   <= i_fp_threshold;
      noise_multiple_r <= i_noise_multiple;
    end
  end

  // Take the symbol's count and offset at the add
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      count_r      <= '0;
      offset_sum_r <= '0;
      final_r      <= 1'b0;
    end else if (state_r == ST_RUN && i_add) begin
      count_r      <= count_r + 1'b1;
      add_offset_r <= i_add_offset;
    end else if (add_first_r) begin
      offset_sum_r <= offset_sum_r + OFFSET_SUM_W'(add_offset_r);
    end
    if (i_final) begin
      final_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    add_first_r <= state_r == ST_RUN && i_add && !i_load;
  end

  // Add each symbol into the window sum
  al_rx_sfd_window_sum #(
      .ANGLE_W(ANGLE_W),
      .SUM_W  (SUM_W)
  ) u_sum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_load        (i_load),
      .i_beat_valid  (i_beat_valid),
      .i_beat_tap    (i_beat_tap),
      .i_beat_re     (i_beat_re),
      .i_beat_im     (i_beat_im),
      .i_phase_valid (i_phase_valid),
      .i_phase       (i_phase),
      .i_add         (state_r == ST_RUN && i_add),
      .i_add_negative(i_add_negative),
      .i_alternate   (count_r[0]),
      .i_pass        (state_r == ST_ADD),
      .i_read_tap    (RAKE_W'(q_issue_r)),
      .o_read_re     (read_re),
      .o_read_im     (read_im),
      .o_mag_valid   (mag_valid),
      .o_mag_tap     (mag_tap),
      .o_mag         (mag_new),
      .o_pass_done   (pass_done),
      .o_max         (max_mag),
      .o_max_tap     (max_tap),
      .o_largest     (largest),
      .o_floor_sum   (floor_sum)
  );

  // Keep every tap's magnitude, and apart from them the taps beyond the window's ends
  always_ff @(posedge i_clk) begin
    if (mag_valid && mag_tap == '0) begin
      mag_before_r <= mag_new;
    end
    if (mag_valid && mag_tap == SPAN_LAST) begin
      mag_after_r <= mag_new;
    end
    for (int k = 0; k < RAKE_TAPS; k++) begin
      if (mag_valid && mag_tap == SPAN_W'(k + 1)) begin
        mag_r[k] <= mag_new;
      end
    end
  end

  // Noise floor, scale and thresholds. The products take two cycles from the settled inputs.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETTLE) begin
      floor_r <= MAG_W'(floor_sum >> RAKE_W);
      shift_r <= '0;
      for (int b = 0; b < SUM_W; b++) begin
        if (largest[b] && b >= H_W - 1) begin
          shift_r <= SHIFT_W'(b - (H_W - 2));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r != ST_THRESH) begin
      settle_r <= '0;
    end else begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // Multiply the strongest magnitude by the fraction and the floor by the multiple, one bit of each
  // setting a cycle from the top, because the 26-bit operands leave no room for a product in a cycle
  always_ff @(posedge i_clk) begin
    if (state_r != ST_THRESH) begin
      fraction_acc_r <= '0;
      noise_acc_r    <= '0;
    end else if (settle_r < THRESHOLD_READY) begin
      fraction_acc_r <= (fraction_acc_r << 1)
          + (fp_threshold_r[3'(THRESHOLD_W - 1 - settle_r)] ? (MAG_W + THRESHOLD_W)'(max_mag) : '0);
      noise_acc_r    <= (noise_acc_r << 1)
          + (noise_multiple_r[3'(NOISE_W - 1 - settle_r)] ? (MAG_W + NOISE_W)'(floor_r) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_THRESH && settle_r == THRESHOLD_READY) begin
      fraction_t_r <= MAG_W'(fraction_acc_r >> THRESHOLD_W);
      noise_t_r    <= NOISE_T_W'(noise_acc_r >> NOISE_FRAC);
    end
  end

  // Reload when the count reaches 32, 64 and every further multiple of 64
  assign reload_due = count_r == COUNT_W'(32) || count_r == COUNT_W'(64)
      || (count_r >= COUNT_W'(128) && count_r[5:0] == '0);

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      reloads_r <= '0;
    end else if (state_r == ST_GAIN && div_a_done) begin
      reloads_r <= reloads_r + 1'b1;
    end
  end

  // Reload pass over taps 0 to 31 and one zero tap after them for the last difference. The strongest
  // tap is always kept, so a weak sum still leaves the rake a weight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      q_run_r    <= 1'b0;
      q1_valid_r <= 1'b0;
      q2_valid_r <= 1'b0;
      q3_valid_r <= 1'b0;
      q4_valid_r <= 1'b0;
      q5_valid_r <= 1'b0;
      q_done_r   <= 1'b0;
    end else begin
      if (state_r == ST_THRESH && settle_r == SETTLE_LAST && (final_r || reload_due)) begin
        q_run_r <= 1'b1;
      end else if (q_issue_r == (RAKE_W + 1)'(LAST_PASS)) begin
        q_run_r <= 1'b0;
      end
      q1_valid_r <= q_run_r;
      q2_valid_r <= q1_valid_r;
      q3_valid_r <= q2_valid_r;
      q4_valid_r <= q3_valid_r;
      q5_valid_r <= q4_valid_r;
      q_done_r   <= q5_valid_r && q5_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!q_run_r) begin
      q_issue_r <= '0;
    end else begin
      q_issue_r <= q_issue_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    logic in_window;
    in_window = !q_issue_r[RAKE_W];
    q1_pos_r <= q_issue_r;
    q1_re_r <= in_window ? round_half(read_re, shift_r) : '0;
    q1_im_r <= in_window ? round_half(read_im, shift_r) : '0;
    q1_keep_r <= in_window && (NOISE_T_W'(mag_r[RAKE_W'(q_issue_r)]) >= noise_t_r
        || RAKE_W'(q_issue_r) == max_tap);
  end

  // Noise power that the kept taps carry in weight units, 4/pi times the floor's square per tap, with
  // the floor in weight units and 4 fractional bits. The floor and scale are steady from the settle
  // step, and the count is final when the pass ends.
  always_ff @(posedge i_clk) begin
    logic [MAG_W+FLOOR_FRAC-1:0] floor_scaled;
    floor_scaled = (MAG_W + FLOOR_FRAC)'(floor_r) << FLOOR_FRAC >> shift_r;
    floor_h_r      <= (floor_scaled >> FLOOR_H_W) != '0 ? '1 : FLOOR_H_W'(floor_scaled);
    floor_square_r <= floor_h_r * floor_h_r;
    if (state_r == ST_THRESH) begin
      keep_count_r <= '0;
    end else if (q1_valid_r && q1_keep_r) begin
      keep_count_r <= keep_count_r + 1'b1;
    end
  end

  // Multiply the floor's square, its 8 fractional bits dropped, by the count one bit a step from the
  // divide step on, then take 4/pi of it as 1 + 1/4 + 1/64 in two more steps and the response in a
  // third, from a difference formed every cycle. The steps end long before the gain's division, and
  // the weights' power stays until the next symbol's settle step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      noise_step_r <= '0;
    end else if (state_r == ST_DIVIDE) begin
      noise_step_r <= 4'd1;
    end else if (noise_step_r != '0) begin
      noise_step_r <= (noise_step_r == 4'(NOISE_STEPS + 5)) ? '0 : noise_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DIVIDE) begin
      noise_part_r  <= NOISE_PW_W'(floor_square_r >> (2 * FLOOR_FRAC));
      noise_count_r <= keep_count_r;
      noise_power_r <= '0;
    end else if (noise_step_r != '0 && noise_step_r <= 4'(NOISE_STEPS)) begin
      noise_part_r  <= noise_part_r << 1;
      noise_count_r <= noise_count_r >> 1;
      if (noise_count_r[0]) begin
        noise_power_r <= noise_power_r + noise_part_r;
      end
    end
    if (noise_step_r == 4'(NOISE_STEPS + 1)) begin
      noise_sum_r <= noise_power_r + (noise_power_r >> 2);
    end
    if (noise_step_r == 4'(NOISE_STEPS + 2)) begin
      noise_sum_r <= noise_sum_r + (noise_power_r >> 6);
    end
    noise_left_r <= {1'b0, NOISE_PW_W'(power_h_r)} - {1'b0, noise_sum_r};
    if (noise_step_r == 4'(NOISE_STEPS + 4)) begin
      response_r <= noise_left_r[NOISE_PW_W] ? '0 : PH_W'(noise_left_r[NOISE_PW_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      reference_r <= 1'b0;
    end else begin
      reference_r <= noise_step_r == 4'(NOISE_STEPS + 5);
    end
  end

  // Weight of the tap, then the difference of its neighbours and the squares
  always_ff @(posedge i_clk) begin
    logic signed [H_W-1:0] weight_re;
    logic signed [H_W-1:0] weight_im;
    weight_re = q1_keep_r ? scale(q1_re_r, shift_r) : '0;
    weight_im = q1_keep_r ? scale(q1_im_r, shift_r) : '0;
    q2_pos_r <= q1_pos_r;
    if (state_r == ST_THRESH) begin
      h_cur_re_r  <= '0;
      h_cur_im_r  <= '0;
      h_prev_re_r <= '0;
      h_prev_im_r <= '0;
    end else if (q1_valid_r) begin
      h_cur_re_r   <= weight_re;
      h_cur_im_r   <= weight_im;
      h_prev_re_r  <= h_cur_re_r;
      h_prev_im_r  <= h_cur_im_r;
      h_prev2_re_r <= h_prev_re_r;
      h_prev2_im_r <= h_prev_im_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q3_pos_r   <= q2_pos_r;
    d_new_re_r <= D_W'(h_cur_re_r) - D_W'(h_prev2_re_r);
    d_new_im_r <= D_W'(h_cur_im_r) - D_W'(h_prev2_im_r);
    sq_h_re_r  <= SQUARE_W'(h_cur_re_r * h_cur_re_r);
    sq_h_im_r  <= SQUARE_W'(h_cur_im_r * h_cur_im_r);
    q4_last_r  <= q3_pos_r == (RAKE_W + 1)'(LAST_PASS);
    sq_d_re_r  <= q3_pos_r != '0 ? SQUARE_W'(d_new_re_r * d_new_re_r) : '0;
    sq_d_im_r  <= q3_pos_r != '0 ? SQUARE_W'(d_new_im_r * d_new_im_r) : '0;
    q5_last_r  <= q4_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_THRESH) begin
      power_h_r <= '0;
      power_d_r <= '0;
    end else begin
      if (q3_valid_r) begin
        power_h_r <= power_h_r + PH_W'(sq_h_re_r) + PH_W'(sq_h_im_r);
      end
      if (q4_valid_r) begin
        power_d_r <= power_d_r + PD_W'(sq_d_re_r) + PD_W'(sq_d_im_r);
      end
    end
  end

  // Write the weights in use
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int k = 0; k < RAKE_TAPS; k++) begin
        h_re_r[k] <= $signed(i_h_re[k]);
        h_im_r[k] <= $signed(i_h_im[k]);
        d_re_r[k] <= $signed(i_d_re[k]);
        d_im_r[k] <= $signed(i_d_im[k]);
      end
    end else begin
      if (q2_valid_r && !q2_pos_r[RAKE_W]) begin
        h_re_r[RAKE_W'(q2_pos_r)] <= h_cur_re_r;
        h_im_r[RAKE_W'(q2_pos_r)] <= h_cur_im_r;
      end
      if (q3_valid_r && q3_pos_r != '0) begin
        d_re_r[RAKE_W'(q3_pos_r-1'b1)] <= d_new_re_r;
        d_im_r[RAKE_W'(q3_pos_r-1'b1)] <= d_new_im_r;
      end
    end
  end

  // Gain of the timing detector, 0.75 times 2 P_h / P_d with 12 fractional bits, and later the
  // first path's fraction, on one divider whose operands are registered a step ahead
  always_ff @(posedge i_clk) begin
    if (state_r == ST_PREP) begin
      div_a_num_r <= (GAIN_NUM_W'(power_h_r) + (GAIN_NUM_W'(power_h_r) << 1)) << (GAIN_FRAC - 1);
      div_a_den_r <= power_d_r;
    end else if (state_r == ST_FINAL && f_step_r == 4'd4) begin
      div_a_num_r <= (GAIN_NUM_W'(slope) << 5) + GAIN_NUM_W'(curve_r);
      div_a_den_r <= PD_W'(curve_r) << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      gain_r <= i_gain;
    end else if (state_r == ST_GAIN && div_a_done) begin
      gain_r <= div_a_quotient;
    end
  end

  assign div_a_start = state_r == ST_DIVIDE || state_r == ST_FINAL && f_step_r == 4'd5 && !flat_r;

  al_rx_chest_divider #(
      .NUM_W(GAIN_NUM_W),
      .DEN_W(PD_W),
      .QUO_W(GAIN_W)
  ) u_div_a (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (div_a_start),
      .i_num      (div_a_num_r),
      .i_den      (div_a_den_r),
      .o_busy     (div_a_busy),
      .o_done     (div_a_done),
      .o_quotient (div_a_quotient),
      .o_saturated(div_a_saturated)
  );

  // Final decision on the whole sum: earliest local peak above both thresholds, else the strongest.
  // The peak test reads zero beyond the window, so a first path that has moved past an end tap is
  // still taken there and not lost to a later path. The taps beyond the ends only place it, with a
  // fraction that may pass half a sample and is held to 31/32.
  always_ff @(posedge i_clk) begin
    if (state_r != ST_FINAL) begin
      f_step_r <= '0;
    end else if (f_step_r != 4'd6) begin
      f_step_r <= f_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RAKE_TAPS; k++) begin
      logic [MAG_W-1:0] earlier;
      logic [MAG_W-1:0] later;
      earlier = (k == 0) ? '0 : mag_r[(k+RAKE_TAPS-1)%RAKE_TAPS];
      later   = (k == RAKE_TAPS - 1) ? '0 : mag_r[(k+1)%RAKE_TAPS];
      qualify_r[k] <= mag_r[k] > earlier && mag_r[k] >= later && mag_r[k] >= fraction_t_r
          && NOISE_T_W'(mag_r[k]) >= noise_t_r;
    end
  end

  always_comb begin
    first = max_tap;
    for (int k = RAKE_TAPS - 1; k >= 0; k--) begin
      if (qualify_r[k]) begin
        first = RAKE_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FINAL && f_step_r == 4'd1) begin
      fp_r <= first;
    end
    if (state_r == ST_FINAL && f_step_r == 4'd2) begin
      left_r   <= (fp_r == '0) ? mag_before_r : mag_r[fp_r-1'b1];
      centre_r <= mag_r[fp_r];
      right_r  <= (fp_r == LAST_TAP) ? mag_after_r : mag_r[fp_r+1'b1];
    end
    if (state_r == ST_FINAL && f_step_r == 4'd3) begin
      curve_r <= ((MAG_W + 2)'(centre_r) << 1) - (MAG_W + 2)'(left_r) - (MAG_W + 2)'(right_r);
      slope_negative_r <= right_r < left_r;
      rise_r <= right_r - left_r;
      fall_r <= left_r - right_r;
      flat_r <= ((MAG_W + 2)'(centre_r) << 1) <= (MAG_W + 2)'(left_r) + (MAG_W + 2)'(right_r);
    end
  end

  // Form both differences beside the compare and pick one a step later, to keep the compare off the
  // subtraction
  assign slope = slope_negative_r ? fall_r : rise_r;

  // Track the three divisions of the final decision
  assign div_b_start = state_r == ST_FINAL && f_step_r == 4'd0;
  assign div_c_start = state_r == ST_FINAL && f_step_r == 4'd3;

  always_ff @(posedge i_clk) begin
    if (state_r != ST_FINAL) begin
      frac_pending_r <= 1'b1;
      mean_pending_r <= 1'b1;
      peak_pending_r <= 1'b1;
    end else begin
      if (f_step_r == 4'd5 && flat_r) begin
        frac_pending_r <= 1'b0;
        if (slope == '0) begin
          fp_frac_r <= '0;
        end else begin
          fp_frac_r <= slope_negative_r ? -FRAC_MAX : FRAC_MAX;
        end
      end else if (div_a_done) begin
        frac_pending_r <= 1'b0;
        if (div_a_quotient > GAIN_W'(FRAC_MAX)) begin
          fp_frac_r <= slope_negative_r ? -FRAC_MAX : FRAC_MAX;
        end else begin
          fp_frac_r <= slope_negative_r ? -FRAC_W'(div_a_quotient) : FRAC_W'(div_a_quotient);
        end
      end
      if (div_b_done) begin
        mean_pending_r <= 1'b0;
        mean_r <= mean_negative_r ? -OFFSET_W'(div_b_quotient) : OFFSET_W'(div_b_quotient);
      end
      if (div_c_done) begin
        peak_pending_r <= 1'b0;
        fp_peak_r <= div_c_quotient;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_b_start) begin
      mean_negative_r <= offset_sum_r[OFFSET_SUM_W-1];
    end
  end

  al_rx_chest_divider #(
      .NUM_W(OFFSET_SUM_W),
      .DEN_W(COUNT_W),
      .QUO_W(MEAN_Q_W)
  ) u_div_b (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(i_abort),
      .i_start(div_b_start),
      .i_num      (offset_sum_r[OFFSET_SUM_W-1] ? OFFSET_SUM_W'(-offset_sum_r) : OFFSET_SUM_W'(offset_sum_r)),
      .i_den(count_r),
      .o_busy(div_b_busy),
      .o_done(div_b_done),
      .o_quotient(div_b_quotient),
      .o_saturated(div_b_saturated)
  );

  al_rx_chest_divider #(
      .NUM_W(MAG_W),
      .DEN_W(COUNT_W),
      .QUO_W(PEAK_W)
  ) u_div_c (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (div_c_start),
      .i_num      (centre_r),
      .i_den      (count_r),
      .o_busy     (div_c_busy),
      .o_done     (div_c_done),
      .o_quotient (div_c_quotient),
      .o_saturated(div_c_saturated)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      final_done_r <= 1'b0;
      q_seen_r     <= 1'b0;
    end else begin
      final_done_r <= state_r == ST_FINAL && state_nxt == ST_DONE;
      if (state_r != ST_FINAL) begin
        q_seen_r <= 1'b0;
      end else if (q_done_r) begin
        q_seen_r <= 1'b1;
      end
    end
  end

  // Stream the weights after every load
  assign stream_start = i_load || (state_r == ST_GAIN && div_a_done) || final_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      stream_r <= 1'b0;
    end else if (stream_start) begin
      stream_r <= 1'b1;
    end else if (stream_tap_r == LAST_TAP) begin
      stream_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      stream_tap_r   <= '0;
      stream_final_r <= final_done_r;
    end else if (stream_r) begin
      stream_tap_r <= stream_tap_r + 1'b1;
    end
  end

  // Outputs
  for (genvar k = 0; k < RAKE_TAPS; k++) begin : g_weights
    assign o_h_re[k] = h_re_r[k];
    assign o_h_im[k] = h_im_r[k];
    assign o_d_re[k] = d_re_r[k];
    assign o_d_im[k] = d_im_r[k];
  end

  assign o_gain = gain_r;
  assign o_reloading = q_run_r || q1_valid_r || q2_valid_r || q3_valid_r || q4_valid_r;
  assign o_reference = reference_r;
  assign o_power = response_r;
  assign o_shift = shift_r;
  assign o_cir_valid = stream_r;
  assign o_cir_final = stream_final_r;
  assign o_cir_tap = stream_tap_r;
  assign o_cir_re = STREAM_W'(h_re_r[stream_tap_r]);
  assign o_cir_im = STREAM_W'(h_im_r[stream_tap_r]);
  assign o_final_done = final_done_r;
  assign o_fp_rake = fp_r;
  assign o_fp_frac = fp_frac_r;
  assign o_fp_peak = fp_peak_r;
  assign o_mean_offset = mean_r;
  assign o_count = count_r;
  assign o_reloads = reloads_r;

`ifndef SYNTHESIS
  // One add at a time
  a_add_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_add |-> state_r == ST_RUN);

  // No beat of the next symbol arrives before the add and the reload have read the buffer and written
  // the weights
  a_beats_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_beat_valid |-> state_r inside {ST_IDLE, ST_RUN, ST_DONE});

  // The count never wraps and the sums never overflow within it
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_add |-> count_r < COUNT_W'((1 << (SUM_W - 1)) / 5793));

  // The dividers are free when started, and the gain and fraction never saturate. Only an end tap
  // places its first path past half a sample.
  a_div_a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_a_start |-> !div_a_busy);
  a_fraction_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   state_r == ST_FINAL && div_a_done |-> fp_r == '0 || fp_r == LAST_TAP
                   || !div_a_saturated && div_a_quotient <= GAIN_W'(16));
  a_mean_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) div_b_done |-> !div_b_saturated);
  a_peak_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) div_c_done |-> !div_c_saturated);
  a_div_b_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_b_start |-> !div_b_busy);
  a_div_c_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_c_start |-> !div_c_busy);

  // A final request comes while its symbol is added
  a_final_in_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_final |-> state_r == ST_ADD);

  // The stream never restarts while it runs
  a_stream_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) stream_start |-> !stream_r);
`endif

endmodule
