// Coherent CIR accumulation over the estimate symbols

module al_rx_chest_cir
  import al_rx_pkg::*;
#(
    parameter  int TRIG_W        = 14,
    parameter  int TRIG_FRAC     = 12,
    parameter  int CIR_W         = 16,
    parameter  int TERM_SHIFT    = 4,
    parameter  int TAPS          = BANK_TAPS,
    parameter  int MEASURE_FIRST = 16,
    parameter  int MEASURE_TAPS  = 32,
    localparam int TAP_W         = $clog2(TAPS),
    localparam int MAG_W         = CIR_W,
    // Up to 30 earlier symbols of 32 products below 2^23 each
    localparam int W_W           = 2 * CIR_W + 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Bank results of one estimate symbol, derotated by the given phasor
    input logic                         i_valid,
    input logic        [     TAP_W-1:0] i_tap,
    input logic signed [BANK_ACC_W-1:0] i_re,
    input logic signed [BANK_ACC_W-1:0] i_im,
    input logic                         i_first_symbol,
    input logic                         i_last_symbol,
    input logic signed [    TRIG_W-1:0] i_cos,
    input logic signed [    TRIG_W-1:0] i_sin,

    // Sum over the chosen taps of a span of each term times the conjugate of the sum before it
    input  logic                           i_measure,
    input  logic        [MEASURE_TAPS-1:0] i_measure_mask,
    input  logic                           i_measure_clear,
    output logic signed [         W_W-1:0] o_w_re,
    output logic signed [         W_W-1:0] o_w_im,

    // Strongest tap of the last symbol
    output logic [MAG_W-1:0] o_max,
    output logic [TAP_W-1:0] o_max_tap,
    output logic             o_idle,

    // Read port for the taps unit
    input  logic                    i_rd_valid,
    input  logic        [TAP_W-1:0] i_rd_tap,
    output logic                    o_rd_valid,
    output logic signed [CIR_W-1:0] o_rd_re,
    output logic signed [CIR_W-1:0] o_rd_im
);

  localparam int BANKS = 4;
  localparam int BANK_SEL_W = $clog2(BANKS);
  localparam int DEPTH = TAPS / BANKS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = 2 * CIR_W;
  localparam int PRODUCT_W = BANK_ACC_W + TRIG_W;
  localparam int SAMPLE_LOW_W = BANK_ACC_W / 2;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int DROP = TRIG_FRAC + TERM_SHIFT;
  localparam int TERM_W = SUM_W - DROP;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (DROP - 1);

  localparam int OLD_LOW_W = CIR_W / 2;
  localparam int MEASURE_INDEX_W = $clog2(MEASURE_TAPS);
  localparam int MEASURE_W = CIR_W + TERM_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CIR_W-1:0] cir_t;
  typedef logic signed [BANK_ACC_W-1:0] sample_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [MEASURE_W-1:0] measure_t;

  function automatic logic [CIR_W-1:0] absolute(cir_t value);
    absolute = value[CIR_W-1] ? CIR_W'(-value) : CIR_W'(value);
  endfunction

  // Magnitude within 3 percent from the larger and smaller part sizes, the larger of L and
  // 7/8 L + S/2. The first-path threshold compares paths of different phase, so the estimate must
  // not favour one phase. The blend exceeds L exactly when S/2 exceeds L/8, so that test needs no
  // sum.
  function automatic logic [MAG_W-1:0] magnitude(logic [CIR_W-1:0] larger,
                                                 logic [CIR_W-1:0] smaller);
    logic [MAG_W-1:0] blend;
    blend = MAG_W'(larger) - MAG_W'(larger >> 3) + MAG_W'(smaller >> 1);
    magnitude = ((smaller >> 1) > (larger >> 3)) ? blend : MAG_W'(larger);
  endfunction

  // Stage a, the beat and its memory read
  logic                         a_valid_r;
  logic        [     TAP_W-1:0] a_tap_r;
  logic                         a_measure_r;
  logic signed [BANK_ACC_W-1:0] a_re_r;
  logic signed [BANK_ACC_W-1:0] a_im_r;
  logic                         a_first_r;
  logic                         a_last_r;

  // Stage b, partial products
  logic                         b_valid_r;
  logic        [     TAP_W-1:0] b_tap_r;
  logic                         b_first_r;
  logic                         b_last_r;
  logic                         b_measure_r;

  // Stage p, whole products
  logic                         p_valid_r;
  logic        [     TAP_W-1:0] p_tap_r;
  logic                         p_first_r;
  logic                         p_last_r;
  logic                         p_measure_r;
  product_t                     p_rc;
  product_t                     p_is;
  product_t                     p_ic;
  product_t                     p_rs;

  // Stage c, derotated term, added and written back
  logic                         c_valid_r;
  logic        [     TAP_W-1:0] c_tap_r;
  logic                         c_first_r;
  logic                         c_last_r;
  logic                         c_measure_r;
  logic signed [    TERM_W-1:0] c_term_re_r;
  logic signed [    TERM_W-1:0] c_term_im_r;
  cir_t                         c_sum_re;
  cir_t                         c_sum_im;

  // Stage d, the new value, stage e, its larger and smaller part sizes, and stage f, its magnitude
  logic                         d_valid_r;
  logic        [     TAP_W-1:0] d_tap_r;
  cir_t                         d_sum_re_r;
  cir_t                         d_sum_im_r;
  logic                         d_first_tap_r;
  logic                         e_valid_r;
  logic        [     TAP_W-1:0] e_tap_r;
  logic        [     CIR_W-1:0] d_abs_re;
  logic        [     CIR_W-1:0] d_abs_im;
  logic        [     CIR_W-1:0] e_larger_r;
  logic        [     CIR_W-1:0] e_smaller_r;
  logic                         e_first_tap_r;
  logic                         f_valid_r;
  logic        [     TAP_W-1:0] f_tap_r;
  logic        [     MAG_W-1:0] f_mag_r;
  logic                         f_first_tap_r;

  logic        [     MAG_W-1:0] max_r;

  // Products of the measure in two stages, d and e, and their sum in stage f
  logic                         c_in_span;
  logic                         dw_valid_r;
  logic                         pw_valid_r;
  measure_t                     pw_rr;
  measure_t                     pw_ii;
  measure_t                     pw_ri;
  measure_t                     pw_ir;
  logic                         ew_valid_r;
  logic signed [       W_W-1:0] ew_re_r;
  logic signed [       W_W-1:0] ew_im_r;
  logic signed [       W_W-1:0] w_re_r;
  logic signed [       W_W-1:0] w_im_r;
  logic signed [       W_W-1:0] w_next_re;
  logic signed [       W_W-1:0] w_next_im;
  logic        [     TAP_W-1:0] max_tap_r;

  // Memory banks by tap modulo 4
  logic        [     BANKS-1:0] ram_en;
  logic        [     BANKS-1:0] ram_we;
  logic        [    ADDR_W-1:0] ram_addr      [BANKS];
  logic        [    WORD_W-1:0] ram_wdata;
  logic        [    WORD_W-1:0] ram_rdata     [BANKS];
  logic        [     BANKS-1:0] old_select_r;
  cir_t                         old_re;
  cir_t                         old_im;
  logic                         rd_valid_r;
  logic        [BANK_SEL_W-1:0] rd_bank_r;
  logic signed [     SUM_W-1:0] sum_re;
  logic signed [     SUM_W-1:0] sum_im;

  // Register the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      p_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
      f_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
      b_valid_r <= a_valid_r;
      p_valid_r <= b_valid_r;
      c_valid_r <= p_valid_r;
      d_valid_r <= c_valid_r;
      e_valid_r <= d_valid_r;
      f_valid_r <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_tap_r   <= i_tap;
    a_re_r    <= i_re;
    a_im_r    <= i_im;
    a_first_r <= i_first_symbol;
    a_last_r  <= i_last_symbol;
    a_measure_r <= i_measure;
  end

  // Multiply by the phasor cos - j sin, by the sample's low and high halves and then their sum
  always_ff @(posedge i_clk) begin
    b_tap_r <= a_tap_r;
    b_first_r <= a_first_r;
    b_last_r <= a_last_r;
    b_measure_r <= a_measure_r;
  end

  always_ff @(posedge i_clk) begin
    p_tap_r     <= b_tap_r;
    p_first_r   <= b_first_r;
    p_last_r    <= b_last_r;
    p_measure_r <= b_measure_r;
  end

  al_rx_mul_split #(
      .A_W    (TRIG_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_rc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (i_cos),
      .i_b      (a_re_r),
      .o_product(p_rc)
  );

  al_rx_mul_split #(
      .A_W    (TRIG_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_is (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (i_sin),
      .i_b      (a_im_r),
      .o_product(p_is)
  );

  al_rx_mul_split #(
      .A_W    (TRIG_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ic (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (i_cos),
      .i_b      (a_im_r),
      .o_product(p_ic)
  );

  al_rx_mul_split #(
      .A_W    (TRIG_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_rs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (i_sin),
      .i_b      (a_re_r),
      .o_product(p_rs)
  );

  // Round the derotated term to the accumulator's scale
  assign sum_re = SUM_W'(p_rc) + SUM_W'(p_is) + ROUND_HALF;
  assign sum_im = SUM_W'(p_ic) - SUM_W'(p_rs) + ROUND_HALF;

  always_ff @(posedge i_clk) begin
    c_tap_r <= p_tap_r;
    for (int b = 0; b < BANKS; b++) begin
      old_select_r[b] <= p_tap_r[BANK_SEL_W-1:0] == BANK_SEL_W'(b);
    end
    c_first_r   <= p_first_r;
    c_last_r    <= p_last_r;
    c_measure_r <= p_measure_r;
    c_term_re_r <= TERM_W'(sum_re >>> DROP);
    c_term_im_r <= TERM_W'(sum_im >>> DROP);
  end

  // Add the stored value read in stage a, three cycles before, or start afresh on the first symbol.
  // The bank is picked by its own one-hot copy of the tap, because the measure's products follow
  // the pick in the same stage.
  always_comb begin
    old_re = '0;
    old_im = '0;
    for (int b = 0; b < BANKS; b++) begin
      old_re = old_re | (ram_rdata[b][WORD_W-1:CIR_W] & {CIR_W{old_select_r[b]}});
      old_im = old_im | (ram_rdata[b][CIR_W-1:0] & {CIR_W{old_select_r[b]}});
    end
  end

  assign c_sum_re  = (c_first_r ? '0 : old_re) + CIR_W'(c_term_re_r);
  assign c_sum_im  = (c_first_r ? '0 : old_im) + CIR_W'(c_term_im_r);
  assign ram_wdata = {c_sum_re, c_sum_im};

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_en[b]   = 1'b0;
      ram_we[b]   = 1'b0;
      ram_addr[b] = '0;
      if (c_valid_r && c_tap_r[BANK_SEL_W-1:0] == BANK_SEL_W'(b)) begin
        ram_en[b]   = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = c_tap_r[TAP_W-1:BANK_SEL_W];
      end else if (a_valid_r && a_tap_r[BANK_SEL_W-1:0] == BANK_SEL_W'(b)) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = a_tap_r[TAP_W-1:BANK_SEL_W];
      end else if (i_rd_valid && i_rd_tap[BANK_SEL_W-1:0] == BANK_SEL_W'(b)) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = i_rd_tap[TAP_W-1:BANK_SEL_W];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    al_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[b])
    );
  end

  // Order the new value's part sizes, then form its magnitude
  assign d_abs_re = absolute(d_sum_re_r);
  assign d_abs_im = absolute(d_sum_im_r);

  always_ff @(posedge i_clk) begin
    d_tap_r       <= c_tap_r;
    d_sum_re_r    <= c_sum_re;
    d_sum_im_r    <= c_sum_im;
    d_first_tap_r <= c_last_r && c_tap_r == '0;
    e_tap_r       <= d_tap_r;
    e_larger_r    <= (d_abs_re > d_abs_im) ? d_abs_re : d_abs_im;
    e_smaller_r   <= (d_abs_re > d_abs_im) ? d_abs_im : d_abs_re;
    e_first_tap_r <= d_first_tap_r;
    f_tap_r       <= e_tap_r;
    f_mag_r       <= magnitude(e_larger_r, e_smaller_r);
    f_first_tap_r <= e_first_tap_r;
  end

  // Track the strongest tap of the last symbol, the earliest on equal magnitudes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      max_r     <= '0;
      max_tap_r <= '0;
    end else if (f_valid_r && (f_first_tap_r || f_mag_r > max_r)) begin
      max_r     <= f_mag_r;
      max_tap_r <= f_tap_r;
    end
  end

  // Measure the term against the sum of the earlier symbols over the span
  assign c_in_span = c_tap_r >= TAP_W'(MEASURE_FIRST) && c_tap_r < TAP_W'(MEASURE_FIRST + MEASURE_TAPS)
      && i_measure_mask[MEASURE_INDEX_W'(c_tap_r - TAP_W'(MEASURE_FIRST))];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      dw_valid_r <= 1'b0;
      pw_valid_r <= 1'b0;
      ew_valid_r <= 1'b0;
    end else begin
      dw_valid_r <= c_valid_r && c_measure_r && !c_first_r && c_in_span;
      pw_valid_r <= dw_valid_r;
      ew_valid_r <= pw_valid_r;
    end
  end

  al_rx_mul_split #(
      .A_W    (TERM_W),
      .B_W    (CIR_W),
      .B_LOW_W(OLD_LOW_W)
  ) u_measure_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_term_re_r),
      .i_b      (old_re),
      .o_product(pw_rr)
  );

  al_rx_mul_split #(
      .A_W    (TERM_W),
      .B_W    (CIR_W),
      .B_LOW_W(OLD_LOW_W)
  ) u_measure_ii (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_term_im_r),
      .i_b      (old_im),
      .o_product(pw_ii)
  );

  al_rx_mul_split #(
      .A_W    (TERM_W),
      .B_W    (CIR_W),
      .B_LOW_W(OLD_LOW_W)
  ) u_measure_ri (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_term_im_r),
      .i_b      (old_re),
      .o_product(pw_ri)
  );

  al_rx_mul_split #(
      .A_W    (TERM_W),
      .B_W    (CIR_W),
      .B_LOW_W(OLD_LOW_W)
  ) u_measure_ir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_term_re_r),
      .i_b      (old_im),
      .o_product(pw_ir)
  );

  always_ff @(posedge i_clk) begin
    ew_re_r <= W_W'(pw_rr) + W_W'(pw_ii);
    ew_im_r <= W_W'(pw_ri) - W_W'(pw_ir);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_measure_clear) begin
      w_re_r <= '0;
      w_im_r <= '0;
    end else if (ew_valid_r) begin
      w_re_r <= w_next_re;
      w_im_r <= w_next_im;
    end
  end

  assign w_next_re = w_re_r + ew_re_r;
  assign w_next_im = w_im_r + ew_im_r;

  assign o_w_re = w_re_r;
  assign o_w_im = w_im_r;

  // Read port, one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_r <= i_rd_tap[BANK_SEL_W-1:0];
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_re = ram_rdata[rd_bank_r][WORD_W-1:CIR_W];
  assign o_rd_im = ram_rdata[rd_bank_r][CIR_W-1:0];
  assign o_max = max_r;
  assign o_max_tap = max_tap_r;
  assign o_idle = !a_valid_r && !b_valid_r && !p_valid_r && !c_valid_r && !d_valid_r && !e_valid_r
      && !f_valid_r && !dw_valid_r && !pw_valid_r && !ew_valid_r;

