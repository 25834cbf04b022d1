// Rake sums of one preamble symbol on the CIR and its slope

module al_rx_sfd_rake
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int H_W    = 12,
    localparam int D_W    = H_W + 1,
    localparam int RAKE_W = $clog2(RAKE_TAPS),
    localparam int Y_W    = D_W + BANK_ACC_W + 1 + RAKE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Rake taps and their central differences
    input logic [RAKE_TAPS-1:0][H_W-1:0] i_h_re,
    input logic [RAKE_TAPS-1:0][H_W-1:0] i_h_im,
    input logic [RAKE_TAPS-1:0][D_W-1:0] i_d_re,
    input logic [RAKE_TAPS-1:0][D_W-1:0] i_d_im,

    // Bank results of the rake window, taps 0 to 31 in consecutive cycles
    input logic         i_valid,
    input bank_result_t i_result,

    // Sums of conj(h) r and conj(d) r, one symbol
    output logic                             o_valid,
    output logic signed [           Y_W-1:0] o_y_re,
    output logic signed [           Y_W-1:0] o_y_im,
    output logic signed [           Y_W-1:0] o_yd_re,
    output logic signed [           Y_W-1:0] o_yd_im,
    output logic        [ BANK_SYMBOL_W-1:0] o_symbol,
    output logic        [SAMPLE_INDEX_W-1:0] o_start
);

  localparam int LOW_W = BANK_ACC_W / 2;
  localparam int TAP_LOW_W = D_W / 2 + 1;
  localparam int FULL_W = D_W + BANK_ACC_W;
  localparam int SUM_LOW_W = Y_W / 2;
  localparam int SUM_HIGH_W = Y_W - SUM_LOW_W;
  localparam int SUMS = 4;

  typedef logic signed [BANK_ACC_W-1:0] sample_t;
  typedef logic signed [D_W-1:0] tap_t;
  typedef logic signed [FULL_W-1:0] product_t;

  // Stage a, the beat
  logic                                  a_valid_r;
  logic                                  a_first_r;
  logic                                  a_last_r;
  logic        [        RAKE_W-1:0]      a_tap_r;
  sample_t                               a_re_r;
  sample_t                               a_im_r;

  // Stage b, the beat with its taps
  logic                                  b_valid_r;
  logic                                  b_first_r;
  logic                                  b_last_r;
  sample_t                               b_re_r;
  sample_t                               b_im_r;
  tap_t                                  b_h_re_r;
  tap_t                                  b_h_im_r;
  tap_t                                  b_d_re_r;
  tap_t                                  b_d_im_r;

  // Stage c, partial products
  logic                                  c_valid_r;
  logic                                  c_first_r;
  logic                                  c_last_r;

  // Stage p, whole products
  logic                                  p_valid_r;
  logic                                  p_first_r;
  logic                                  p_last_r;
  product_t                              p_hrr;
  product_t                              p_hii;
  product_t                              p_hri;
  product_t                              p_hir;
  product_t                              p_drr;
  product_t                              p_dii;
  product_t                              p_dri;
  product_t                              p_dir;

  // Stage d, one term of each sum
  logic                                  d_valid_r;
  logic                                  d_first_r;
  logic                                  d_last_r;
  logic signed [          Y_W-1:0]       d_y_re_r;
  logic signed [          Y_W-1:0]       d_y_im_r;
  logic signed [          Y_W-1:0]       d_yd_re_r;
  logic signed [          Y_W-1:0]       d_yd_im_r;

  // Sums in two halves, the high half a cycle behind with the low half's carry
  logic        [          Y_W-1:0]       d_terms       [SUMS];
  logic        [    SUM_LOW_W:0]         low_next      [SUMS];
  logic        [    SUM_LOW_W-1:0]       sum_low_r     [SUMS];
  logic        [   SUM_HIGH_W-1:0]       sum_high_r    [SUMS];
  logic        [   SUM_HIGH_W-1:0]       e_top_r       [SUMS];
  logic        [         SUMS-1:0]       e_carry_r;
  logic                                  e_valid_r;
  logic                                  e_first_r;
  logic                                  e_last_r;
  logic                                  done_r;
  logic        [ BANK_SYMBOL_W-1:0]      a_symbol_r;
  logic        [SAMPLE_INDEX_W-1:0]      a_start_r;
  logic        [ BANK_SYMBOL_W-1:0]      symbol_r;
  logic        [SAMPLE_INDEX_W-1:0]      start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      p_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r;
      p_valid_r <= c_valid_r;
      d_valid_r <= p_valid_r;
      e_valid_r <= d_valid_r;
      done_r    <= e_valid_r && e_last_r;
    end
  end

  // Register the beat and the symbol it belongs to
  always_ff @(posedge i_clk) begin
    a_first_r <= i_result.tap == '0;
    a_last_r  <= i_result.last;
    a_tap_r   <= RAKE_W'(i_result.tap);
    a_re_r    <= i_result.re;
    a_im_r    <= i_result.im;
    if (i_valid && i_result.tap == '0) begin
      a_symbol_r <= i_result.symbol;
      a_start_r  <= i_result.start;
    end
  end

  // Pick the taps of the beat. The beat's own copy loads with its valid only, so synthesis keeps
  // it apart from the channel estimate's register of the same results.
  always_ff @(posedge i_clk) begin
    b_first_r <= a_first_r;
    b_last_r  <= a_last_r;
    if (a_valid_r) begin
      b_re_r <= a_re_r;
      b_im_r <= a_im_r;
    end
    b_h_re_r  <= D_W'($signed(i_h_re[a_tap_r]));
    b_h_im_r  <= D_W'($signed(i_h_im[a_tap_r]));
    b_d_re_r  <= i_d_re[a_tap_r];
    b_d_im_r  <= i_d_im[a_tap_r];
  end

  // Multiply in two steps, the halves of the tap by the halves of the sample and then their sum
  always_ff @(posedge i_clk) begin
    c_first_r <= b_first_r;
    c_last_r  <= b_last_r;
    p_first_r <= c_first_r;
    p_last_r  <= c_last_r;
  end

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_hrr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_h_re_r),
      .i_b      (b_re_r),
      .o_product(p_hrr)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_hii (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_h_im_r),
      .i_b      (b_im_r),
      .o_product(p_hii)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_hri (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_h_re_r),
      .i_b      (b_im_r),
      .o_product(p_hri)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_hir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_h_im_r),
      .i_b      (b_re_r),
      .o_product(p_hir)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_drr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_d_re_r),
      .i_b      (b_re_r),
      .o_product(p_drr)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_dii (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_d_im_r),
      .i_b      (b_im_r),
      .o_product(p_dii)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_dri (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_d_re_r),
      .i_b      (b_im_r),
      .o_product(p_dri)
  );

  al_rx_mul_split #(
      .A_W    (D_W),
      .B_W    (BANK_ACC_W),
      .A_LOW_W(TAP_LOW_W),
      .B_LOW_W(LOW_W)
  ) u_mul_dir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (b_d_im_r),
      .i_b      (b_re_r),
      .o_product(p_dir)
  );

  // Terms of conj(h) r and conj(d) r
  always_ff @(posedge i_clk) begin
    d_first_r <= p_first_r;
    d_last_r  <= p_last_r;
    d_y_re_r  <= Y_W'(p_hrr) + Y_W'(p_hii);
    d_y_im_r  <= Y_W'(p_hri) - Y_W'(p_hir);
    d_yd_re_r <= Y_W'(p_drr) + Y_W'(p_dii);
    d_yd_im_r <= Y_W'(p_dri) - Y_W'(p_dir);
  end

  // Sum over the window, starting afresh on tap 0: the low halves first, the high halves a cycle
  // later with their carries
  assign d_terms[0] = d_y_re_r;
  assign d_terms[1] = d_y_im_r;
  assign d_terms[2] = d_yd_re_r;
  assign d_terms[3] = d_yd_im_r;

  always_comb begin
    for (int k = 0; k < SUMS; k++) begin
      low_next[k] = {1'b0, d_first_r ? SUM_LOW_W'(0) : sum_low_r[k]} + {1'b0, d_terms[k][SUM_LOW_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    e_first_r <= d_first_r;
    e_last_r  <= d_last_r;
    for (int k = 0; k < SUMS; k++) begin
      e_top_r[k]   <= d_terms[k][Y_W-1:SUM_LOW_W];
      e_carry_r[k] <= low_next[k][SUM_LOW_W];
      if (d_valid_r) begin
        sum_low_r[k] <= low_next[k][SUM_LOW_W-1:0];
      end
      if (e_valid_r) begin
        sum_high_r[k] <= (e_first_r ? SUM_HIGH_W'(0) : sum_high_r[k]) + e_top_r[k]
            + SUM_HIGH_W'(e_carry_r[k]);
      end
    end
    if (e_valid_r && e_last_r) begin
      symbol_r <= a_symbol_r;
      start_r  <= a_start_r;
    end
  end

  assign o_valid = done_r;
  assign o_y_re = {sum_high_r[0], sum_low_r[0]};
  assign o_y_im = {sum_high_r[1], sum_low_r[1]};
  assign o_yd_re = {sum_high_r[2], sum_low_r[2]};
  assign o_yd_im = {sum_high_r[3], sum_low_r[3]};
  assign o_symbol = symbol_r;
  assign o_start = start_r;

`ifndef SYNTHESIS
  // Only preamble results reach the rake
  a_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_result.kind == BANK_PREAMBLE);

  // A rake group is taps 0 to 31 on consecutive cycles
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   a_valid_r && !a_last_r |=> a_valid_r && a_tap_r == $past(a_tap_r) + 1'b1);
  a_group_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   a_valid_r && a_last_r |-> a_tap_r == RAKE_W'(RAKE_TAPS - 1));
  a_group_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   a_valid_r && a_first_r |-> !$past(a_valid_r) || $past(a_last_r));
`endif

endmodule
