// Rake window sum and magnitudes

module al_rx_sfd_window_sum
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int ANGLE_W     = 16,
    parameter  int SUM_W       = 25,
    localparam int RAKE_W      = $clog2(RAKE_TAPS),
    localparam int SPAN_TAPS   = RAKE_TAPS + 2,
    localparam int SPAN_W      = $clog2(SPAN_TAPS),
    localparam int MAG_W       = SUM_W + 1,
    localparam int FLOOR_SUM_W = MAG_W + RAKE_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Clear the sums
    input logic i_load,

    // Bank results of each rake symbol, the window's taps and one beyond each end
    input logic                         i_beat_valid,
    input logic        [    SPAN_W-1:0] i_beat_tap,
    input logic signed [BANK_ACC_W-1:0] i_beat_re,
    input logic signed [BANK_ACC_W-1:0] i_beat_im,

    // Predicted phase of the symbol whose beats were taken last
    input logic                      i_phase_valid,
    input logic signed [ANGLE_W-1:0] i_phase,

    // Add taken, its sign and its place in the alternating sum, then the pass over the taps
    input logic i_add,
    input logic i_add_negative,
    input logic i_alternate,
    input logic i_pass,

    // Sums of one tap for the reload
    input  logic        [RAKE_W-1:0] i_read_tap,
    output logic signed [ SUM_W-1:0] o_read_re,
    output logic signed [ SUM_W-1:0] o_read_im,

    // Magnitude of each tap of the span as the pass forms it
    output logic              o_mag_valid,
    output logic [SPAN_W-1:0] o_mag_tap,
    output logic [ MAG_W-1:0] o_mag,

    // Results of the last pass
    output logic                   o_pass_done,
    output logic [      MAG_W-1:0] o_max,
    output logic [     RAKE_W-1:0] o_max_tap,
    output logic [      SUM_W-1:0] o_largest,
    output logic [FLOOR_SUM_W-1:0] o_floor_sum
);

  // Formats: phasor with 10 fractional bits, terms at the bank's scale
  localparam int TRIG_W = 12;
  localparam int TRIG_FRAC = 10;
  localparam int XY_W = 20;
  localparam int CORDIC_OUT_W = XY_W + 2;
  localparam int TRIG_DROP = XY_W - 2 - TRIG_FRAC;
  localparam int PRODUCT_W = TRIG_W + BANK_ACC_W;
  localparam int ROT_W = BANK_ACC_W;

  localparam logic signed [XY_W-1:0] UNIT_X = XY_W'(159188);
  localparam logic signed [CORDIC_OUT_W-1:0] TRIG_HALF = CORDIC_OUT_W'(1 << (TRIG_DROP - 1));
  localparam logic signed [PRODUCT_W:0] TERM_HALF = (PRODUCT_W + 1)'(1 << (TRIG_FRAC - 1));
  localparam logic [SPAN_W-1:0] LAST_TAP = SPAN_W'(SPAN_TAPS - 1);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ROT_W-1:0] term_t;

  // Magnitude within 3 percent, as the channel estimate forms it
  function automatic logic [MAG_W-1:0] magnitude(logic [SUM_W-1:0] larger, logic [SUM_W-1:0] smaller);
    logic [MAG_W-1:0] blend;
    blend = MAG_W'(larger) - MAG_W'(larger >> 3) + MAG_W'(smaller >> 1);
    magnitude = ((smaller >> 1) > (larger >> 3)) ? blend : MAG_W'(larger);
  endfunction

  function automatic logic [SUM_W-1:0] absolute(sum_t value);
    absolute = value[SUM_W-1] ? SUM_W'(-value) : SUM_W'(value);
  endfunction

  // Symbol buffer and phasor
  logic signed [  BANK_ACC_W-1:0]        buf_re_r        [SPAN_TAPS];
  logic signed [  BANK_ACC_W-1:0]        buf_im_r        [SPAN_TAPS];
  logic                                  cordic_busy;
  logic                                  cordic_done;
  logic signed [CORDIC_OUT_W-1:0]        cordic_x;
  logic signed [CORDIC_OUT_W-1:0]        cordic_y;
  logic signed [     ANGLE_W-1:0]        unused_cordic_angle;
  trig_t                                 cos_r;
  trig_t                                 sin_r;

  // Running sums and the sign of the symbol being added
  sum_t                                  sum_re_r        [SPAN_TAPS];
  sum_t                                  sum_im_r        [SPAN_TAPS];
  sum_t                                  alt_re_r        [SPAN_TAPS];
  sum_t                                  alt_im_r        [SPAN_TAPS];
  logic                                  negative_r;
  logic                                  alternate_r;

  // Pass stages: issue, products, terms, new sums, part sizes, magnitudes
  logic        [      SPAN_W:0]          issue_r;
  logic                                  a_valid_r;
  logic        [      SPAN_W-1:0]        a_tap_r;
  logic signed [  BANK_ACC_W-1:0]        a_re_r;
  logic signed [  BANK_ACC_W-1:0]        a_im_r;
  logic        [             1:0]        m_valid_r;
  logic        [      SPAN_W-1:0]        m_tap_r         [2];
  logic                                  g_inside_r;
  product_t                              p_rc;
  product_t                              p_is;
  product_t                              p_rs;
  product_t                              p_ic;
  logic signed [     PRODUCT_W:0]        rot_re;
  logic signed [     PRODUCT_W:0]        rot_im;
  logic                                  t_valid_r;
  logic        [      SPAN_W-1:0]        t_tap_r;
  term_t                                 t_re_r;
  term_t                                 t_im_r;
  logic                                  v_valid_r;
  logic        [      SPAN_W-1:0]        v_tap_r;
  term_t                                 v_sum_re_r;
  term_t                                 v_sum_im_r;
  term_t                                 v_alt_re_r;
  term_t                                 v_alt_im_r;
  sum_t                                  v_old_re_r;
  sum_t                                  v_old_im_r;
  sum_t                                  v_old_alt_re_r;
  sum_t                                  v_old_alt_im_r;
  logic                                  n_valid_r;
  logic        [      SPAN_W-1:0]        n_tap_r;
  sum_t                                  n_sum_re_r;
  sum_t                                  n_sum_im_r;
  sum_t                                  n_alt_re_r;
  sum_t                                  n_alt_im_r;
  logic                                  g_valid_r;
  logic        [      SPAN_W-1:0]        g_tap_r;
  logic        [       SUM_W-1:0]        g_larger_r;
  logic        [       SUM_W-1:0]        g_smaller_r;
  logic        [       SUM_W-1:0]        g_alt_larger_r;
  logic        [       SUM_W-1:0]        g_alt_smaller_r;
  logic                                  h_valid_r;
  logic                                  h_inside_r;
  logic        [      SPAN_W-1:0]        h_tap_r;
  logic        [       MAG_W-1:0]        h_mag_r;
  logic        [       MAG_W-1:0]        h_alt_mag_r;
  logic        [       SUM_W-1:0]        largest_r;
  logic        [       MAG_W-1:0]        max_r;
  logic        [      RAKE_W-1:0]        max_tap_r;
  logic        [ FLOOR_SUM_W-1:0]        floor_sum_r;
  sum_t                                  window_re       [RAKE_TAPS];
  sum_t                                  window_im       [RAKE_TAPS];

  // Keep the beats of the symbol until it is added
  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      buf_re_r[i_beat_tap] <= i_beat_re;
      buf_im_r[i_beat_tap] <= i_beat_im;
    end
  end

  // Form the phasor of minus the predicted phase while the SFD unit works on the symbol
  al_rx_chest_cordic #(
      .XY_W(XY_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_abort (i_abort),
      .i_start (i_phase_valid),
      .i_vector(1'b0),
      .i_x     (UNIT_X),
      .i_y     ('0),
      .i_angle (-i_phase),
      .o_busy  (cordic_busy),
      .o_done  (cordic_done),
      .o_x     (cordic_x),
      .o_y     (cordic_y),
      .o_angle (unused_cordic_angle)
  );

  always_ff @(posedge i_clk) begin
    if (cordic_done) begin
      cos_r <= TRIG_W'((cordic_x + TRIG_HALF) >>> TRIG_DROP);
      sin_r <= TRIG_W'((cordic_y + TRIG_HALF) >>> TRIG_DROP);
    end
  end

  // Take the symbol's signs at the add
  always_ff @(posedge i_clk) begin
    if (i_add && !i_load) begin
      negative_r  <= i_add_negative;
      alternate_r <= i_alternate;
    end
  end

  // Issue the 34 taps of the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      issue_r   <= '0;
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= 1'b0;
      if (i_add) begin
        issue_r <= '0;
        a_valid_r <= 1'b0;
      end
      if (i_pass && issue_r != (SPAN_W + 1)'(SPAN_TAPS)) begin
        a_valid_r <= 1'b1;
        issue_r   <= issue_r + 1'b1;
      end
    end
  end

  // Select by compare, because the span is not a power of two
  always_ff @(posedge i_clk) begin
    a_tap_r <= SPAN_W'(issue_r);
    a_re_r  <= '0;
    a_im_r  <= '0;
    for (int k = 0; k < SPAN_TAPS; k++) begin
      if (issue_r == (SPAN_W + 1)'(k)) begin
        a_re_r <= buf_re_r[k];
        a_im_r <= buf_im_r[k];
      end
    end
  end

  // Derotate by the phasor in two stages, both operands split to keep the partial products short
  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (TRIG_W),
      .A_LOW_W(BANK_ACC_W / 2),
      .B_LOW_W(TRIG_W / 2)
  ) u_mul_rc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (a_re_r),
      .i_b      (cos_r),
      .o_product(p_rc)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (TRIG_W),
      .A_LOW_W(BANK_ACC_W / 2),
      .B_LOW_W(TRIG_W / 2)
  ) u_mul_is (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (a_im_r),
      .i_b      (sin_r),
      .o_product(p_is)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (TRIG_W),
      .A_LOW_W(BANK_ACC_W / 2),
      .B_LOW_W(TRIG_W / 2)
  ) u_mul_rs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (a_re_r),
      .i_b      (sin_r),
      .o_product(p_rs)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (TRIG_W),
      .A_LOW_W(BANK_ACC_W / 2),
      .B_LOW_W(TRIG_W / 2)
  ) u_mul_ic (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (a_im_r),
      .i_b      (cos_r),
      .o_product(p_ic)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      m_valid_r <= '0;
      t_valid_r <= 1'b0;
      v_valid_r <= 1'b0;
      n_valid_r <= 1'b0;
      g_valid_r <= 1'b0;
      h_valid_r <= 1'b0;
    end else begin
      m_valid_r <= {m_valid_r[0], a_valid_r};
      t_valid_r <= m_valid_r[1];
      v_valid_r <= t_valid_r;
      n_valid_r <= v_valid_r;
      g_valid_r <= n_valid_r;
      h_valid_r <= g_valid_r;
    end
  end

  // Round the derotated term to the bank's scale and give it the symbol's sign
  assign rot_re = (PRODUCT_W + 1)'(p_rc) - (PRODUCT_W + 1)'(p_is) + TERM_HALF;
  assign rot_im = (PRODUCT_W + 1)'(p_rs) + (PRODUCT_W + 1)'(p_ic) + TERM_HALF;

  always_ff @(posedge i_clk) begin
    m_tap_r[0] <= a_tap_r;
    m_tap_r[1] <= m_tap_r[0];
    t_tap_r    <= m_tap_r[1];
    t_re_r     <= ROT_W'(rot_re >>> TRIG_FRAC);
    t_im_r     <= ROT_W'(rot_im >>> TRIG_FRAC);
  end

  // Sign the term for the sum and for the alternating sum that cancels the paths, and read the tap's
  // sums a cycle ahead of the addition. A pass visits each tap once, so no read meets an earlier
  // write of its own tap. The rounded term is at most 5,793 in size, so its negation fits.
  always_ff @(posedge i_clk) begin
    v_tap_r        <= t_tap_r;
    v_old_re_r     <= '0;
    v_old_im_r     <= '0;
    v_old_alt_re_r <= '0;
    v_old_alt_im_r <= '0;
    for (int k = 0; k < SPAN_TAPS; k++) begin
      if (t_tap_r == SPAN_W'(k)) begin
        v_old_re_r     <= sum_re_r[k];
        v_old_im_r     <= sum_im_r[k];
        v_old_alt_re_r <= alt_re_r[k];
        v_old_alt_im_r <= alt_im_r[k];
      end
    end
    v_sum_re_r <= negative_r ? -t_re_r : t_re_r;
    v_sum_im_r <= negative_r ? -t_im_r : t_im_r;
    v_alt_re_r <= (negative_r ^ alternate_r) ? -t_re_r : t_re_r;
    v_alt_im_r <= (negative_r ^ alternate_r) ? -t_im_r : t_im_r;
  end

  // Add into both sums
  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    logic signed [SUM_W-1:0] alt_re;
    logic signed [SUM_W-1:0] alt_im;
    sum_re = v_old_re_r + SUM_W'(v_sum_re_r);
    sum_im = v_old_im_r + SUM_W'(v_sum_im_r);
    alt_re = v_old_alt_re_r + SUM_W'(v_alt_re_r);
    alt_im = v_old_alt_im_r + SUM_W'(v_alt_im_r);
    if (i_load) begin
      for (int k = 0; k < SPAN_TAPS; k++) begin
        sum_re_r[k] <= '0;
        sum_im_r[k] <= '0;
        alt_re_r[k] <= '0;
        alt_im_r[k] <= '0;
      end
    end else if (v_valid_r) begin
      sum_re_r[v_tap_r] <= sum_re;
      sum_im_r[v_tap_r] <= sum_im;
      alt_re_r[v_tap_r] <= alt_re;
      alt_im_r[v_tap_r] <= alt_im;
    end
    n_tap_r    <= v_tap_r;
    n_sum_re_r <= sum_re;
    n_sum_im_r <= sum_im;
    n_alt_re_r <= alt_re;
    n_alt_im_r <= alt_im;
  end

  // Order the part sizes, then form the magnitudes
  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] abs_re;
    logic [SUM_W-1:0] abs_im;
    logic [SUM_W-1:0] alt_abs_re;
    logic [SUM_W-1:0] alt_abs_im;
    abs_re = absolute(n_sum_re_r);
    abs_im = absolute(n_sum_im_r);
    alt_abs_re = absolute(n_alt_re_r);
    alt_abs_im = absolute(n_alt_im_r);
    g_tap_r         <= n_tap_r;
    g_inside_r      <= n_tap_r != '0 && n_tap_r != LAST_TAP;
    g_larger_r      <= (abs_re > abs_im) ? abs_re : abs_im;
    g_smaller_r     <= (abs_re > abs_im) ? abs_im : abs_re;
    g_alt_larger_r  <= (alt_abs_re > alt_abs_im) ? alt_abs_re : alt_abs_im;
    g_alt_smaller_r <= (alt_abs_re > alt_abs_im) ? alt_abs_im : alt_abs_re;
    h_tap_r         <= g_tap_r;
    h_inside_r      <= g_inside_r;
    h_mag_r         <= magnitude(g_larger_r, g_smaller_r);
    h_alt_mag_r     <= magnitude(g_alt_larger_r, g_alt_smaller_r);
  end

  // Keep the strongest tap, the largest part and the noise floor's sum over the window alone
  always_ff @(posedge i_clk) begin
    if (i_add) begin
      largest_r   <= '0;
      max_r       <= '0;
      max_tap_r   <= '0;
      floor_sum_r <= '0;
    end else begin
      if (g_valid_r && g_inside_r && g_larger_r > largest_r) begin
        largest_r <= g_larger_r;
      end
      if (h_valid_r && h_inside_r && h_mag_r > max_r) begin
        max_r     <= h_mag_r;
        max_tap_r <= RAKE_W'(h_tap_r - 1'b1);
      end
      if (h_valid_r && h_inside_r) begin
        floor_sum_r <= floor_sum_r + FLOOR_SUM_W'(h_alt_mag_r);
      end
    end
  end

  // Outputs
  always_comb begin
    for (int k = 0; k < RAKE_TAPS; k++) begin
      window_re[k] = sum_re_r[k+1];
      window_im[k] = sum_im_r[k+1];
    end
  end

  assign o_read_re = window_re[i_read_tap];
  assign o_read_im = window_im[i_read_tap];
  assign o_mag_valid = h_valid_r;
  assign o_mag_tap = h_tap_r;
  assign o_mag = h_mag_r;
  assign o_pass_done = h_valid_r && h_tap_r == LAST_TAP;
  assign o_max = max_r;
  assign o_max_tap = max_tap_r;
  assign o_largest = largest_r;
  assign o_floor_sum = floor_sum_r;

`ifndef SYNTHESIS
  // A symbol is added only after its phasor is formed
  a_add_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_add |-> !cordic_busy);
  a_phase_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_phase_valid |-> !cordic_busy);

  // The next add waits for the pass to finish
  a_pass_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_add |-> !a_valid_r && m_valid_r == '0 && !t_valid_r && !v_valid_r && !n_valid_r
                   && !g_valid_r && !h_valid_r);
`endif

endmodule
