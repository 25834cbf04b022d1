// Phase and timing loops of the SFD unit

module al_rx_sfd_loops
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    localparam int ANGLE_W      = 16,
    localparam int DETECT_W     = 16,
    localparam int OFFSET_W     = 16,
    localparam int TAU_W        = 32,
    localparam int DRIFT_W      = 24,
    localparam int SUM_OFFSET_W = 18,
    localparam int PHASE_ACC_W  = 24
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Start of the window's rake from the channel estimate
    input logic                             i_start,
    input logic signed [       ANGLE_W-1:0] i_cfo,
    input logic signed [       ANGLE_W-1:0] i_rake_phase,
    input logic        [ BANK_SYMBOL_W-1:0] i_rake_symbol,
    input logic        [SAMPLE_INDEX_W-1:0] i_rake_base,

    // Steps of the symbol sequence
    input logic i_angle_ready,
    input logic i_detect,
    input logic i_error,
    input logic i_loops,
    input logic i_target,
    input logic i_decide,
    input logic i_carry_on,

    // Measurements of the symbol in hand
    input logic signed [       ANGLE_W-1:0] i_y_angle,
    input logic signed [      DETECT_W-1:0] i_detect_value,
    input logic                             i_detect_zero,
    input logic        [SAMPLE_INDEX_W-1:0] i_start_index,

    // Phase of the symbol for the window sum and the soft value, and its sign
    output logic                      o_sum_phase_valid,
    output logic signed [ANGLE_W-1:0] o_sum_phase,
    output logic                      o_positive,

    // Grid steps and candidate starts
    output logic                      o_step_valid,
    output logic                      o_step_late,
    output logic                      o_cand_valid,
    output logic [SAMPLE_INDEX_W-1:0] o_cand_start,

    // Loop state for the window sum, the report and the demodulator
    output logic signed [SUM_OFFSET_W-1:0] o_symbol_offset,
    output logic signed [       TAU_W-1:0] o_tau,
    output logic signed [    OFFSET_W-1:0] o_planned,
    output logic signed [     DRIFT_W-1:0] o_drift,
    output logic signed [     ANGLE_W-1:0] o_step,
    output logic signed [ PHASE_ACC_W-1:0] o_phase_acc,
    output logic signed [ PHASE_ACC_W-1:0] o_step_acc
);

  // The loop's phase starts from the first rake output, which is taken whole and never judged. The
  // gains then stay wide while the window sum is short, so the next outputs average into the phase.
  localparam int WIDE_SYMBOLS = 32;
  localparam int AGE_W = $clog2(WIDE_SYMBOLS + 1);
  localparam int PHASE_P_WIDE = 1;
  localparam int PHASE_P_SHIFT = 2;
  localparam int PHASE_I_FAST = 3;
  localparam int PHASE_I_WIDE = 4;
  localparam int PHASE_I_SHIFT = 6;
  localparam int FAST_SYMBOLS = 8;
  localparam int TIMING_P_SHIFT = 2;
  localparam int TIMING_I_SHIFT = 6;

  // Fixed-point formats
  localparam int PHASE_EXTRA = PHASE_ACC_W - ANGLE_W;
  localparam int DETECT_FRAC = 12;
  localparam int TAU_FRAC = 20;
  localparam int TAU_EXTRA = TAU_FRAC - DETECT_FRAC;
  localparam int ERROR_W = 28;
  localparam int DRIFT_PER_TURN_SHIFT = TAU_FRAC - ANGLE_W - 3;

  localparam logic signed [ANGLE_W-1:0] QUARTER = ANGLE_W'(1 << (ANGLE_W - 2));
  localparam logic [SAMPLE_INDEX_W-1:0] SYMBOL_STEP = SAMPLE_INDEX_W'(SYMBOL_SAMPLES);
  localparam logic signed [TAU_W-1:0] TAU_HALF = TAU_W'(1 << (TAU_FRAC - 1));
  localparam logic signed [ERROR_W-1:0] SUM_OFFSET_MAX = ERROR_W'((1 << (SUM_OFFSET_W - 1)) - 1);

  // Grid and candidates
  logic        [SAMPLE_INDEX_W-1:0] grid_ref_r;
  logic        [SAMPLE_INDEX_W-1:0] grid_next_r;
  logic        [ BANK_SYMBOL_W-1:0] expect_r;
  logic signed [      OFFSET_W-1:0] offset_r;
  logic signed [      DETECT_W-1:0] detect_r;
  logic signed [      OFFSET_W-1:0] target_r;
  logic signed [      OFFSET_W-1:0] planned_r;
  logic signed [      OFFSET_W-1:0] planned_nxt;
  logic                             step_valid_r;
  logic                             step_late_r;
  logic                             cand_pending_r;
  logic                             cand_valid_r;
  logic        [SAMPLE_INDEX_W-1:0] cand_start_r;

  // Phase loop
  logic signed [   PHASE_ACC_W-1:0] phase_acc_r;
  logic signed [   PHASE_ACC_W-1:0] step_acc_r;
  logic signed [       ANGLE_W-1:0] predicted;
  logic signed [       ANGLE_W-1:0] phase_error_r;
  logic signed [       ANGLE_W-1:0] first_error_r;
  logic                             sum_phase_valid_r;
  logic                             opening_r;
  logic        [         AGE_W-1:0] age_r;
  logic signed [   PHASE_ACC_W-1:0] error_wide;
  logic signed [   PHASE_ACC_W-1:0] phase_gain_term;
  logic signed [   PHASE_ACC_W-1:0] step_gain_term;
  logic                             positive;

  // Timing loop
  logic signed [       ERROR_W-1:0] timing_error_r;
  logic signed [         TAU_W-1:0] tau_r;
  logic signed [       DRIFT_W-1:0] drift_r;
  logic signed [       ERROR_W-1:0] symbol_offset_wide;

  assign predicted = ANGLE_W'(phase_acc_r >>> PHASE_EXTRA);

  // Phase of the symbol for the window sum and the soft value: the first symbol's own angle,
  // else the prediction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sum_phase_valid_r <= 1'b0;
    end else begin
      sum_phase_valid_r <= i_angle_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_angle_ready) begin
      first_error_r <= i_y_angle - predicted;
    end
  end

  // Phase error, the decided sign and the grid offset of the symbol
  always_ff @(posedge i_clk) begin
    if (i_detect) begin
      detect_r      <= i_detect_zero ? '0 : i_detect_value;
      phase_error_r <= i_y_angle - predicted;
      offset_r      <= OFFSET_W'(i_start_index - grid_ref_r);
    end
  end

  assign positive = opening_r || (phase_error_r >= -QUARTER && phase_error_r < QUARTER);

  // Mark the first symbol and count the symbols after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      opening_r <= 1'b0;
    end else if (i_start) begin
      opening_r <= 1'b1;
    end else if (i_error) begin
      opening_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      age_r <= '0;
    end else if (i_error) begin
      if (!opening_r && age_r != AGE_W'(WIDE_SYMBOLS)) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // Gains of this symbol's update
  assign error_wide = PHASE_ACC_W'(phase_error_r) <<< PHASE_EXTRA;

  always_comb begin
    if (opening_r) begin
      phase_gain_term = error_wide;
      step_gain_term  = '0;
    end else if (age_r < AGE_W'(FAST_SYMBOLS)) begin
      phase_gain_term = error_wide >>> PHASE_P_WIDE;
      step_gain_term  = error_wide >>> PHASE_I_FAST;
    end else if (age_r < AGE_W'(WIDE_SYMBOLS)) begin
      phase_gain_term = error_wide >>> PHASE_P_WIDE;
      step_gain_term  = error_wide >>> PHASE_I_WIDE;
    end else begin
      phase_gain_term = error_wide >>> PHASE_P_SHIFT;
      step_gain_term  = error_wide >>> PHASE_I_SHIFT;
    end
  end

  // Second-order phase loop, updated on symbols decided +1 and run on at the step otherwise. The
  // frequency term starts from the carrier estimate and the phase from the first rake outputs.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phase_acc_r <= PHASE_ACC_W'(i_rake_phase) <<< PHASE_EXTRA;
      step_acc_r  <= PHASE_ACC_W'(i_cfo) <<< PHASE_EXTRA;
    end else if (i_error) begin
      if (positive) begin
        phase_acc_r <= phase_acc_r + step_acc_r + phase_gain_term;
        step_acc_r  <= step_acc_r + step_gain_term;
      end else begin
        phase_acc_r <= phase_acc_r + step_acc_r;
      end
    end
  end

  // Timing loop on the path's offset from the estimate, in 2^-20 samples
  always_ff @(posedge i_clk) begin
    if (i_error) begin
      timing_error_r <= (ERROR_W'(offset_r) <<< DETECT_FRAC) + ERROR_W'(detect_r) - ERROR_W'(tau_r >>> TAU_EXTRA);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tau_r   <= '0;
      drift_r <= -(DRIFT_W'(i_cfo) <<< DRIFT_PER_TURN_SHIFT);
    end else if (i_loops) begin
      tau_r   <= tau_r + ((TAU_W'(timing_error_r) <<< TAU_EXTRA) >>> TIMING_P_SHIFT) + TAU_W'(drift_r);
      drift_r <= drift_r + DRIFT_W'((TAU_W'(timing_error_r) <<< TAU_EXTRA) >>> TIMING_I_SHIFT);
    end
  end

  // Offset of this symbol's path on its own grid, for the mean over the summed symbols
  assign symbol_offset_wide = ERROR_W'(tau_r >>> TAU_EXTRA) - (ERROR_W'(offset_r) <<< DETECT_FRAC);
  assign o_symbol_offset = (symbol_offset_wide > SUM_OFFSET_MAX) ? SUM_OFFSET_W'(SUM_OFFSET_MAX)
      : (symbol_offset_wide < -SUM_OFFSET_MAX) ? -SUM_OFFSET_W'(SUM_OFFSET_MAX)
      : SUM_OFFSET_W'(symbol_offset_wide);

  // Move the grid by a sample when the predicted offset two symbols on differs from the plan
  always_ff @(posedge i_clk) begin
    if (i_target) begin
      target_r <= OFFSET_W'((tau_r + TAU_W'(drift_r) + TAU_HALF) >>> TAU_FRAC);
    end
  end

  always_comb begin
    planned_nxt = planned_r;
    if (target_r > planned_r) begin
      planned_nxt = planned_r + 1'b1;
    end else if (target_r < planned_r) begin
      planned_nxt = planned_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= i_decide && i_carry_on && target_r != planned_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      planned_r <= '0;
    end else if (i_decide && i_carry_on) begin
      step_late_r <= target_r > planned_r;
      planned_r   <= planned_nxt;
    end
  end

  // Give the start of the symbol after the one in flight, formed from the advanced grid and plan
  // a cycle after the decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cand_pending_r <= 1'b0;
      cand_valid_r   <= 1'b0;
    end else begin
      cand_pending_r <= i_decide && i_carry_on;
      cand_valid_r   <= cand_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_pending_r) begin
      cand_start_r <= grid_next_r + SAMPLE_INDEX_W'(planned_r);
    end
  end

  // Expected grid of each rake symbol before any step
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      expect_r    <= i_rake_symbol;
      grid_ref_r  <= i_rake_base;
      grid_next_r <= i_rake_base + SYMBOL_STEP;
    end else if (i_decide) begin
      expect_r    <= expect_r + 1'b1;
      grid_ref_r  <= grid_ref_r + SYMBOL_STEP;
      grid_next_r <= grid_next_r + SYMBOL_STEP;
    end
  end

  assign o_sum_phase_valid = sum_phase_valid_r;
  assign o_sum_phase = opening_r ? predicted + first_error_r : predicted;
  assign o_positive = positive;
  assign o_step_valid = step_valid_r;
  assign o_step_late = step_late_r;
  assign o_cand_valid = cand_valid_r;
  assign o_cand_start = cand_start_r;
  assign o_tau = tau_r;
  assign o_planned = planned_r;
  assign o_drift = drift_r;
  assign o_step = ANGLE_W'(step_acc_r >>> PHASE_EXTRA);
  assign o_phase_acc = phase_acc_r;
  assign o_step_acc = step_acc_r;

`ifndef SYNTHESIS
  // The next symbol's grid is kept beside the grid of the symbol in flight
  a_grid_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cand_pending_r |-> grid_next_r == grid_ref_r + SYMBOL_STEP);

  // Steps never exceed one sample a symbol
  a_step_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) step_valid_r |=> !step_valid_r);

  // The sum's phase is formed before the loop moves on
  a_sum_phase_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) sum_phase_valid_r |-> !i_error);
`endif

endmodule
