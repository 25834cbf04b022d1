// Correlator bank accumulators and holding registers

module al_rx_corr_bank_taps
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter bit EDGE_TAPS = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  pre_beat_t                    i_pre,
    input  burst_beat_t                  i_half0,
    input  burst_beat_t                  i_half1,
    input  logic        [BANK_TAP_W-1:0] i_read_tap,
    output logic signed [BANK_ACC_W-1:0] o_read_re,
    output logic signed [BANK_ACC_W-1:0] o_read_im
);

  typedef logic signed [BANK_ACC_W-1:0] acc_t;
  typedef logic signed [TERM_W-1:0] term_t;

  acc_t hold_re[BANK_TAPS];
  acc_t hold_im[BANK_TAPS];
  logic [BANK_TAPS-1:0] shared_clash;

  for (genvar a = 0; a < BANK_TAPS; a++) begin : g_tap
    localparam int SLOT = a % BEAT_SAMPLES;
    localparam logic PHASE_HALF = 1'((a / BEAT_SAMPLES) % 2);
    localparam int CODE_ELEMENT = a / PRE_PHASES;
    localparam bit RAKE = a < RAKE_TAPS + (EDGE_TAPS ? 2 : 0);
    localparam bit SHARED = a >= HALF0_BLOCK * BLOCK_TAPS;
    localparam bit SECOND = a >= HALF1_BLOCK * BLOCK_TAPS;
    localparam int PAIR = (a % BLOCK_TAPS) / 2;
    localparam int PARITY = a % 2;

    logic  in_symbol;
    logic  pre_add;
    logic  burst_add;
    logic  burst_clear;
    logic  burst_capture;
    logic  burst_negate;
    term_t burst_re;
    term_t burst_im;
    logic  add;
    logic  negate;
    logic  clear;
    logic  capture;
    term_t term_re;
    term_t term_im;
    acc_t  operand_re;
    acc_t  operand_im;
    acc_t  base_re;
    acc_t  base_im;
    acc_t  sum_re;
    acc_t  sum_im;
    acc_t  acc_re_r;
    acc_t  acc_im_r;
    acc_t  hold_re_r;
    acc_t  hold_im_r;

    // Preamble term, one sample of the beat by phase
    always_comb begin
      in_symbol = i_pre.valid && (RAKE || i_pre.wide);
      pre_add   = in_symbol && (i_pre.half == PHASE_HALF);
    end

    // Burst term, a pair of samples two apart with their two chips
    if (SHARED) begin : g_burst
      burst_beat_t burst;
      logic        first_live;
      logic        second_live;
      logic        first_negative;
      logic        second_negative;

      assign burst = SECOND ? i_half1 : i_half0;

      always_comb begin
        first_live      = burst.nonzero[PAIR+1];
        second_live     = burst.nonzero[PAIR];
        first_negative  = burst.negative[PAIR+1];
        second_negative = burst.negative[PAIR];
        burst_add       = burst.valid && (first_live || second_live);
        burst_clear     = burst.valid && burst.first;
        burst_capture   = burst.valid && burst.last;

        case ({
          first_live, second_live
        })
          2'b11: begin
            if (first_negative == second_negative) begin
              burst_re = burst.plus[PARITY].re;
              burst_im = burst.plus[PARITY].im;
            end else begin
              burst_re = burst.minus[PARITY].re;
              burst_im = burst.minus[PARITY].im;
            end
            burst_negate = first_negative;
          end
          2'b10: begin
            burst_re     = term_t'(burst.samples[PARITY].re);
            burst_im     = term_t'(burst.samples[PARITY].im);
            burst_negate = first_negative;
          end
          default: begin
            burst_re     = term_t'(burst.samples[PARITY+2].re);
            burst_im     = term_t'(burst.samples[PARITY+2].im);
            burst_negate = second_negative;
          end
        endcase
      end
    end else begin : g_no_burst
      always_comb begin
        burst_add     = 1'b0;
        burst_clear   = 1'b0;
        burst_capture = 1'b0;
        burst_negate  = 1'b0;
        burst_re      = '0;
        burst_im      = '0;
      end
    end

    // Pick the term and its sign
    always_comb begin
      if (in_symbol) begin
        term_re = term_t'(i_pre.samples[SLOT].re);
        term_im = term_t'(i_pre.samples[SLOT].im);
        negate  = !i_pre.code[CODE_ELEMENT];
      end else begin
        term_re = burst_re;
        term_im = burst_im;
        negate  = burst_negate;
      end
    end

    // Accumulate with the sign folded into the carry, restarting on a first beat
    always_comb begin
      add        = pre_add || burst_add;
      clear      = (in_symbol && i_pre.first) || burst_clear;
      capture    = (in_symbol && i_pre.last) || burst_capture;
      operand_re = add ? (acc_t'(term_re) ^ {BANK_ACC_W{negate}}) : '0;
      operand_im = add ? (acc_t'(term_im) ^ {BANK_ACC_W{negate}}) : '0;
      base_re    = clear ? '0 : acc_re_r;
      base_im    = clear ? '0 : acc_im_r;
      sum_re     = base_re + operand_re + acc_t'({1'b0, add && negate});
      sum_im     = base_im + operand_im + acc_t'({1'b0, add && negate});
    end

    always_ff @(posedge i_clk) begin
      if (add || clear) begin
        acc_re_r <= sum_re;
        acc_im_r <= sum_im;
      end
      if (capture) begin
        hold_re_r <= sum_re;
        hold_im_r <= sum_im;
      end
    end

    assign hold_re[a]      = hold_re_r;
    assign hold_im[a]      = hold_im_r;
    assign shared_clash[a] = in_symbol && (burst_add || burst_clear);
  end

  // Read one holding register
  always_comb begin
    o_read_re = hold_re[i_read_tap];
    o_read_im = hold_im[i_read_tap];
  end

`ifndef SYNTHESIS
  // A preamble symbol and a burst never use one accumulator together
  a_shared_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_clash == '0);

  // Preamble beats alternate between the two halves of the phases
  a_half_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pre.valid && i_pre.first |-> !i_pre.half);
`endif

endmodule
