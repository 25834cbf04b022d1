// Channel estimate checks that mask the measure flag after a reset or an abort

module al_rx_chest_mask_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_idle,
    input logic i_before_angle,
    input logic i_angle,
    input logic i_sum_read
);

  logic init_r = 1'b1;
  logic stopped_r;
  logic dirty_r;

  // Apply reset in the first cycle; later resets and aborts are free
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Follow the cycle after a reset or an abort, and a measure sum not cleared since
  always_ff @(posedge i_clk) begin
    stopped_r <= !i_rst_n || i_abort;
    if (!i_rst_n || i_abort) dirty_r <= 1'b1;
    else if (i_angle) dirty_r <= 1'b0;
  end

  // The idle flag is read only in the drain and the residual norm states
  a_idle_after_stop :
  assert property (@(posedge i_clk) init_r || !stopped_r || i_idle);

  // The estimate passes the states up to the angle, which clears the sum, before it reads the sum
  a_clean_before_angle :
  assert property (@(posedge i_clk) init_r || !dirty_r || i_before_angle || i_angle);
  a_clean_before_read :
  assert property (@(posedge i_clk) init_r || !dirty_r || !i_sum_read);

endmodule

bind al_rx_chest al_rx_chest_mask_check u_mask (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_abort       (i_abort),
    .i_idle        (state_r == ST_IDLE),
    .i_before_angle(state_r inside {ST_IDLE, ST_PLACE, ST_CFO, ST_SELECT, ST_NORM}),
    .i_angle       (state_r == ST_ANGLE),
    .i_sum_read    (state_r == ST_R_NORM)
);
