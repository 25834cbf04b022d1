// Lost-preamble check on the rake outputs

module al_rx_sfd_lost #(
    parameter  int MAG_W        = 35,
    parameter  int POWER_W      = 30,
    parameter  int SHIFT_W      = 5,
    parameter  int COUNT_W      = 12,
    parameter  int PROJECTION_W = 22,
    parameter  int NORM_W       = 6,
    localparam int COHERENT_W   = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window start
    input logic i_clear,

    // Weights reloaded from the window sum: their response power, scale and the sum's count
    input logic               i_reload,
    input logic [POWER_W-1:0] i_power,
    input logic [SHIFT_W-1:0] i_shift,
    input logic [COUNT_W-1:0] i_count,

    // Rake magnitude of the symbol in hand at its push
    input logic             i_push,
    input logic [MAG_W-1:0] i_mag,

    // Projection of the symbol on its phase and its halvings
    input logic                           i_project,
    input logic signed [PROJECTION_W-1:0] i_projection,
    input logic        [      NORM_W-1:0] i_norm,

    output logic                         o_ready,
    output logic                         o_lost,
    output logic                         o_coherent_valid,
    output logic                         o_coherent_judged,
    output logic signed [COHERENT_W-1:0] o_coherent
);

  // Coherent ratios with 4 fractional bits, a symbol at the predicted response reading the CORDIC
  // gain, 1.647 x 16
  localparam int RATIO_FRAC = 4;
  localparam int SIZE_W = COHERENT_W - 1;
  localparam int WINDOW = 32;
  localparam int FIRST_BLOCK = 16;
  localparam int RUN_W = SIZE_W + $clog2(WINDOW);
  localparam int SEEN_W = $clog2(WINDOW + 1);
  localparam int MAX_SHIFT = 16;
  localparam int NUM_W = POWER_W + MAX_SHIFT;
  localparam int FIRST_SUM_W = MAG_W + $clog2(FIRST_BLOCK);
  localparam int FIRST_LOW_W = FIRST_SUM_W / 2;
  localparam int MAX_NORM = 18;
  localparam int COHERENT_NUM_W = PROJECTION_W + MAX_NORM + RATIO_FRAC;

  // Lost below half of the predicted response, summed over the window
  localparam logic [SIZE_W-1:0] SIZE_ONE = SIZE_W'(26);
  localparam logic [RUN_W-1:0] LOST_LIMIT = RUN_W'(WINDOW * 26 / 2);

  logic [      SIZE_W-1:0] size_r              [WINDOW];
  logic [       RUN_W-1:0] run_r;
  logic [      SEEN_W-1:0] seen_r;
  logic [      SEEN_W-1:0] line_r;
  logic                    judged_r;
  logic [       MAG_W-1:0] reference_r;
  logic                    reference_valid_r;
  logic                    first_done_r;
  logic                    first_mean_r;
  logic                    first_ready_r;
  logic                    first_add_r;
  logic                    first_high_r;
  logic [       MAG_W-1:0] first_mag_r;
  logic [   FIRST_LOW_W:0] first_low_r;
  logic [             2:0] first_shift_r;
  logic [ FIRST_SUM_W-1:0] first_sum_r;
  logic [             1:0] coherent_recent_r;

  // Predicted response of reloaded weights, the power times the scale over the count
  logic                    predict_start;
  logic                    predict_busy;
  logic                    predict_done;
  logic [       MAG_W-1:0] predict_quotient;
  logic                    predict_saturated;

  // Coherent ratio of the symbol's projection to the reference, signed
  logic                    coherent_start;
  logic                    coherent_busy;
  logic                    coherent_done;
  logic [      SIZE_W-1:0] coherent_quotient;
  logic                    coherent_saturated;
  logic                    coherent_negative_r;
  logic                    coherent_judged_r;
  logic [PROJECTION_W-1:0] projection_size;
  logic [      SIZE_W-1:0] size;
  logic                    line_push;

  assign predict_start = i_reload;

  al_rx_chest_divider #(
      .NUM_W(NUM_W),
      .DEN_W(COUNT_W),
      .QUO_W(MAG_W)
  ) u_predict (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (predict_start),
      .i_num      (NUM_W'(i_power) << i_shift),
      .i_den      (i_count),
      .o_busy     (predict_busy),
      .o_done     (predict_done),
      .o_quotient (predict_quotient),
      .o_saturated(predict_saturated)
  );

  // Reference: the mean of the first 4, 8 and then 16 magnitudes on the estimate's weights, then each
  // prediction. Each magnitude is added in two halves, the high half a cycle after the low half with
  // its carry, and each mean is taken a cycle after its last add.
  always_ff @(posedge i_clk) begin
    logic [FIRST_SUM_W-1:0] mag_wide;
    mag_wide = FIRST_SUM_W'(first_mag_r);
    first_add_r  <= i_push && seen_r < SEEN_W'(FIRST_BLOCK);
    first_high_r <= first_add_r;
    first_mag_r  <= i_mag;
    first_low_r  <= {1'b0, first_sum_r[FIRST_LOW_W-1:0]} + {1'b0, mag_wide[FIRST_LOW_W-1:0]};
    if (i_clear) begin
      first_sum_r <= '0;
    end else if (first_high_r) begin
      first_sum_r <= {
        first_sum_r[FIRST_SUM_W-1:FIRST_LOW_W] + mag_wide[FIRST_SUM_W-1:FIRST_LOW_W]
            + (FIRST_SUM_W - FIRST_LOW_W)'(first_low_r[FIRST_LOW_W]),
        first_low_r[FIRST_LOW_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_clear) begin
      first_mean_r      <= 1'b0;
      first_ready_r     <= 1'b0;
      first_done_r      <= 1'b0;
      reference_valid_r <= 1'b0;
      judged_r          <= 1'b0;
    end else begin
      first_mean_r <= i_push && (seen_r == SEEN_W'(3) || seen_r == SEEN_W'(7)
          || seen_r == SEEN_W'(FIRST_BLOCK - 1));
      first_ready_r <= first_mean_r;
      first_done_r <= first_ready_r;
      if (first_done_r) begin
        reference_valid_r <= 1'b1;
      end
      if (predict_done) begin
        judged_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      first_shift_r <= (seen_r == SEEN_W'(3)) ? 3'd2 : (seen_r == SEEN_W'(7)) ? 3'd3 : 3'd4;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_done_r) begin
      reference_r <= MAG_W'(first_sum_r >> first_shift_r);
    end else if (predict_done) begin
      reference_r <= predict_saturated ? '1 : predict_quotient;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      seen_r <= '0;
    end else if (i_push && seen_r != SEEN_W'(WINDOW)) begin
      seen_r <= seen_r + 1'b1;
    end
  end

  // Divide the projection, undone of its halvings, by the reference
  assign coherent_start = i_project && reference_valid_r;
  assign projection_size = i_projection[PROJECTION_W-1] ? PROJECTION_W'(-i_projection)
      : PROJECTION_W'(i_projection);

  al_rx_chest_divider #(
      .NUM_W(COHERENT_NUM_W),
      .DEN_W(MAG_W),
      .QUO_W(SIZE_W)
  ) u_coherent (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (coherent_start),
      .i_num      ((COHERENT_NUM_W'(projection_size) << i_norm) << RATIO_FRAC),
      .i_den      (reference_r),
      .o_busy     (coherent_busy),
      .o_done     (coherent_done),
      .o_quotient (coherent_quotient),
      .o_saturated(coherent_saturated)
  );

  always_ff @(posedge i_clk) begin
    if (i_project) begin
      coherent_negative_r <= i_projection[PROJECTION_W-1];
      coherent_judged_r   <= reference_valid_r;
    end
  end

  // Keep the sizes of the last 32 coherent ratios and their running sum. A symbol without a
  // reference counts as the predicted response.
  assign size = coherent_saturated ? '1 : coherent_quotient;
  assign line_push = o_coherent_valid;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      line_r <= '0;
      run_r  <= '0;
    end else if (line_push) begin
      run_r <= run_r + RUN_W'(coherent_done ? size : SIZE_ONE) - RUN_W'(size_r[WINDOW-1]);
      if (line_r != SEEN_W'(WINDOW)) begin
        line_r <= line_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int k = 0; k < WINDOW; k++) begin
        size_r[k] <= '0;
      end
    end else if (line_push) begin
      size_r[0] <= coherent_done ? size : SIZE_ONE;
      for (int k = 1; k < WINDOW; k++) begin
        size_r[k] <= size_r[k-1];
      end
    end
  end

  // Hold the decision for two cycles after a coherent ratio, while the pattern registers its sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      coherent_recent_r <= '0;
    end else begin
      coherent_recent_r <= {coherent_recent_r[0], coherent_done};
    end
  end

  // Judge from the first prediction on, over a full window
  assign o_ready = !predict_busy && !coherent_busy && !coherent_done && coherent_recent_r == '0;
  assign o_lost = judged_r && line_r == SEEN_W'(WINDOW) && run_r < LOST_LIMIT;
  assign o_coherent_valid = coherent_done || (i_project && !reference_valid_r);
  assign o_coherent_judged = coherent_done && coherent_judged_r;
  assign o_coherent = !coherent_done ? '0 : coherent_negative_r ? -COHERENT_W'(size) : COHERENT_W'(size);

`ifndef SYNTHESIS
  // The dividers are free when started
  a_predict_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) predict_start |-> !predict_busy);
  a_coherent_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coherent_start |-> !coherent_busy);

  // A reference never waits on a prediction when a ratio starts
  a_reference_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) coherent_start |-> !predict_busy);

  // The halvings and the scale fit their numerators
  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_project |-> i_norm <= NORM_W'(MAX_NORM));
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_reload |-> i_shift <= SHIFT_W'(MAX_SHIFT));
`endif

endmodule
