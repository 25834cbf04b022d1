// Carrier-offset products on the path's taps

module al_rx_chest_cfo
  import al_rx_pkg::*;
#(
    parameter  int FIRST_TAP = 16,
    parameter  int TAPS      = 32,
    parameter  int PAIRS     = 24,
    localparam int PRODUCT_W = 2 * BANK_ACC_W,
    localparam int Z_W       = PRODUCT_W + 1 + $clog2(TAPS * PAIRS) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_clear,

    // Bank results, the first symbol only stored
    input logic                         i_valid,
    input logic        [BANK_TAP_W-1:0] i_tap,
    input logic signed [BANK_ACC_W-1:0] i_re,
    input logic signed [BANK_ACC_W-1:0] i_im,
    input logic                         i_store_only,

    // Choice of the path's taps and the sum of r_m[t] conj(r_{m-1}[t]) over them
    input  logic                   i_select,
    output logic                   o_done,
    output logic        [TAPS-1:0] o_chosen,
    output logic signed [ Z_W-1:0] o_z_re,
    output logic signed [ Z_W-1:0] o_z_im,
    output logic                   o_idle
);

  localparam int INDEX_W = $clog2(TAPS);
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int TAP_Z_W = TERM_W + $clog2(PAIRS) + 1;
  localparam int TAP_LOW_W = TAP_Z_W / 2;
  localparam int TAP_HIGH_W = TAP_Z_W - TAP_LOW_W;
  localparam int Z_LOW_W = Z_W / 2;
  localparam int Z_HIGH_W = Z_W - Z_LOW_W;
  localparam int MAG_W = BANK_ACC_W;
  localparam int TAP_ENERGY_W = MAG_W + $clog2(PAIRS + 1);
  localparam int SAMPLE_LOW_W = BANK_ACC_W / 2;
  localparam logic [BANK_TAP_W:0] FIRST = (BANK_TAP_W + 1)'(FIRST_TAP);
  localparam logic [BANK_TAP_W:0] END = (BANK_TAP_W + 1)'(FIRST_TAP + TAPS);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(TAPS - 1);

  typedef enum logic [2:0] {
    SEL_IDLE  = 3'd0,
    SEL_PEAK  = 3'd1,
    SEL_SPAN  = 3'd2,
    SEL_LEVEL = 3'd3,
    SEL_SUM   = 3'd4,
    SEL_DONE  = 3'd5
  } select_e;

  typedef logic signed [BANK_ACC_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TAP_Z_W-1:0] tap_sum_t;

  function automatic logic [MAG_W-1:0] absolute(sample_t value);
    absolute = value[BANK_ACC_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // Magnitude from the larger and smaller part sizes, as in the CIR accumulation
  function automatic logic [MAG_W-1:0] magnitude(logic [MAG_W-1:0] larger,
                                                 logic [MAG_W-1:0] smaller);
    logic [MAG_W-1:0] blend;
    blend = larger - (larger >> 3) + (smaller >> 1);
    magnitude = ((smaller >> 1) > (larger >> 3)) ? blend : larger;
  endfunction

  logic                           in_window;
  logic        [     INDEX_W-1:0] in_index;

  // Per-tap state: the previous symbol, the product sums and the energies
  sample_t                        prev_re_r        [TAPS];
  sample_t                        prev_im_r        [TAPS];
  logic        [   TAP_LOW_W-1:0] z_re_low_r       [TAPS];
  logic        [   TAP_LOW_W-1:0] z_im_low_r       [TAPS];
  logic        [  TAP_HIGH_W-1:0] z_re_high_r      [TAPS];
  logic        [  TAP_HIGH_W-1:0] z_im_high_r      [TAPS];
  logic        [TAP_ENERGY_W-1:0] energy_r         [TAPS];

  // Stage a, the beat
  logic                           a_valid_r;
  logic        [     INDEX_W-1:0] a_index_r;
  sample_t                        a_re_r;
  sample_t                        a_im_r;
  logic                           a_store_r;

  // Stage b, both operands of the products, and the part sizes
  logic                           b_valid_r;
  logic                           b_energy_valid_r;
  logic        [     INDEX_W-1:0] b_index_r;
  sample_t                        b_re_r;
  sample_t                        b_im_r;
  sample_t                        b_prev_re_r;
  sample_t                        b_prev_im_r;
  logic        [       MAG_W-1:0] b_larger_r;
  logic        [       MAG_W-1:0] b_smaller_r;

  // Energy update, magnitude and old sum in stage c, write in stage d
  logic                           c_energy_valid_r;
  logic        [     INDEX_W-1:0] c_energy_index_r;
  logic        [       MAG_W-1:0] c_mag_r;
  logic        [TAP_ENERGY_W-1:0] c_energy_old_r;

  // Products in two stages (c, d), registered whole in stage e
  logic                           c_valid_r;
  logic                           d_valid_r;
  logic                           e_valid_r;
  logic        [     INDEX_W-1:0] c_index_r;
  logic        [     INDEX_W-1:0] d_index_r;
  logic        [     INDEX_W-1:0] e_index_r;
  product_t                       d_rr;
  product_t                       d_ii;
  product_t                       d_ir;
  product_t                       d_ri;
  product_t                       e_rr_r;
  product_t                       e_ii_r;
  product_t                       e_ir_r;
  product_t                       e_ri_r;

  // Stage f, the term and the tap's old sum, added and written in stage g
  logic                           f_valid_r;
  logic        [     INDEX_W-1:0] f_index_r;
  logic signed [      TERM_W-1:0] f_re_r;
  logic signed [      TERM_W-1:0] f_im_r;
  tap_sum_t                       f_old_re_r;
  tap_sum_t                       f_old_im_r;
  tap_sum_t                       f_term_re;
  tap_sum_t                       f_term_im;
  logic        [     TAP_LOW_W:0] f_re_low_sum;
  logic        [     TAP_LOW_W:0] f_im_low_sum;

  // Stage g, the high halves with the low halves' carries
  logic                           g_valid_r;
  logic        [     INDEX_W-1:0] g_index_r;
  logic        [  TAP_HIGH_W-1:0] g_old_re_r;
  logic        [  TAP_HIGH_W-1:0] g_old_im_r;
  logic        [  TAP_HIGH_W-1:0] g_term_re_r;
  logic        [  TAP_HIGH_W-1:0] g_term_im_r;
  logic                           g_re_carry_r;
  logic                           g_im_carry_r;

  // Choice of taps
  select_e                        select_r;
  select_e                        select_nxt;
  logic        [     INDEX_W-1:0] scan_index_r;
  logic                           scan_last;
  logic                           scan_active_r;
  logic                           read_valid_r;
  logic                           read_last_r;
  logic        [     INDEX_W-1:0] read_index_r;
  logic        [TAP_ENERGY_W-1:0] read_energy_r;
  tap_sum_t                       read_z_re_r;
  tap_sum_t                       read_z_im_r;
  logic        [TAP_ENERGY_W-1:0] peak_r;
  logic        [TAP_ENERGY_W-1:0] floor_r;
  logic        [TAP_ENERGY_W-1:0] span_r;
  logic        [TAP_ENERGY_W-1:0] level_r;
  logic                           add_valid_r;
  logic                           add_last_r;
  tap_sum_t                       add_re_r;
  tap_sum_t                       add_im_r;
  logic signed [         Z_W-1:0] add_re_wide;
  logic signed [         Z_W-1:0] add_im_wide;
  logic        [       Z_LOW_W:0] sum_re_low_next;
  logic        [       Z_LOW_W:0] sum_im_low_next;
  logic        [     Z_LOW_W-1:0] sum_re_low_r;
  logic        [     Z_LOW_W-1:0] sum_im_low_r;
  logic        [    Z_HIGH_W-1:0] sum_re_high_r;
  logic        [    Z_HIGH_W-1:0] sum_im_high_r;
  logic                           high_valid_r;
  logic                           high_last_r;
  logic        [    Z_HIGH_W-1:0] high_re_r;
  logic        [    Z_HIGH_W-1:0] high_im_r;
  logic                           high_re_carry_r;
  logic                           high_im_carry_r;
  logic        [        TAPS-1:0] chosen_r;
  logic                           done_r;

  // Keep the taps of the span
  assign in_window = {1'b0, i_tap} >= FIRST && {1'b0, i_tap} < END;
  assign in_index  = INDEX_W'(i_tap - BANK_TAP_W'(FIRST_TAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r        <= 1'b0;
      b_valid_r        <= 1'b0;
      b_energy_valid_r <= 1'b0;
      c_energy_valid_r <= 1'b0;
      c_valid_r        <= 1'b0;
      d_valid_r        <= 1'b0;
      e_valid_r        <= 1'b0;
      f_valid_r        <= 1'b0;
    end else begin
      a_valid_r        <= i_valid && in_window;
      b_valid_r        <= a_valid_r && !a_store_r;
      b_energy_valid_r <= a_valid_r;
      c_energy_valid_r <= b_energy_valid_r;
      c_valid_r        <= b_valid_r;
      d_valid_r        <= c_valid_r;
      e_valid_r        <= d_valid_r;
      f_valid_r        <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_index_r <= in_index;
    a_re_r    <= i_re;
    a_im_r    <= i_im;
    a_store_r <= i_store_only;
  end

  // Read the previous symbol's tap and store the new one
  always_ff @(posedge i_clk) begin
    b_index_r   <= a_index_r;
    b_re_r      <= a_re_r;
    b_im_r      <= a_im_r;
    b_prev_re_r <= prev_re_r[a_index_r];
    b_prev_im_r <= prev_im_r[a_index_r];
    b_larger_r  <= (absolute(a_re_r) > absolute(a_im_r)) ? absolute(a_re_r) : absolute(a_im_r);
    b_smaller_r <= (absolute(a_re_r) > absolute(a_im_r)) ? absolute(a_im_r) : absolute(a_re_r);
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      prev_re_r[a_index_r] <= a_re_r;
      prev_im_r[a_index_r] <= a_im_r;
    end
  end

  // Sum each tap's magnitude over the symbols
  always_ff @(posedge i_clk) begin
    c_energy_index_r <= b_index_r;
    c_mag_r          <= magnitude(b_larger_r, b_smaller_r);
    c_energy_old_r   <= energy_r[b_index_r];
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int t = 0; t < TAPS; t++) begin
        energy_r[t] <= '0;
      end
    end else if (c_energy_valid_r) begin
      energy_r[c_energy_index_r] <= c_energy_old_r + TAP_ENERGY_W'(c_mag_r);
    end
  end

  // Multiply by the conjugate of the previous symbol, both operands split in halves
  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(SAMPLE_LOW_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_re_r),
      .i_b      (b_prev_re_r),
      .o_product(d_rr)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(SAMPLE_LOW_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ii (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_im_r),
      .i_b      (b_prev_im_r),
      .o_product(d_ii)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(SAMPLE_LOW_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_im_r),
      .i_b      (b_prev_re_r),
      .o_product(d_ir)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(SAMPLE_LOW_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ri (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_re_r),
      .i_b      (b_prev_im_r),
      .o_product(d_ri)
  );

  // Register the whole products before they are added, so the multipliers end on a register
  always_ff @(posedge i_clk) begin
    c_index_r <= b_index_r;
    d_index_r <= c_index_r;
    e_index_r <= d_index_r;
    e_rr_r    <= d_rr;
    e_ii_r    <= d_ii;
    e_ir_r    <= d_ir;
    e_ri_r    <= d_ri;
  end

  // Form the term and read the tap's sum, then add and write it back
  always_ff @(posedge i_clk) begin
    f_index_r  <= e_index_r;
    f_re_r     <= TERM_W'(e_rr_r) + TERM_W'(e_ii_r);
    f_im_r     <= TERM_W'(e_ir_r) - TERM_W'(e_ri_r);
    f_old_re_r <= {z_re_high_r[e_index_r], z_re_low_r[e_index_r]};
    f_old_im_r <= {z_im_high_r[e_index_r], z_im_low_r[e_index_r]};
  end

  // Add the low halves first and the high halves a cycle later with their carries
  assign f_term_re = TAP_Z_W'(f_re_r);
  assign f_term_im = TAP_Z_W'(f_im_r);
  assign f_re_low_sum = {1'b0, f_old_re_r[TAP_LOW_W-1:0]} + {1'b0, f_term_re[TAP_LOW_W-1:0]};
  assign f_im_low_sum = {1'b0, f_old_im_r[TAP_LOW_W-1:0]} + {1'b0, f_term_im[TAP_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      g_valid_r <= 1'b0;
    end else begin
      g_valid_r <= f_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    g_index_r    <= f_index_r;
    g_old_re_r   <= f_old_re_r[TAP_Z_W-1:TAP_LOW_W];
    g_old_im_r   <= f_old_im_r[TAP_Z_W-1:TAP_LOW_W];
    g_term_re_r  <= f_term_re[TAP_Z_W-1:TAP_LOW_W];
    g_term_im_r  <= f_term_im[TAP_Z_W-1:TAP_LOW_W];
    g_re_carry_r <= f_re_low_sum[TAP_LOW_W];
    g_im_carry_r <= f_im_low_sum[TAP_LOW_W];
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int t = 0; t < TAPS; t++) begin
        z_re_low_r[t] <= '0;
        z_im_low_r[t] <= '0;
      end
    end else if (f_valid_r) begin
      z_re_low_r[f_index_r] <= f_re_low_sum[TAP_LOW_W-1:0];
      z_im_low_r[f_index_r] <= f_im_low_sum[TAP_LOW_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int t = 0; t < TAPS; t++) begin
        z_re_high_r[t] <= '0;
        z_im_high_r[t] <= '0;
      end
    end else if (g_valid_r) begin
      z_re_high_r[g_index_r] <= g_old_re_r + g_term_re_r + TAP_HIGH_W'(g_re_carry_r);
      z_im_high_r[g_index_r] <= g_old_im_r + g_term_im_r + TAP_HIGH_W'(g_im_carry_r);
    end
  end

  // Choose the taps: find the largest and smallest energies, set the level 5/8 of the way
  // between them, and sum the products of every tap at or above it
  always_comb begin
    select_nxt = select_r;
    case (select_r)
      SEL_IDLE:  if (i_select) select_nxt = SEL_PEAK;
      SEL_PEAK:  if (read_valid_r && read_last_r) select_nxt = SEL_SPAN;
      SEL_SPAN:  select_nxt = SEL_LEVEL;
      SEL_LEVEL: select_nxt = SEL_SUM;
      SEL_SUM:   if (high_valid_r && high_last_r) select_nxt = SEL_DONE;
      SEL_DONE:  select_nxt = SEL_IDLE;
      default:   select_nxt = SEL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      select_r <= SEL_IDLE;
    end else begin
      select_r <= select_nxt;
    end
  end

  assign scan_last = scan_index_r == LAST_INDEX;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      scan_active_r <= 1'b0;
    end else if ((select_r == SEL_IDLE && i_select) || select_r == SEL_LEVEL) begin
      scan_active_r <= 1'b1;
    end else if (scan_last) begin
      scan_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!scan_active_r) begin
      scan_index_r <= '0;
    end else begin
      scan_index_r <= scan_index_r + 1'b1;
    end
  end

  // Read one tap a cycle in both scans
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= scan_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_last_r   <= scan_last;
    read_index_r  <= scan_index_r;
    read_energy_r <= energy_r[scan_index_r];
    read_z_re_r   <= {z_re_high_r[scan_index_r], z_re_low_r[scan_index_r]};
    read_z_im_r   <= {z_im_high_r[scan_index_r], z_im_low_r[scan_index_r]};
  end

  always_ff @(posedge i_clk) begin
    if (select_r == SEL_IDLE) begin
      peak_r  <= '0;
      floor_r <= '1;
    end else if (select_r == SEL_PEAK && read_valid_r) begin
      if (read_energy_r > peak_r) begin
        peak_r <= read_energy_r;
      end
      if (read_energy_r < floor_r) begin
        floor_r <= read_energy_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_r == SEL_SPAN) begin
      span_r <= peak_r - floor_r;
    end
    if (select_r == SEL_LEVEL) begin
      level_r <= floor_r + (span_r >> 1) + (span_r >> 3);
    end
  end

  // Sum the chosen taps' products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= select_r == SEL_SUM && read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    add_last_r <= read_last_r;
    add_re_r   <= (read_energy_r >= level_r) ? read_z_re_r : '0;
    add_im_r   <= (read_energy_r >= level_r) ? read_z_im_r : '0;
    if (select_r == SEL_LEVEL) begin
      chosen_r <= '0;
    end else if (select_r == SEL_SUM && read_valid_r) begin
      chosen_r[read_index_r] <= read_energy_r >= level_r;
    end
  end

  // Sum in two halves, the high half a cycle behind with the low half's carry
  assign add_re_wide = Z_W'(add_re_r);
  assign add_im_wide = Z_W'(add_im_r);
  assign sum_re_low_next = {1'b0, sum_re_low_r} + {1'b0, add_re_wide[Z_LOW_W-1:0]};
  assign sum_im_low_next = {1'b0, sum_im_low_r} + {1'b0, add_im_wide[Z_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      high_valid_r <= 1'b0;
    end else begin
      high_valid_r <= add_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    high_last_r     <= add_last_r;
    high_re_r       <= add_re_wide[Z_W-1:Z_LOW_W];
    high_im_r       <= add_im_wide[Z_W-1:Z_LOW_W];
    high_re_carry_r <= sum_re_low_next[Z_LOW_W];
    high_im_carry_r <= sum_im_low_next[Z_LOW_W];
  end

  always_ff @(posedge i_clk) begin
    if (select_r == SEL_LEVEL) begin
      sum_re_low_r  <= '0;
      sum_im_low_r  <= '0;
      sum_re_high_r <= '0;
      sum_im_high_r <= '0;
    end else begin
      if (add_valid_r) begin
        sum_re_low_r <= sum_re_low_next[Z_LOW_W-1:0];
        sum_im_low_r <= sum_im_low_next[Z_LOW_W-1:0];
      end
      if (high_valid_r) begin
        sum_re_high_r <= sum_re_high_r + high_re_r + Z_HIGH_W'(high_re_carry_r);
        sum_im_high_r <= sum_im_high_r + high_im_r + Z_HIGH_W'(high_im_carry_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= select_r == SEL_SUM && high_valid_r && high_last_r;
    end
  end

  assign o_done = done_r;
  assign o_chosen = chosen_r;
  assign o_z_re = {sum_re_high_r, sum_re_low_r};
  assign o_z_im = {sum_im_high_r, sum_im_low_r};
  assign o_idle = !a_valid_r && !b_valid_r && !b_energy_valid_r && !c_energy_valid_r && !c_valid_r
      && !d_valid_r && !e_valid_r && !f_valid_r && !g_valid_r;

`ifndef SYNTHESIS
  // The choice starts on an idle pipeline, and a clear never meets a term in flight
  a_select_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_select |-> o_idle && select_r == SEL_IDLE);
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle);

  // No beat arrives during the choice
  a_select_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   select_r != SEL_IDLE |-> !i_valid);

  // A tap is updated once a symbol, so each read of a sum precedes its own write
  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   e_valid_r |-> !(f_valid_r && f_index_r == e_index_r) && !(g_valid_r && g_index_r == e_index_r));

  // At least one tap is chosen, since the largest energy reaches the level
  a_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) done_r |-> chosen_r != '0);
`endif

endmodule
