// Correlator bank types and constants

package al_rx_corr_bank_pkg;

  import al_pkg::*;
  import al_rx_pkg::*;

  // Result stream
  localparam int BANK_SYMBOL_W = 16;

  // Burst descriptors
  localparam int BURST_BEAT_CHIPS = 8;
  localparam int BURST_CHIPS_MAX = 128;
  localparam int BURST_PAIRS_MAX = BURST_CHIPS_MAX / 2;
  localparam int BURST_PAIR_W = $clog2(BURST_PAIRS_MAX + 1);
  localparam int BURST_BEATS_W = $clog2(BURST_CHIPS_MAX / BURST_BEAT_CHIPS);
  localparam int HOP_SLOTS = 4;
  localparam int HOP_SLOT_W = $clog2(HOP_SLOTS);
  localparam int HALF_LEN_W = 10;

  // Beats of four samples, and the weights one beat needs
  localparam int BEAT_SAMPLES = 4;
  localparam int PRE_PHASES = PULSE_SAMPLES;
  localparam int PRE_WINDOW = BANK_TAPS / PRE_PHASES;
  localparam int PRE_BEATS = SYMBOL_SAMPLES / BEAT_SAMPLES;
  localparam int PRE_BEAT_W = $clog2(PRE_BEATS);
  localparam int BURST_WINDOW = RAKE_TAPS / 2 + 1;
  localparam int BURST_BEAT_W = $clog2(BURST_PAIRS_MAX + RAKE_TAPS / BEAT_SAMPLES);

  // Accumulators and holding blocks
  localparam int BLOCK_TAPS = RAKE_TAPS;
  localparam int BLOCKS = BANK_TAPS / BLOCK_TAPS;
  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int HALF0_BLOCK = 2;
  localparam int HALF1_BLOCK = 3;
  localparam int TERM_W = ADC_W + 1;

  // Group of results
  typedef enum logic [1:0] {
    BANK_PREAMBLE = 2'd0,
    BANK_HALF0    = 2'd1,
    BANK_HALF1    = 2'd2
  } bank_kind_e;

  // One result beat
  typedef struct packed {
    bank_kind_e                   kind;
    logic                         last;
    logic [BANK_TAP_W-1:0]        tap;
    logic [BANK_SYMBOL_W-1:0]     symbol;
    logic [SAMPLE_INDEX_W-1:0]    start;
    logic signed [BANK_ACC_W-1:0] re;
    logic signed [BANK_ACC_W-1:0] im;
  } bank_result_t;

  // One beat of a burst descriptor
  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0]   start;
    sym_len_e                    len;
    burst_mode_e                 mode;
    logic [HOP_SLOT_W-1:0]       slot;
    logic [BURST_BEAT_CHIPS-1:0] chips;
    logic                        last;
  } bank_burst_t;

  // Pre-added pair of samples two apart
  typedef struct packed {
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
  } pair_t;

  // Preamble beat, code element q - j in bit j, 1 for +1
  typedef struct packed {
    logic                           valid;
    logic                           first;
    logic                           last;
    logic                           half;
    logic                           wide;
    logic [PRE_WINDOW-1:0]          code;
    adc_sample_t [BEAT_SAMPLES-1:0] samples;
    logic [BANK_SYMBOL_W-1:0]       symbol;
    logic [SAMPLE_INDEX_W-1:0]      start;
  } pre_beat_t;

  // Burst beat, chip 2k - j + 1 of the burst in window element j
  typedef struct packed {
    logic                           valid;
    logic                           first;
    logic                           last;
    logic [BURST_WINDOW-1:0]        nonzero;
    logic [BURST_WINDOW-1:0]        negative;
    adc_sample_t [BEAT_SAMPLES-1:0] samples;
    pair_t [1:0]                    plus;
    pair_t [1:0]                    minus;
    logic [BANK_SYMBOL_W-1:0]       symbol;
    logic [SAMPLE_INDEX_W-1:0]      start;
  } burst_beat_t;

endpackage
