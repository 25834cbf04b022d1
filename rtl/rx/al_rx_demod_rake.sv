// Demodulator rake on the despread bursts

module al_rx_demod_rake
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Channel estimate, one tap a beat
    input  logic                 i_cir_valid,
    input  logic [CIR_TAP_W-1:0] i_cir_tap,
    input  cir_t                 i_cir,
    output logic                 o_cir_ready,

    // Despread taps from the bank
    input logic         i_bank_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Taps are counted here, so the group's start index is not read
    input bank_result_t i_bank,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sums of one half, in the cycle after its last tap, and whether the symbol is the first
    // on newly loaded weights
    output logic                           o_valid,
    output logic                           o_half,
    output logic       [BANK_SYMBOL_W-1:0] o_number,
    output rake_sums_t                     o_sums,
    output logic                           o_fresh,
    output logic                           o_unready
);

  localparam int MAG_W = CIR_W;
  localparam int LEAD_W = $clog2(MAG_W);
  localparam logic signed [H_W-1:0] H_MAX = {1'b0, {(H_W - 1) {1'b1}}};
  localparam logic signed [H_W-1:0] H_MIN = -H_MAX;
  localparam logic [CIR_TAP_W-1:0] TAP_LAST = CIR_TAP_W'(RAKE_TAPS - 1);
  localparam int SETS = 2;

  typedef logic signed [BANK_ACC_W-1:0] despread_t;
  typedef logic signed [PROD_W-1:0] product_t;
  localparam int SAMPLE_LOW_W = BANK_ACC_W / 2;

  typedef logic signed [CIR_W:0] wide_t;

  localparam wide_t WIDE_ONE = wide_t'(1);

  // Two weight sets, one in use and one being loaded, each with its scale
  cir_t cir_r[SETS][RAKE_TAPS];
  logic use_r;
  logic ready_r;
  logic ready_nxt;
  logic fresh_r;
  logic fresh_nxt;
  logic swap;
  logic [RAKE_TAPS-1:0] filled_r;
  logic [RAKE_TAPS-1:0] filled_nxt;
  logic [MAG_W-1:0] peak_bits_r[SETS];
  logic [MAG_W-1:0] peak_bits_nxt[SETS];
  logic [CIR_SHIFT_W-1:0] shift[SETS];
  logic [CIR_SHIFT_W-1:0] shift_less_r[SETS];
  logic shift_zero_r[SETS];
  logic in_symbol_r;
  logic in_symbol_nxt;
  logic symbol_fresh_r;

  // Stage 1: despread tap and the raw template taps
  logic s1_valid_r;
  logic s1_fresh_r;
  logic s1_shift_zero_r;
  logic s1_first_r;
  logic s1_last_r;
  logic s1_half_r;
  logic [BANK_SYMBOL_W-1:0] s1_number_r;
  despread_t s1_re_r;
  despread_t s1_im_r;
  cir_t s1_taps_r[TEMPLATES];

  // Stage 2: normalised template taps
  logic s2_valid_r;
  logic s2_fresh_r;
  logic s2_first_r;
  logic s2_last_r;
  logic s2_half_r;
  logic [BANK_SYMBOL_W-1:0] s2_number_r;
  despread_t s2_re_r;
  despread_t s2_im_r;
  tap_t s2_taps_r[TEMPLATES];

  // Stages 3 and 4: products, from the sample's low and high halves
  logic s3_valid_r;
  logic s3_fresh_r;
  logic s3_first_r;
  logic s3_last_r;
  logic s3_half_r;
  logic [BANK_SYMBOL_W-1:0] s3_number_r;
  product_t p_rr[TEMPLATES];
  product_t p_ii[TEMPLATES];
  product_t p_ri[TEMPLATES];
  product_t p_ir[TEMPLATES];

  logic s4_valid_r;
  logic s4_fresh_r;
  logic s4_first_r;
  logic s4_last_r;
  logic s4_half_r;
  logic [BANK_SYMBOL_W-1:0] s4_number_r;

  // Stage 5: sums of each product, joined into the templates' sums at the output
  logic signed [Y_W-1:0] acc_rr_r[TEMPLATES];
  logic signed [Y_W-1:0] acc_ii_r[TEMPLATES];
  logic signed [Y_W-1:0] acc_ri_r[TEMPLATES];
  logic signed [Y_W-1:0] acc_ir_r[TEMPLATES];
  rake_sums_t sums;
  logic out_valid_r;
  logic out_half_r;
  logic out_fresh_r;
  logic [BANK_SYMBOL_W-1:0] out_number_r;

  logic take;
  logic symbol_start;
  logic [CIR_TAP_W-1:0] tap;
  logic read_set;
  logic read_shift_zero;
  logic [CIR_SHIFT_W-1:0] read_shift_less;
  tap_t taps_norm[TEMPLATES];

  // Magnitude bits of a component
  function automatic logic [MAG_W-1:0] magnitude(logic signed [CIR_W-1:0] value);
    return value[CIR_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // Shift right by all but one of the amount, the first half of rounding half up
  function automatic logic signed [CIR_W-1:0] pre_shift(logic signed [CIR_W-1:0] value);
    return read_shift_zero ? value : value >>> read_shift_less;
  endfunction

  // Add the rounding bit and drop it, then saturate to H_W bits
  function automatic logic signed [H_W-1:0] normalise(logic signed [CIR_W-1:0] value);
    wide_t rounded;
    if (s1_shift_zero_r) rounded = wide_t'(value);
    else rounded = (wide_t'(value) + WIDE_ONE) >>> 1;
    if (rounded > wide_t'(H_MAX)) return H_MAX;
    if (rounded < wide_t'(H_MIN)) return H_MIN;
    return H_W'(rounded);
  endfunction

  // Take the burst taps; a symbol runs from tap 0 of its first half to the last tap of its second
  assign take = i_bank_valid && (i_bank.kind != BANK_PREAMBLE) && !i_abort;
  assign tap = i_bank.tap[CIR_TAP_W-1:0];
  assign symbol_start = take && i_bank.kind == BANK_HALF0 && i_bank.tap == '0;

  // Load a set into the free bank, keeping the OR of every magnitude for its scale. A load that
  // starts on a complete set not yet in use replaces it, so the newest set wins.
  always_comb begin
    filled_nxt = filled_r;
    peak_bits_nxt = peak_bits_r;
    if (i_cir_valid) begin
      if (&filled_r) begin
        filled_nxt = '0;
        peak_bits_nxt[!use_r] = '0;
      end
      filled_nxt[i_cir_tap] = 1'b1;
      peak_bits_nxt[!use_r] = peak_bits_nxt[!use_r] | magnitude(i_cir.re) | magnitude(i_cir.im);
    end

    // Put a complete set in use between symbols, so both halves of a symbol see one set
    swap = &filled_r && !i_cir_valid && !in_symbol_r && !symbol_start;
    ready_nxt = ready_r || swap;
    fresh_nxt = (fresh_r || (swap && ready_r)) && !symbol_start;
    in_symbol_nxt = in_symbol_r;
    if (symbol_start) in_symbol_nxt = 1'b1;
    if (take && i_bank.last && i_bank.kind == BANK_HALF1) in_symbol_nxt = 1'b0;
    if (swap) begin
      filled_nxt = '0;
      peak_bits_nxt[use_r] = '0;
    end

    if (i_abort) begin
      filled_nxt = '0;
      peak_bits_nxt[0] = '0;
      peak_bits_nxt[1] = '0;
      ready_nxt = 1'b0;
      fresh_nxt = 1'b0;
      in_symbol_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_r <= 1'b0;
      ready_r <= 1'b0;
      fresh_r <= 1'b0;
      filled_r <= '0;
      peak_bits_r[0] <= '0;
      peak_bits_r[1] <= '0;
      in_symbol_r <= 1'b0;
    end else begin
      if (swap && !i_abort) use_r <= !use_r;
      ready_r <= ready_nxt;
      fresh_r <= fresh_nxt;
      filled_r <= filled_nxt;
      peak_bits_r <= peak_bits_nxt;
      in_symbol_r <= in_symbol_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cir_valid) cir_r[!use_r][i_cir_tap] <= i_cir;
  end

  assign o_cir_ready = ready_r;

  // Find the shift that brings each set's largest component into [2^(H_W-2), 2^(H_W-1))
  always_comb begin
    for (int bank = 0; bank < SETS; bank++) begin
      logic [LEAD_W-1:0] lead;
      lead = '0;
      for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
        if (peak_bits_r[bank][bit_index]) lead = LEAD_W'(bit_index);
      end
      if (int'(lead) + 2 > H_W) shift[bank] = CIR_SHIFT_W'(int'(lead) + 2 - H_W);
      else shift[bank] = '0;
    end
  end

  // Register each set's scale, steady from its last tap on, at least a cycle before it is used
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < SETS; bank++) begin
      shift_less_r[bank] <= shift[bank] - 1'b1;
      shift_zero_r[bank] <= shift[bank] == '0;
    end
  end

  // Stage 1: read the three template taps of the set in use and shift them
  assign read_set = use_r;
  assign read_shift_zero = shift_zero_r[read_set];
  assign read_shift_less = shift_less_r[read_set];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= take;
  end

  // Mark every tap of the first symbol on a new set
  always_ff @(posedge i_clk) begin
    if (symbol_start) symbol_fresh_r <= fresh_r;
  end

  always_ff @(posedge i_clk) begin
    s1_fresh_r <= symbol_start ? fresh_r : symbol_fresh_r;
    s1_shift_zero_r <= read_shift_zero;
    s1_first_r <= (i_bank.tap == '0);
    s1_last_r <= i_bank.last;
    s1_half_r <= (i_bank.kind == BANK_HALF1);
    s1_number_r <= i_bank.symbol;
    s1_re_r <= i_bank.re;
    s1_im_r <= i_bank.im;
    s1_taps_r[T_ON].re <= pre_shift(cir_r[read_set][tap].re);
    s1_taps_r[T_ON].im <= pre_shift(cir_r[read_set][tap].im);
    s1_taps_r[T_EARLY].re <= (tap == TAP_LAST) ? '0 : pre_shift(cir_r[read_set][tap+1'b1].re);
    s1_taps_r[T_EARLY].im <= (tap == TAP_LAST) ? '0 : pre_shift(cir_r[read_set][tap+1'b1].im);
    s1_taps_r[T_LATE].re <= (tap == '0) ? '0 : pre_shift(cir_r[read_set][tap-1'b1].re);
    s1_taps_r[T_LATE].im <= (tap == '0) ? '0 : pre_shift(cir_r[read_set][tap-1'b1].im);
  end

  // Stage 2: normalise the template taps
  always_comb begin
    for (int template_index = 0; template_index < TEMPLATES; template_index++) begin
      taps_norm[template_index].re = normalise(s1_taps_r[template_index].re);
      taps_norm[template_index].im = normalise(s1_taps_r[template_index].im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_fresh_r <= s1_fresh_r;
    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_half_r <= s1_half_r;
    s2_number_r <= s1_number_r;
    s2_re_r <= s1_re_r;
    s2_im_r <= s1_im_r;
    s2_taps_r <= taps_norm;
  end

  // Stages 3 and 4: multiply conj(h) d for every template, by the sample's low and high halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_fresh_r  <= s2_fresh_r;
    s3_first_r  <= s2_first_r;
    s3_last_r   <= s2_last_r;
    s3_half_r   <= s2_half_r;
    s3_number_r <= s2_number_r;
  end

  for (genvar template_index = 0; template_index < TEMPLATES; template_index++) begin : g_products
    al_rx_mul_split #(
        .A_W    (BANK_ACC_W),
        .B_W    (H_W),
        .A_LOW_W(SAMPLE_LOW_W),
        .B_LOW_W(0)
    ) u_rr (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_a      (s2_re_r),
        .i_b      (s2_taps_r[template_index].re),
        .o_product(p_rr[template_index])
    );

    al_rx_mul_split #(
        .A_W    (BANK_ACC_W),
        .B_W    (H_W),
        .A_LOW_W(SAMPLE_LOW_W),
        .B_LOW_W(0)
    ) u_ii (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_a      (s2_im_r),
        .i_b      (s2_taps_r[template_index].im),
        .o_product(p_ii[template_index])
    );

    al_rx_mul_split #(
        .A_W    (BANK_ACC_W),
        .B_W    (H_W),
        .A_LOW_W(SAMPLE_LOW_W),
        .B_LOW_W(0)
    ) u_ri (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_a      (s2_im_r),
        .i_b      (s2_taps_r[template_index].re),
        .o_product(p_ri[template_index])
    );

    al_rx_mul_split #(
        .A_W    (BANK_ACC_W),
        .B_W    (H_W),
        .A_LOW_W(SAMPLE_LOW_W),
        .B_LOW_W(0)
    ) u_ir (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_a      (s2_re_r),
        .i_b      (s2_taps_r[template_index].im),
        .o_product(p_ir[template_index])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s4_fresh_r  <= s3_fresh_r;
    s4_first_r  <= s3_first_r;
    s4_last_r   <= s3_last_r;
    s4_half_r   <= s3_half_r;
    s4_number_r <= s3_number_r;
  end

  // Stage 5: accumulate each product over the half's 32 taps, loading the first. Each sum adds
  // one product a cycle, so the products' sums are joined only at the output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) out_valid_r <= 1'b0;
    else out_valid_r <= s4_valid_r && s4_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      for (int template_index = 0; template_index < TEMPLATES; template_index++) begin
        acc_rr_r[template_index] <= (s4_first_r ? Y_W'(0) : acc_rr_r[template_index])
            + Y_W'(p_rr[template_index]);
        acc_ii_r[template_index] <= (s4_first_r ? Y_W'(0) : acc_ii_r[template_index])
            + Y_W'(p_ii[template_index]);
        acc_ri_r[template_index] <= (s4_first_r ? Y_W'(0) : acc_ri_r[template_index])
            + Y_W'(p_ri[template_index]);
        acc_ir_r[template_index] <= (s4_first_r ? Y_W'(0) : acc_ir_r[template_index])
            + Y_W'(p_ir[template_index]);
      end
      out_half_r   <= s4_half_r;
      out_fresh_r  <= s4_fresh_r;
      out_number_r <= s4_number_r;
    end
  end

  // Join the products' sums into each template's sums
  always_comb begin
    for (int template_index = 0; template_index < TEMPLATES; template_index++) begin
      sums[template_index].re = acc_rr_r[template_index] + acc_ii_r[template_index];
      sums[template_index].im = acc_ri_r[template_index] - acc_ir_r[template_index];
    end
  end

  assign o_valid = out_valid_r;
  assign o_half = out_half_r;
  assign o_number = out_number_r;
  assign o_sums = sums;
  assign o_fresh = out_fresh_r;
  assign o_unready = take && !o_cir_ready;

`ifndef SYNTHESIS
  // A half's taps arrive in order and end on the last tap
  logic [CIR_TAP_W:0] expect_tap_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) expect_tap_r <= '0;
    else if (take) expect_tap_r <= i_bank.last ? '0 : {1'b0, tap} + 1'b1;
  end

  a_tap_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   take |-> {1'b0, tap} == expect_tap_r && i_bank.tap < BANK_TAP_W'(RAKE_TAPS));
  a_last_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   take |-> i_bank.last == (tap == TAP_LAST));
  a_taps_in_a_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   take && !i_bank.last |=> take);
  a_cir_before_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> o_cir_ready);
  a_shift_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   take |-> read_shift_zero == (shift[read_set] == '0)
                   && read_shift_less == shift[read_set] - 1'b1);

  // The set in use changes only between symbols, and each tap of a set is loaded once
  a_swap_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   swap |-> !in_symbol_r && !take);
  a_tap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_cir_valid && !(&filled_r) |-> !filled_r[i_cir_tap]);
`endif

endmodule
