// Demodulator types and constants

package al_rx_demod_pkg;

  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;

  // Channel estimate as given, and the rake's normalised copy
  localparam int CIR_W = 16;
  localparam int CIR_TAP_W = $clog2(RAKE_TAPS);
  localparam int CIR_SHIFT_W = $clog2(CIR_W);
  localparam int H_W = 8;

  // Rake templates: one sample early, on time, one sample late
  localparam int TEMPLATES = 3;
  localparam int T_EARLY = 0;
  localparam int T_ON = 1;
  localparam int T_LATE = 2;
  localparam int PROD_W = BANK_ACC_W + H_W;
  localparam int Y_W = PROD_W + 1 + CIR_TAP_W;

  // Derotation and the post-processing multiplier
  localparam int TRIG_W = 10;
  localparam int TRIG_FRAC = TRIG_W - 1;
  localparam int TRIG_INDEX_W = 8;
  localparam int WEIGHT_FRAC = 10;
  localparam int MUL_A_W = Y_W + 4;
  localparam int MUL_B_W = WEIGHT_FRAC + 3;
  localparam int MUL_W = MUL_A_W + MUL_B_W;
  localparam int MAC_ACC_W = MUL_W + 2;
  localparam int NORM_W = MUL_W;
  localparam int AMP_W = Y_W + 1;
  localparam int AMP_EXP_W = $clog2(AMP_W);

  // Normalised values, 1.0 at NORM_ONE, and soft values at SOFT_ONE per unit amplitude
  localparam int RECIP_W = 8;
  localparam int RECIP_INDEX_W = 5;
  localparam int NORM_FRAC = RECIP_W;
  localparam int NORM_ONE = 1 << NORM_FRAC;
  localparam int SOFT_ONE = 4;
  localparam int SOFT_SHIFT = NORM_FRAC - $clog2(SOFT_ONE);

  // Carrier phase in turns and frequency in turns per sample, both at 2^-32
  localparam int TURN_W = 32;
  localparam int PHASE_IN_W = 16;
  localparam int FREQ_W = 32;

  // Carrier loop gains as shifts of the normalised phase error (2^-5 and 2^-9 turn per radian)
  localparam int KP_SHIFT = TURN_W - NORM_FRAC - 5;
  localparam int KI_SHIFT_LONG = TURN_W - NORM_FRAC - 9 - 10;
  localparam int KI_SHIFT_SHORT = TURN_W - NORM_FRAC - 9 - 8;
  localparam int AMP_SHIFT = 3;

  // Timing offset in samples at 2^-24, drift per 256 samples, loop gains 2^-3 and 2^-9 sample per unit
  localparam int TAU_FRAC = 24;
  localparam int TAU_W = TAU_FRAC + 4;
  localparam int LOG_DRIFT_SAMPLES = 8;
  localparam int TAU_KP_SHIFT = TAU_FRAC - NORM_FRAC - 3;
  localparam int TAU_KI_SHIFT_SHORT = TAU_FRAC - NORM_FRAC - 9;
  localparam int TAU_KI_SHIFT_LONG = TAU_KI_SHIFT_SHORT - 2;
  localparam int SLIP_MARGIN_SHIFT = 4;

  // Drift limit 2^-6 sample per 256 samples (61 ppm)
  localparam int DRIFT_LIMIT_SHIFT = TAU_FRAC - 6;
  localparam int DRIFT_IN_W = 24;
  localparam int DRIFT_IN_FRAC = 20;

  // Timing offset handed over at the SFD, in samples at 2^-12, limited to one sample
  localparam int TIMING_IN_W = 16;
  localparam int TIMING_IN_FRAC = 12;
  localparam logic signed [TIMING_IN_W-1:0] TIMING_IN_ONE = TIMING_IN_W'(1) <<< TIMING_IN_FRAC;

  // Frame layout
  localparam int PHR_DATA_SYMBOLS = PHR_CODED_BITS;
  localparam int LONG_SYMBOL_SAMPLES = 1024;
  localparam int SHORT_SYMBOL_SAMPLES = 256;
  localparam int PULSE_PEAK_SAMPLES = PULSE_PEAK_UNITS / RX_SAMPLE_UNITS;

  // Outstanding descriptors
  localparam int INFO_DEPTH = 4;

  // Complex CIR tap as given
  typedef struct packed {
    logic signed [CIR_W-1:0] re;
    logic signed [CIR_W-1:0] im;
  } cir_t;

  // Normalised CIR tap
  typedef struct packed {
    logic signed [H_W-1:0] re;
    logic signed [H_W-1:0] im;
  } tap_t;

  // Rake sum
  typedef struct packed {
    logic signed [Y_W-1:0] re;
    logic signed [Y_W-1:0] im;
  } rake_sum_t;

  typedef rake_sum_t [TEMPLATES-1:0] rake_sums_t;

  // Symbol slip against the previous one
  typedef enum logic [1:0] {
    SLIP_NONE  = 2'd0,
    SLIP_LATE  = 2'd1,
    SLIP_EARLY = 2'd3
  } slip_e;

  // Descriptor waiting for its results
  typedef struct packed {
    logic [BANK_SYMBOL_W-1:0] number;
    logic                     candidate;
    logic                     long_symbol;
    logic                     hop;
    slip_e                    slip;
  } sym_info_t;

  // Destination of a product in the shared multiplier
  typedef enum logic [4:0] {
    MAC_NONE,
    MAC_TAU2,
    MAC_Y0R,
    MAC_Y0I,
    MAC_Y1R,
    MAC_Y1I,
    MAC_A0,
    MAC_Q0,
    MAC_A1,
    MAC_Q1,
    MAC_GR,
    MAC_GI,
    MAC_DT,
    MAC_G0N,
    MAC_G1N,
    MAC_ERRN,
    MAC_DTN
  } mac_dest_e;

  // Load, add or subtract the product, or scale it by the amplitude's exponent
  typedef enum logic [1:0] {
    MAC_LOAD,
    MAC_ADD,
    MAC_SUB,
    MAC_NORM
  } mac_mode_e;

  // Landed products: sums at their full width, normalised values after the exponent's shift
  typedef struct packed {
    logic signed [MAC_ACC_W-1:0] tau2;
    logic signed [MAC_ACC_W-1:0] y0r;
    logic signed [MAC_ACC_W-1:0] y0i;
    logic signed [MAC_ACC_W-1:0] y1r;
    logic signed [MAC_ACC_W-1:0] y1i;
    logic signed [MAC_ACC_W-1:0] a0;
    logic signed [MAC_ACC_W-1:0] q0;
    logic signed [MAC_ACC_W-1:0] a1;
    logic signed [MAC_ACC_W-1:0] q1;
    logic signed [MAC_ACC_W-1:0] gr;
    logic signed [MAC_ACC_W-1:0] gi;
    logic signed [MAC_ACC_W-1:0] dt;
    logic signed [NORM_W-1:0]    g0n;
    logic signed [NORM_W-1:0]    g1n;
    logic signed [NORM_W-1:0]    errn;
    logic signed [NORM_W-1:0]    dtn;
  } mac_results_t;

  // Quarter wave of 511 sin(2 pi i / 256)
  localparam logic [TRIG_W-2:0] QUARTER_SINE[65] = '{
      9'd0,
      9'd13,
      9'd25,
      9'd38,
      9'd50,
      9'd63,
      9'd75,
      9'd87,
      9'd100,
      9'd112,
      9'd124,
      9'd136,
      9'd148,
      9'd160,
      9'd172,
      9'd184,
      9'd196,
      9'd207,
      9'd218,
      9'd230,
      9'd241,
      9'd252,
      9'd263,
      9'd273,
      9'd284,
      9'd294,
      9'd304,
      9'd314,
      9'd324,
      9'd334,
      9'd343,
      9'd352,
      9'd361,
      9'd370,
      9'd379,
      9'd387,
      9'd395,
      9'd403,
      9'd410,
      9'd418,
      9'd425,
      9'd432,
      9'd438,
      9'd445,
      9'd451,
      9'd456,
      9'd462,
      9'd467,
      9'd472,
      9'd477,
      9'd481,
      9'd485,
      9'd489,
      9'd492,
      9'd496,
      9'd499,
      9'd501,
      9'd503,
      9'd505,
      9'd507,
      9'd509,
      9'd510,
      9'd510,
      9'd511,
      9'd511
  };

  // 256 / (1 + (m + 0.5) / 32), the reciprocal of a mantissa interval's midpoint
  localparam logic [RECIP_W-1:0] RECIPROCAL[32] = '{
      8'd252,
      8'd245,
      8'd237,
      8'd231,
      8'd224,
      8'd218,
      8'd213,
      8'd207,
      8'd202,
      8'd197,
      8'd193,
      8'd188,
      8'd184,
      8'd180,
      8'd176,
      8'd172,
      8'd169,
      8'd165,
      8'd162,
      8'd159,
      8'd156,
      8'd153,
      8'd150,
      8'd148,
      8'd145,
      8'd142,
      8'd140,
      8'd138,
      8'd135,
      8'd133,
      8'd131,
      8'd129
  };

  // Sine of a phase index, 256 per turn
  function automatic logic signed [TRIG_W-1:0] sine(logic [TRIG_INDEX_W-1:0] index);
    logic [5:0] offset;
    logic [TRIG_W-2:0] magnitude;
    offset = index[5:0];
    if (index[6]) magnitude = QUARTER_SINE[7'd64-{1'b0, offset}];
    else magnitude = QUARTER_SINE[{1'b0, offset}];
    if (index[7]) return -$signed({1'b0, magnitude});
    return $signed({1'b0, magnitude});
  endfunction

  // Scrambler 1+x^14+x^15, output from state bits 14 and 13, and next state
  function automatic logic scrambler_out(logic [1:0] taps);
    return taps[1] ^ taps[0];
  endfunction

  function automatic logic [SCR_W-1:0] scrambler_step(logic [SCR_W-1:0] state);
    return {state[SCR_W-2:0], state[13] ^ state[14]};
  endfunction

endpackage
