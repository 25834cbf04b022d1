// Lost-preamble check on the rake magnitudes

module al_rx_sfd_lost #(
    parameter  int MAG_W   = 35,
    parameter  int POWER_W = 30,
    parameter  int SHIFT_W = 5,
    parameter  int COUNT_W = 12,
    localparam int RATIO_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window start
    input logic i_clear,

    // Weights reloaded from the window sum: their power, scale and the sum's count
    input logic               i_reload,
    input logic [POWER_W-1:0] i_power,
    input logic [SHIFT_W-1:0] i_shift,
    input logic [COUNT_W-1:0] i_count,

    // Rake magnitude of the symbol in hand, then its push and the judgement
    input logic             i_measure,
    input logic [MAG_W-1:0] i_mag,
    input logic             i_push,

    output logic o_ready,
    output logic o_lost
);

  // Ratios of each magnitude to the response predicted for its weights, with 4 fractional bits
  localparam int RATIO_FRAC = 4;
  localparam int WINDOW = 32;
  localparam int FIRST_BLOCK = 16;
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int RUN_W = RATIO_W + WINDOW_W;
  localparam int SEEN_W = $clog2(WINDOW + 1);
  localparam int MAX_SHIFT = 16;
  localparam int NUM_W = POWER_W + MAX_SHIFT;
  localparam int FIRST_SUM_W = MAG_W + $clog2(FIRST_BLOCK);

  // Lost below 3/4 of the predicted response, summed over the window
  localparam logic [RUN_W-1:0] LOST_LIMIT = RUN_W'(WINDOW * 3 * (1 << RATIO_FRAC) / 4);
  localparam logic [RATIO_W-1:0] RATIO_ONE = RATIO_W'(1 << RATIO_FRAC);

  logic [ RATIO_W-1:0] ratio_r   [WINDOW];
  logic [   RUN_W-1:0] run_r;
  logic [  SEEN_W-1:0] seen_r;
  logic                judged_r;
  logic [ MAG_W-1:0]   reference_r;
  logic                reference_valid_r;
  logic                first_done_r;
  logic [FIRST_SUM_W-1:0] first_sum_r;
  logic                ratio_ready_r;
  logic [ RATIO_W-1:0] ratio_hold_r;

  // Predicted response of reloaded weights, the power times the scale over the count
  logic                predict_start;
  logic                predict_busy;
  logic                predict_done;
  logic [   MAG_W-1:0] predict_quotient;
  logic                predict_saturated;

  // Ratio of the symbol's magnitude to the reference
  logic                ratio_start;
  logic                ratio_busy;
  logic                ratio_done;
  logic [ RATIO_W-1:0] ratio_quotient;
  logic                ratio_saturated;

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

  // Reference: the mean of the first 16 magnitudes on the estimate's weights, then each prediction
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      first_sum_r <= '0;
    end else if (i_push && seen_r < SEEN_W'(FIRST_BLOCK)) begin
      first_sum_r <= first_sum_r + FIRST_SUM_W'(i_mag);
    end
  end

  // Take the first block's mean a cycle after its last push, to keep the sum's carry chain short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_clear) begin
      first_done_r      <= 1'b0;
      reference_valid_r <= 1'b0;
      judged_r          <= 1'b0;
    end else begin
      first_done_r <= i_push && seen_r == SEEN_W'(FIRST_BLOCK - 1);
      if (first_done_r) begin
        reference_valid_r <= 1'b1;
      end
      if (predict_done) begin
        judged_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_done_r) begin
      reference_r <= MAG_W'(first_sum_r >> $clog2(FIRST_BLOCK));
    end else if (predict_done) begin
      reference_r <= predict_saturated ? '1 : predict_quotient;
    end
  end

  // Divide the magnitude by the reference. A symbol of the first block counts as one.
  assign ratio_start = i_measure && reference_valid_r;

  al_rx_chest_divider #(
      .NUM_W(MAG_W + RATIO_FRAC),
      .DEN_W(MAG_W),
      .QUO_W(RATIO_W)
  ) u_ratio (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (ratio_start),
      .i_num      ({i_mag, RATIO_FRAC'(0)}),
      .i_den      (reference_r),
      .o_busy     (ratio_busy),
      .o_done     (ratio_done),
      .o_quotient (ratio_quotient),
      .o_saturated(ratio_saturated)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_measure) begin
      ratio_ready_r <= 1'b0;
    end else if (ratio_done) begin
      ratio_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ratio_done) begin
      ratio_hold_r <= ratio_saturated ? '1 : ratio_quotient;
    end
  end

  // Keep the last 32 ratios and their running sum
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      seen_r <= '0;
      run_r  <= '0;
    end else if (i_push) begin
      logic [RATIO_W-1:0] value;
      value = ratio_ready_r ? ratio_hold_r : RATIO_ONE;
      run_r <= run_r + RUN_W'(value) - RUN_W'(ratio_r[WINDOW-1]);
      if (seen_r != SEEN_W'(WINDOW)) begin
        seen_r <= seen_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int k = 0; k < WINDOW; k++) begin
        ratio_r[k] <= '0;
      end
    end else if (i_push) begin
      ratio_r[0] <= ratio_ready_r ? ratio_hold_r : RATIO_ONE;
      for (int k = 1; k < WINDOW; k++) begin
        ratio_r[k] <= ratio_r[k-1];
      end
    end
  end

  // Judge from the first prediction on, over a full window
  assign o_ready = !ratio_busy && !predict_busy;
  assign o_lost = judged_r && seen_r == SEEN_W'(WINDOW) && run_r < LOST_LIMIT;

`ifndef SYNTHESIS
  // The dividers are free when started
  a_predict_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) predict_start |-> !predict_busy);
  a_ratio_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_start |-> !ratio_busy);

  // A reference never waits on a prediction when a ratio starts
  a_reference_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) ratio_start |-> !predict_busy);

  // Every ratio of the reference period is formed before its push
  a_ratio_before_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_push && reference_valid_r |-> ratio_ready_r);

  // The scale stays inside the prediction's numerator
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_reload |-> i_shift <= SHIFT_W'(MAX_SHIFT));
`endif

endmodule
