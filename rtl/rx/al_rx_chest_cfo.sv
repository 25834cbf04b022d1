// Carrier-offset products of successive symbols

module al_rx_chest_cfo
  import al_rx_pkg::*;
#(
    parameter  int FIRST_TAP = 16,
    parameter  int TAPS      = 32,
    parameter  int PAIRS     = 8,
    localparam int PRODUCT_W = 2 * BANK_ACC_W,
    localparam int Z_W       = PRODUCT_W + 1 + $clog2(TAPS * PAIRS) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_clear,

    // Bank results, the first symbol only stored
    input logic                          i_valid,
    input logic        [ BANK_TAP_W-1:0] i_tap,
    input logic signed [ BANK_ACC_W-1:0] i_re,
    input logic signed [ BANK_ACC_W-1:0] i_im,
    input logic                          i_store_only,

    // Sum of r_m[t] conj(r_{m-1}[t])
    output logic signed [Z_W-1:0] o_z_re,
    output logic signed [Z_W-1:0] o_z_im,
    output logic                  o_idle
);

  localparam int INDEX_W = $clog2(TAPS);
  localparam int BANKS = 2;
  localparam int DEPTH = TAPS / BANKS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = 2 * BANK_ACC_W;
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int Z_LOW_W = Z_W / 2;
  localparam int Z_HIGH_W = Z_W - Z_LOW_W;
  localparam logic [BANK_TAP_W:0] FIRST = (BANK_TAP_W + 1)'(FIRST_TAP);
  localparam logic [BANK_TAP_W:0] END = (BANK_TAP_W + 1)'(FIRST_TAP + TAPS);

  localparam int SAMPLE_LOW_W = BANK_ACC_W / 2;

  typedef logic signed [BANK_ACC_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic                     in_window;
  logic [ INDEX_W-1:0]      in_index;

  // Stage a, the beat and the read of the previous symbol's tap
  logic                     a_valid_r;
  logic [ INDEX_W-1:0]      a_index_r;
  sample_t                  a_re_r;
  sample_t                  a_im_r;
  logic                     a_store_r;

  // Stage b, write-back and products
  logic                     b_valid_r;
  logic [ INDEX_W-1:0]      b_index_r;
  sample_t                  b_re_r;
  sample_t                  b_im_r;
  logic                     b_store_r;
  sample_t                  prev_re;
  sample_t                  prev_im;

  // Stage c, both operands registered
  logic                     c_valid_r;
  sample_t                  c_re_r;
  sample_t                  c_im_r;
  sample_t                  c_prev_re_r;
  sample_t                  c_prev_im_r;

  // Stage d, partial products, and stage j, whole products
  logic                     d_valid_r;
  logic                     j_valid_r;
  product_t                 j_rr;
  product_t                 j_ii;
  product_t                 j_ir;
  product_t                 j_ri;

  // Stage e, one term
  logic                     e_valid_r;
  logic signed [TERM_W-1:0] e_re_r;
  logic signed [TERM_W-1:0] e_im_r;

  // Sums in two halves, the high half a cycle behind with the low half's carry
  logic [ Z_LOW_W-1:0]      z_re_low_r;
  logic [ Z_LOW_W-1:0]      z_im_low_r;
  logic [Z_HIGH_W-1:0]      z_re_high_r;
  logic [Z_HIGH_W-1:0]      z_im_high_r;
  logic                     f_valid_r;
  logic                     f_re_carry_r;
  logic                     f_im_carry_r;
  logic [Z_HIGH_W-1:0]      f_re_high_r;
  logic [Z_HIGH_W-1:0]      f_im_high_r;
  logic signed [   Z_W-1:0] e_re_wide;
  logic signed [   Z_W-1:0] e_im_wide;
  logic [ Z_LOW_W:0]        re_low_sum;
  logic [ Z_LOW_W:0]        im_low_sum;

  logic [   BANKS-1:0]      ram_en;
  logic [   BANKS-1:0]      ram_we;
  logic [  ADDR_W-1:0]      ram_addr  [BANKS];
  logic [  WORD_W-1:0]      ram_rdata [BANKS];

  // Keep the taps of the window
  assign in_window = {1'b0, i_tap} >= FIRST && {1'b0, i_tap} < END;
  assign in_index = INDEX_W'(i_tap - BANK_TAP_W'(FIRST_TAP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
      d_valid_r <= 1'b0;
      j_valid_r <= 1'b0;
      e_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid && in_window;
      b_valid_r <= a_valid_r;
      c_valid_r <= b_valid_r && !b_store_r;
      d_valid_r <= c_valid_r;
      j_valid_r <= d_valid_r;
      e_valid_r <= j_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_index_r <= in_index;
    a_re_r    <= i_re;
    a_im_r    <= i_im;
    a_store_r <= i_store_only;
    b_index_r <= a_index_r;
    b_re_r    <= a_re_r;
    b_im_r    <= a_im_r;
    b_store_r <= a_store_r;
  end

  // Read in stage a, write the new value back in stage b, so the two banks alternate
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_en[b]   = 1'b0;
      ram_we[b]   = 1'b0;
      ram_addr[b] = '0;
      if (b_valid_r && b_index_r[0] == 1'(b)) begin
        ram_en[b]   = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = b_index_r[INDEX_W-1:1];
      end else if (a_valid_r && a_index_r[0] == 1'(b)) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = a_index_r[INDEX_W-1:1];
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
        .i_wdata({b_re_r, b_im_r}),
        .o_rdata(ram_rdata[b])
    );
  end

  assign prev_re = ram_rdata[b_index_r[0]][WORD_W-1:BANK_ACC_W];
  assign prev_im = ram_rdata[b_index_r[0]][BANK_ACC_W-1:0];

  // Multiply by the conjugate of the previous symbol
  always_ff @(posedge i_clk) begin
    c_re_r      <= b_re_r;
    c_im_r      <= b_im_r;
    c_prev_re_r <= prev_re;
    c_prev_im_r <= prev_im;
  end

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_rr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_re_r),
      .i_b      (c_prev_re_r),
      .o_product(j_rr)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ii (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_im_r),
      .i_b      (c_prev_im_r),
      .o_product(j_ii)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_im_r),
      .i_b      (c_prev_re_r),
      .o_product(j_ir)
  );

  al_rx_mul_split #(
      .A_W    (BANK_ACC_W),
      .B_W    (BANK_ACC_W),
      .B_LOW_W(SAMPLE_LOW_W)
  ) u_mul_ri (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (c_re_r),
      .i_b      (c_prev_im_r),
      .o_product(j_ri)
  );

  always_ff @(posedge i_clk) begin
    e_re_r <= TERM_W'(j_rr) + TERM_W'(j_ii);
    e_im_r <= TERM_W'(j_ir) - TERM_W'(j_ri);
  end

  // Sum over taps and pairs, the low halves first
  assign e_re_wide = Z_W'(e_re_r);
  assign e_im_wide = Z_W'(e_im_r);
  assign re_low_sum = {1'b0, z_re_low_r} + {1'b0, e_re_wide[Z_LOW_W-1:0]};
  assign im_low_sum = {1'b0, z_im_low_r} + {1'b0, e_im_wide[Z_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_clear) begin
      f_valid_r <= 1'b0;
      z_re_low_r <= '0;
      z_im_low_r <= '0;
    end else begin
      f_valid_r <= e_valid_r;
      if (e_valid_r) begin
        z_re_low_r <= re_low_sum[Z_LOW_W-1:0];
        z_im_low_r <= im_low_sum[Z_LOW_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    f_re_carry_r <= re_low_sum[Z_LOW_W];
    f_im_carry_r <= im_low_sum[Z_LOW_W];
    f_re_high_r  <= e_re_wide[Z_W-1:Z_LOW_W];
    f_im_high_r  <= e_im_wide[Z_W-1:Z_LOW_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_clear) begin
      z_re_high_r <= '0;
      z_im_high_r <= '0;
    end else if (f_valid_r) begin
      z_re_high_r <= z_re_high_r + f_re_high_r + Z_HIGH_W'(f_re_carry_r);
      z_im_high_r <= z_im_high_r + f_im_high_r + Z_HIGH_W'(f_im_carry_r);
    end
  end

  assign o_z_re = {z_re_high_r, z_re_low_r};
  assign o_z_im = {z_im_high_r, z_im_low_r};
  assign o_idle = !a_valid_r && !b_valid_r && !c_valid_r && !d_valid_r && !j_valid_r && !e_valid_r
      && !f_valid_r;

`ifndef SYNTHESIS
  // Window taps come on consecutive cycles, so the two banks alternate
  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   a_valid_r && b_valid_r |-> a_index_r[0] != b_index_r[0]);

  // A clear never meets a term in flight
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> o_idle);
`endif

endmodule
