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

    // Sums of one half, in the cycle after its last tap
    output logic                           o_valid,
    output logic                           o_half,
    output logic       [BANK_SYMBOL_W-1:0] o_number,
    output rake_sums_t                     o_sums,
    output logic                           o_unready
);

  localparam int MAG_W = CIR_W;
  localparam int LEAD_W = $clog2(MAG_W);
  localparam logic signed [H_W-1:0] H_MAX = {1'b0, {(H_W - 1) {1'b1}}};
  localparam logic signed [H_W-1:0] H_MIN = -H_MAX;
  localparam logic [CIR_TAP_W-1:0] TAP_LAST = CIR_TAP_W'(RAKE_TAPS - 1);

  typedef logic signed [BANK_ACC_W-1:0] despread_t;
  localparam int SAMPLE_LOW_W = BANK_ACC_W / 2;
  localparam int PART_W = H_W + SAMPLE_LOW_W + 1;

  typedef logic signed [PART_W-1:0] part_t;

  // Products of a tap with the low and the high half of a sample
  typedef struct packed {
    part_t low;
    part_t high;
  } split_t;

  function automatic split_t split_product(logic signed [H_W-1:0] tap, despread_t sample);
    split_product.low  = tap * $signed({1'b0, sample[SAMPLE_LOW_W-1:0]});
    split_product.high = tap * $signed(sample[BANK_ACC_W-1:SAMPLE_LOW_W]);
  endfunction

  function automatic logic signed [Y_W-1:0] join_product(split_t parts);
    return (Y_W'(parts.high) <<< SAMPLE_LOW_W) + Y_W'(parts.low);
  endfunction
  typedef logic signed [CIR_W:0] wide_t;

  localparam wide_t WIDE_ONE = wide_t'(1);

  // Channel estimate and its scale
  cir_t cir_r[RAKE_TAPS];
  logic [RAKE_TAPS-1:0] loaded_r;
  logic [RAKE_TAPS-1:0] loaded_nxt;
  logic [MAG_W-1:0] peak_bits_r;
  logic [MAG_W-1:0] peak_bits_nxt;
  logic [CIR_SHIFT_W-1:0] shift;
  logic [CIR_SHIFT_W-1:0] shift_less_r;
  logic shift_zero_r;

  // Stage 1: despread tap and the raw template taps
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_last_r;
  logic s1_half_r;
  logic [BANK_SYMBOL_W-1:0] s1_number_r;
  despread_t s1_re_r;
  despread_t s1_im_r;
  cir_t s1_taps_r[TEMPLATES];

  // Stage 2: normalised template taps
  logic s2_valid_r;
  logic s2_first_r;
  logic s2_last_r;
  logic s2_half_r;
  logic [BANK_SYMBOL_W-1:0] s2_number_r;
  despread_t s2_re_r;
  despread_t s2_im_r;
  tap_t s2_taps_r[TEMPLATES];

  // Stage 3: products
  logic s3_valid_r;
  logic s3_first_r;
  logic s3_last_r;
  logic s3_half_r;
  logic [BANK_SYMBOL_W-1:0] s3_number_r;
  split_t s3_rr_r[TEMPLATES];
  split_t s3_ii_r[TEMPLATES];
  split_t s3_ri_r[TEMPLATES];
  split_t s3_ir_r[TEMPLATES];

  // Stage 4: terms
  logic s4_valid_r;
  logic s4_first_r;
  logic s4_last_r;
  logic s4_half_r;
  logic [BANK_SYMBOL_W-1:0] s4_number_r;
  rake_sums_t s4_terms_r;

  // Stage 5: sums
  rake_sums_t acc_r;
  logic out_valid_r;
  logic out_half_r;
  logic [BANK_SYMBOL_W-1:0] out_number_r;

  logic take;
  logic [CIR_TAP_W-1:0] tap;
  tap_t taps_norm[TEMPLATES];

  // Magnitude bits of a component
  function automatic logic [MAG_W-1:0] magnitude(logic signed [CIR_W-1:0] value);
    return value[CIR_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // Shift right by all but one of the amount, the first half of rounding half up
  function automatic logic signed [CIR_W-1:0] pre_shift(logic signed [CIR_W-1:0] value);
    return shift_zero_r ? value : value >>> shift_less_r;
  endfunction

  // Add the rounding bit and drop it, then saturate to H_W bits
  function automatic logic signed [H_W-1:0] normalise(logic signed [CIR_W-1:0] value);
    wide_t rounded;
    if (shift_zero_r) rounded = wide_t'(value);
    else rounded = (wide_t'(value) + WIDE_ONE) >>> 1;
    if (rounded > wide_t'(H_MAX)) return H_MAX;
    if (rounded < wide_t'(H_MIN)) return H_MIN;
    return H_W'(rounded);
  endfunction

  // Load the estimate, keeping the OR of every magnitude for its scale
  always_comb begin
    loaded_nxt = loaded_r;
    peak_bits_nxt = peak_bits_r;
    if (i_cir_valid) begin
      loaded_nxt[i_cir_tap] = 1'b1;
      peak_bits_nxt = peak_bits_r | magnitude(i_cir.re) | magnitude(i_cir.im);
    end
    if (i_abort) begin
      loaded_nxt = '0;
      peak_bits_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
      peak_bits_r <= '0;
    end else begin
      loaded_r <= loaded_nxt;
      peak_bits_r <= peak_bits_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cir_valid) cir_r[i_cir_tap] <= i_cir;
  end

  assign o_cir_ready = &loaded_r;

  // Find the shift that brings the largest component into [2^(H_W-2), 2^(H_W-1))
  always_comb begin
    logic [LEAD_W-1:0] lead;
    lead = '0;
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (peak_bits_r[bit_index]) lead = LEAD_W'(bit_index);
    end
    if (int'(lead) + 2 > H_W) shift = CIR_SHIFT_W'(int'(lead) + 2 - H_W);
    else shift = '0;
  end

  // Register the scale, steady from the last estimate tap on, long before the first burst tap
  always_ff @(posedge i_clk) begin
    shift_less_r <= shift - 1'b1;
    shift_zero_r <= shift == '0;
  end

  // Stage 1: take the burst taps, read the three template taps and shift them
  assign take = i_bank_valid && (i_bank.kind != BANK_PREAMBLE) && !i_abort;
  assign tap  = i_bank.tap[CIR_TAP_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= take;
  end

  always_ff @(posedge i_clk) begin
    s1_first_r <= (i_bank.tap == '0);
    s1_last_r <= i_bank.last;
    s1_half_r <= (i_bank.kind == BANK_HALF1);
    s1_number_r <= i_bank.symbol;
    s1_re_r <= i_bank.re;
    s1_im_r <= i_bank.im;
    s1_taps_r[T_ON].re <= pre_shift(cir_r[tap].re);
    s1_taps_r[T_ON].im <= pre_shift(cir_r[tap].im);
    s1_taps_r[T_EARLY].re <= (tap == TAP_LAST) ? '0 : pre_shift(cir_r[tap+1'b1].re);
    s1_taps_r[T_EARLY].im <= (tap == TAP_LAST) ? '0 : pre_shift(cir_r[tap+1'b1].im);
    s1_taps_r[T_LATE].re <= (tap == '0) ? '0 : pre_shift(cir_r[tap-1'b1].re);
    s1_taps_r[T_LATE].im <= (tap == '0) ? '0 : pre_shift(cir_r[tap-1'b1].im);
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
    s2_first_r <= s1_first_r;
    s2_last_r <= s1_last_r;
    s2_half_r <= s1_half_r;
    s2_number_r <= s1_number_r;
    s2_re_r <= s1_re_r;
    s2_im_r <= s1_im_r;
    s2_taps_r <= taps_norm;
  end

  // Stage 3: multiply conj(h) d for every template, by the sample's low and high halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_first_r  <= s2_first_r;
    s3_last_r   <= s2_last_r;
    s3_half_r   <= s2_half_r;
    s3_number_r <= s2_number_r;
    for (int template_index = 0; template_index < TEMPLATES; template_index++) begin
      s3_rr_r[template_index] <= split_product(s2_taps_r[template_index].re, s2_re_r);
      s3_ii_r[template_index] <= split_product(s2_taps_r[template_index].im, s2_im_r);
      s3_ri_r[template_index] <= split_product(s2_taps_r[template_index].re, s2_im_r);
      s3_ir_r[template_index] <= split_product(s2_taps_r[template_index].im, s2_re_r);
    end
  end

  // Stage 4: one term of each sum, from the halves' products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s4_first_r  <= s3_first_r;
    s4_last_r   <= s3_last_r;
    s4_half_r   <= s3_half_r;
    s4_number_r <= s3_number_r;
    for (int template_index = 0; template_index < TEMPLATES; template_index++) begin
      s4_terms_r[template_index].re <= join_product(s3_rr_r[template_index])
          + join_product(s3_ii_r[template_index]);
      s4_terms_r[template_index].im <= join_product(s3_ri_r[template_index])
          - join_product(s3_ir_r[template_index]);
    end
  end

  // Stage 5: accumulate over the half's 32 taps, loading the first term
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) out_valid_r <= 1'b0;
    else out_valid_r <= s4_valid_r && s4_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      for (int template_index = 0; template_index < TEMPLATES; template_index++) begin
        if (s4_first_r) begin
          acc_r[template_index] <= s4_terms_r[template_index];
        end else begin
          acc_r[template_index].re <= acc_r[template_index].re + s4_terms_r[template_index].re;
          acc_r[template_index].im <= acc_r[template_index].im + s4_terms_r[template_index].im;
        end
      end
      out_half_r   <= s4_half_r;
      out_number_r <= s4_number_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_half = out_half_r;
  assign o_number = out_number_r;
  assign o_sums = acc_r;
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
                   take |-> shift_zero_r == (shift == '0) && shift_less_r == shift - 1'b1);
  a_cir_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_cir_ready |-> !i_cir_valid);
`endif

endmodule
