// Serial CORDIC for angles and rotations

module al_rx_chest_cordic #(
    parameter  int XY_W    = 24,
    localparam int ANGLE_W = 16,
    localparam int OUT_W   = XY_W + 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_abort,
    input  logic                      i_start,
    input  logic                      i_vector,
    input  logic signed [   XY_W-1:0] i_x,
    input  logic signed [   XY_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_angle,
    output logic                      o_busy,
    output logic                      o_done,
    output logic signed [  OUT_W-1:0] o_x,
    output logic signed [  OUT_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int ITERATIONS = 16;
  localparam int STEP_W = $clog2(ITERATIONS);
  localparam int GUARD = 2;
  localparam int WORK_W = OUT_W + GUARD;
  localparam int TURN_W = 20;
  localparam int TURN_EXTRA = TURN_W - ANGLE_W;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(ITERATIONS - 1);
  localparam logic signed [TURN_W-1:0] HALF_TURN = {1'b1, {(TURN_W - 1) {1'b0}}};
  localparam logic signed [TURN_W-1:0] QUARTER_TURN = TURN_W'(1 << (TURN_W - 2));
  localparam logic signed [TURN_W-1:0] ROUND_HALF = TURN_W'(1 << (TURN_EXTRA - 1));

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [TURN_W-1:0] turn_t;

  // Arctangent of 2^-step in 2^-20 turns
  function automatic turn_t arctan(logic [STEP_W-1:0] step);
    case (step)
      4'd0:    arctan = 20'sd131072;
      4'd1:    arctan = 20'sd77376;
      4'd2:    arctan = 20'sd40884;
      4'd3:    arctan = 20'sd20753;
      4'd4:    arctan = 20'sd10417;
      4'd5:    arctan = 20'sd5213;
      4'd6:    arctan = 20'sd2607;
      4'd7:    arctan = 20'sd1304;
      4'd8:    arctan = 20'sd652;
      4'd9:    arctan = 20'sd326;
      4'd10:   arctan = 20'sd163;
      4'd11:   arctan = 20'sd81;
      4'd12:   arctan = 20'sd41;
      4'd13:   arctan = 20'sd20;
      4'd14:   arctan = 20'sd10;
      default: arctan = 20'sd5;
    endcase
  endfunction

  logic                busy_r;
  logic                done_r;
  logic                vector_r;
  logic   [STEP_W-1:0] step_r;
  logic                add_r;
  logic                judge_r;
  logic                move_r;
  logic                flip_r;
  work_t               x_start_r;
  work_t               y_start_r;
  turn_t               z_start_r;
  work_t               x_minus_r;
  work_t               y_minus_r;
  work_t               x_r;
  work_t               y_r;
  turn_t               z_r;
  work_t               x_shift_r;
  work_t               y_shift_r;
  turn_t               arctan_r;
  logic                clockwise_r;

  // Two cycles to move the start vector into the right half plane: the flip is judged and both
  // negations formed from the registered start, then the vector is moved. Then two cycles an
  // iteration: shift and direction first, then the additions.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      step_r  <= '0;
      add_r   <= 1'b0;
      judge_r <= 1'b0;
      move_r  <= 1'b0;
    end else begin
      done_r <= busy_r && add_r && step_r == LAST_STEP;
      judge_r <= i_start;
      move_r <= judge_r;
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= '0;
        add_r  <= 1'b0;
      end else if (busy_r && !judge_r && !move_r) begin
        add_r <= !add_r;
        if (add_r) begin
          step_r <= step_r + 1'b1;
          if (step_r == LAST_STEP) begin
            busy_r <= 1'b0;
          end
        end
      end
    end
  end

  // Register the start, and judge it
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      vector_r  <= i_vector;
      x_start_r <= work_t'(i_x) <<< GUARD;
      y_start_r <= work_t'(i_y) <<< GUARD;
      z_start_r <= turn_t'(i_angle) <<< TURN_EXTRA;
    end
    x_minus_r <= -x_start_r;
    y_minus_r <= -y_start_r;
    if (vector_r) begin
      flip_r <= x_start_r < 0;
    end else begin
      flip_r <= z_start_r >= QUARTER_TURN || z_start_r < -QUARTER_TURN;
    end
  end

  // Shift by the iteration and choose the direction towards y = 0 or z = 0
  always_ff @(posedge i_clk) begin
    x_shift_r   <= x_r >>> step_r;
    y_shift_r   <= y_r >>> step_r;
    arctan_r    <= arctan(step_r);
    clockwise_r <= vector_r ? !y_r[WORK_W-1] : z_r[TURN_W-1];
  end

  // Move the vector, then rotate by each iteration's arctangent. A half turn only flips the
  // angle's top bit.
  always_ff @(posedge i_clk) begin
    if (move_r) begin
      x_r <= flip_r ? x_minus_r : x_start_r;
      y_r <= flip_r ? y_minus_r : y_start_r;
      if (vector_r) begin
        z_r <= flip_r ? HALF_TURN : '0;
      end else begin
        z_r <= {z_start_r[TURN_W-1] ^ flip_r, z_start_r[TURN_W-2:0]};
      end
    end else if (busy_r && add_r) begin
      if (clockwise_r) begin
        x_r <= x_r + y_shift_r;
        y_r <= y_r - x_shift_r;
        z_r <= z_r + arctan_r;
      end else begin
        x_r <= x_r - y_shift_r;
        y_r <= y_r + x_shift_r;
        z_r <= z_r - arctan_r;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_x = OUT_W'(x_r >>> GUARD);
  assign o_y = OUT_W'(y_r >>> GUARD);
  assign o_angle = ANGLE_W'((z_r + ROUND_HALF) >>> TURN_EXTRA);

`ifndef SYNTHESIS
  // A start never cuts a rotation short
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  // Done follows the last addition by one cycle
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) done_r |-> !busy_r);
`endif

endmodule
