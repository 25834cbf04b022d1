// Serial restoring divider with a saturated quotient

module al_rx_chest_divider #(
    parameter int NUM_W = 42,
    parameter int DEN_W = 32,
    parameter int QUO_W = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_abort,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,
    output logic             o_done,
    output logic [QUO_W-1:0] o_quotient,
    output logic             o_saturated
);

  localparam int HIGH_W = NUM_W - QUO_W;
  localparam int WIDE_W = (HIGH_W > DEN_W) ? HIGH_W : DEN_W;
  localparam int STEP_W = $clog2(QUO_W);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(QUO_W - 1);

  logic                busy_r;
  logic                done_r;
  logic                apply_r;
  logic [STEP_W-1:0]   step_r;
  logic [ DEN_W-1:0]   den_r;
  logic [ DEN_W-1:0]   rem_r;
  logic [ QUO_W-1:0]   low_r;
  logic [ QUO_W-1:0]   quotient_r;
  logic                saturated_r;
  logic [WIDE_W-1:0]   high_wide;
  logic [WIDE_W-1:0]   den_wide;
  logic                overflow;
  logic [   DEN_W:0]   trial;
  logic [   DEN_W:0]   difference;
  logic [ DEN_W-1:0]   difference_r;
  logic                take_r;

  // The quotient saturates when the high part of the dividend reaches the divisor
  assign high_wide = WIDE_W'(i_num >> QUO_W);
  assign den_wide = WIDE_W'(i_den);
  assign overflow = high_wide >= den_wide;

  // Bring down one dividend bit every two cycles: subtract the divisor in the first, and keep the
  // difference or the trial in the second, so the choice is not behind the subtraction
  assign trial = {rem_r, low_r[QUO_W-1]};
  assign difference = trial - {1'b0, den_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= !overflow;
        done_r  <= overflow;
        step_r  <= '0;
        apply_r <= 1'b0;
      end else if (busy_r) begin
        apply_r <= !apply_r;
        if (apply_r) begin
          step_r <= step_r + 1'b1;
          if (step_r == LAST_STEP) begin
            busy_r <= 1'b0;
            done_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      den_r <= i_den;
      rem_r <= DEN_W'(i_num >> QUO_W);
      low_r <= i_num[QUO_W-1:0];
      quotient_r <= overflow ? '1 : '0;
      saturated_r <= overflow;
    end else if (busy_r && apply_r) begin
      rem_r <= take_r ? difference_r : DEN_W'(trial);
      low_r <= low_r << 1;
      quotient_r <= {quotient_r[QUO_W-2:0], take_r};
    end
  end

  always_ff @(posedge i_clk) begin
    difference_r <= difference[DEN_W-1:0];
    take_r <= !difference[DEN_W];
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quotient = quotient_r;
  assign o_saturated = saturated_r;

`ifndef SYNTHESIS
  // A start never cuts a division short
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  // The kept difference is the trial's, and the partial remainder stays below the divisor
  a_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   busy_r && apply_r |-> take_r == (trial >= {1'b0, den_r}));

  a_remainder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> rem_r < den_r);
`endif

endmodule