`ifndef SYNTHESIS
  // Beats of a symbol come on consecutive cycles in tap order
  a_tap_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   a_valid_r && a_tap_r != TAP_W'(TAPS - 1) |=> a_valid_r && a_tap_r == $past(
      a_tap_r
  ) + 1'b1);

  // No bank is read and written in one cycle
  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c_valid_r && a_valid_r |-> c_tap_r[BANK_SEL_W-1:0] != a_tap_r[BANK_SEL_W-1:0]);

  // Reads of the taps unit wait for an idle pipeline
  a_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !a_valid_r && !c_valid_r);

  // A stored value stays on its bank's output from its read to its write
  logic [BANKS-1:0] ram_en_d1_r;
  logic [BANKS-1:0] ram_en_d2_r;
  always_ff @(posedge i_clk) begin
    ram_en_d1_r <= ram_en;
    ram_en_d2_r <= ram_en_d1_r;
  end

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   c_valid_r && !c_first_r |-> !ram_en_d1_r[c_tap_r[BANK_SEL_W-1:0]]
                   && !ram_en_d2_r[c_tap_r[BANK_SEL_W-1:0]]);

  // The one-hot copy picks the bank of the tap in stage c
  a_old_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   c_valid_r |-> old_select_r == BANKS'(1) << c_tap_r[BANK_SEL_W-1:0]);

  // A symbol's flags hold over its beats
  a_flags_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   a_valid_r && i_valid && i_tap != '0 |-> i_first_symbol == a_first_r && i_last_symbol == a_last_r);

  // The measure never wraps: two terms of one sign never give a sum of the other
  a_measure_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort || i_measure_clear)
                   ew_valid_r |-> (w_re_r[W_W-1] != ew_re_r[W_W-1] || w_next_re[W_W-1] == w_re_r[W_W-1])
                   && (w_im_r[W_W-1] != ew_im_r[W_W-1] || w_next_im[W_W-1] == w_im_r[W_W-1]));

  // The accumulator never wraps at up to 63 symbols
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c_valid_r && !c_first_r |->
                   (old_re[CIR_W-1] != c_term_re_r[TERM_W-1] || c_sum_re[CIR_W-1] == old_re[CIR_W-1]) &&
                   (old_im[CIR_W-1] != c_term_im_r[TERM_W-1] || c_sum_im[CIR_W-1] == old_im[CIR_W-1]));
`endif

endmodule
