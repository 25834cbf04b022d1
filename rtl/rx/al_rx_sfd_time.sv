// RMARKER arrival and hand-over state

module al_rx_sfd_time
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    localparam int ANGLE_W      = 16,
    localparam int FRAC_W       = 6,
    localparam int RAKE_W       = $clog2(RAKE_TAPS),
    localparam int TIMING_W     = 16,
    localparam int TAU_W        = 32,
    localparam int OFFSET_W     = 16,
    localparam int SUM_OFFSET_W = 18,
    localparam int PHASE_ACC_W  = 24
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Steps of the report
    input logic i_time,
    input logic i_units,
    input logic i_low,
    input logic i_report,

    // Window origin and position of the first path
    input logic [        TIME_W-1:0] i_origin_time,
    input logic [SAMPLE_INDEX_W-1:0] i_cand_start,
    input logic [    BANK_TAP_W-1:0] i_window,
    input logic [        RAKE_W-1:0] i_fp_rake,

    // Loop state and the window sum's mean offset and fraction
    input logic signed [       TAU_W-1:0] i_tau,
    input logic signed [    OFFSET_W-1:0] i_planned,
    input logic signed [SUM_OFFSET_W-1:0] i_mean_offset,
    input logic signed [      FRAC_W-1:0] i_fp_frac,
    input logic signed [ PHASE_ACC_W-1:0] i_phase_acc,
    input logic signed [ PHASE_ACC_W-1:0] i_step_acc,

    output logic        [    TIME_W-1:0] o_arrival,
    output logic        [BANK_TAP_W-1:0] o_fp_index,
    output logic signed [   ANGLE_W-1:0] o_phase,
    output logic signed [  TIMING_W-1:0] o_timing
);

  localparam int PHASE_EXTRA = PHASE_ACC_W - ANGLE_W;
  localparam int DETECT_FRAC = 12;
  localparam int TAU_FRAC = 20;
  localparam int TAU_EXTRA = TAU_FRAC - DETECT_FRAC;
  localparam int ERROR_W = 28;
  localparam int UNITS_SHIFT = DETECT_FRAC - 5;
  localparam int HALF_W = TIME_W / 2;

  localparam logic signed [ERROR_W-1:0] PEAK_UNITS = ERROR_W'(PULSE_PEAK_UNITS);
  localparam logic signed [ERROR_W-1:0] UNITS_HALF = ERROR_W'(1 << (UNITS_SHIFT - 1));

  logic        [       TIME_W-1:0] origin_r;
  logic        [       TIME_W-1:0] arrival_r;
  logic        [       TIME_W-1:0] position_r;
  logic        [   BANK_TAP_W-1:0] fp_index_r;
  logic signed [      ERROR_W-1:0] residual_r;
  logic signed [      ERROR_W-1:0] residual_units_r;
  logic        [       TIME_W-1:0] small_terms;
  logic        [       HALF_W+1:0] low_sum_r;
  logic        [TIME_W-HALF_W-1:0] small_high_r;
  logic signed [     TIMING_W-1:0] timing_r;
  logic signed [      ANGLE_W-1:0] phase_r;

  assign small_terms = TIME_W'(residual_units_r);

  // RMARKER: chip 0 of the symbol after the SFD at the first path, where the path is predicted for that
  // symbol, less the pulse's peak delay. The last candidate is that symbol's base.
  // The residual reads values that are steady from the decision to the report, so it is formed
  // every cycle and read in the units step.
  always_ff @(posedge i_clk) begin
    origin_r <= i_origin_time;
    residual_r <= ERROR_W'(i_tau >>> TAU_EXTRA) - (ERROR_W'(i_planned) <<< DETECT_FRAC)
        - ERROR_W'(i_mean_offset);
    if (i_time) begin
      position_r <= (TIME_W'(i_cand_start) + TIME_W'(i_fp_rake)) << 5;
      fp_index_r <= i_window + BANK_TAP_W'(i_fp_rake);
      phase_r    <= ANGLE_W'((i_phase_acc - (i_step_acc >>> 1)) >>> PHASE_EXTRA);
    end
    if (i_units) begin
      residual_units_r <= ((residual_r + UNITS_HALF) >>> UNITS_SHIFT) + ERROR_W'(i_fp_frac) - PEAK_UNITS;
      timing_r <= TIMING_W'(residual_r);
    end

    // Add the origin, the position and the small terms in two halves, the carry registered between
    if (i_low) begin
      low_sum_r <= (HALF_W + 2)'(origin_r[HALF_W-1:0]) + (HALF_W + 2)'(position_r[HALF_W-1:0])
          + (HALF_W + 2)'(small_terms[HALF_W-1:0]);
      small_high_r <= small_terms[TIME_W-1:HALF_W];
    end
    if (i_report) begin
      arrival_r <= {
        origin_r[TIME_W-1:HALF_W] + position_r[TIME_W-1:HALF_W] + small_high_r
            + (TIME_W - HALF_W)'(low_sum_r[HALF_W+1:HALF_W]),
        low_sum_r[HALF_W-1:0]
      };
    end
  end

  assign o_arrival  = arrival_r;
  assign o_fp_index = fp_index_r;
  assign o_phase    = phase_r;
  assign o_timing   = timing_r;

`ifndef SYNTHESIS
  // The report's steps come in order, one a cycle
  logic units_due_r;
  logic low_due_r;
  logic report_due_r;

  always_ff @(posedge i_clk) begin
    units_due_r  <= i_time;
    low_due_r    <= i_units;
    report_due_r <= i_low;
  end

  a_units_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_units |-> units_due_r);
  a_low_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_low |-> low_due_r);
  a_report_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_report |-> report_due_r);
`endif

endmodule
