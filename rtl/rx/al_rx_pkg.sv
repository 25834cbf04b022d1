// Beacon receiver types and constants

package al_rx_pkg;

  import al_pkg::*;

  // ADC bus and sample grid
  localparam int ADC_W = 6;
  localparam int ADC_LANES = 5;
  localparam int ADC_WORD_CYCLES = 2;
  localparam int RX_SAMPLE_UNITS = 32;
  localparam int RX_SAMPLES_PER_CHIP = 2;
  localparam int RX_TIME_OFFSET_UNITS = 80;
  localparam int SAMPLE_INDEX_W = 32;

  // Preamble in samples and chips
  localparam int SYMBOL_CHIPS = 508;
  localparam int SYMBOL_SAMPLES = 1016;
  localparam int PULSE_CHIPS = 4;
  localparam int PULSE_SAMPLES = 8;
  localparam int CODE_LEN = MSEQ_LEN;

  // Acquisition
  localparam int CHIPSUM_W = ADC_W + 1;
  localparam int WHT_POINTS = 128;
  localparam int CORR_W = CHIPSUM_W + 7;
  localparam int HYP_COUNT = SYMBOL_CHIPS;
  localparam int HYP_W = 9;
  localparam int ENERGY_W = 24;
  localparam int ACQ_SYMBOLS_RESET = 24;
  localparam int VERIFY_SYMBOLS_RESET = 8;
  localparam int ACQ_SYMBOLS_W = 6;
  localparam int THRESHOLD_W = 8;
  localparam int THRESHOLD_FRAC = 4;

  // Correlator bank, channel estimate and rake
  localparam int BANK_TAPS = 128;
  localparam int BANK_TAP_W = 7;
  localparam int BANK_ACC_W = ADC_W + 8;
  localparam int RAKE_TAPS = 32;
  localparam int CIR_SYMBOLS_RESET = 16;
  localparam int NOISE_W = 8;
  localparam int NOISE_FRAC = 4;
  localparam int CARRIER_PHASE_W = 12;
  localparam int PULSE_PEAK_UNITS = 240;
  localparam int SFD_LIMIT_SYMBOLS = 1040;
  localparam int ACQ_LIMIT_SYMBOLS = 64;

  // Soft decisions, positive means bit 1, zero is an erasure
  localparam int SOFT_W = 4;
  localparam int SOFT_MAX = (1 << (SOFT_W - 1)) - 1;
  localparam int PHR_CODED_BITS = 78;
  localparam int RX_SECTION_BITS_W = 14;

  // Host side
  localparam int RX_RECORD_DEPTH = 4;
  localparam int RXBUF_WORDS = 256;
  localparam int RXBUF_AW = 8;
  localparam int RX_BUFFERS = 2;
  localparam int RX_LEAD_W = 12;
  localparam int RX_TIMEOUT_W = 32;
  localparam int RX_RECORD_LATENCY_MAX = 2000;

  // Poll filter and event port
  localparam int POLL_BYTES = 4;
  localparam int POLL_W = 8 * POLL_BYTES;

  // Complex sample of the ADC bus
  typedef struct packed {
    logic signed [ADC_W-1:0] re;
    logic signed [ADC_W-1:0] im;
  } adc_sample_t;

  // ADC word with the window index of its lane 0 sample
  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0]         index;
    adc_sample_t [ADC_LANES-1:0]       samples;
  } adc_word_t;

  // Chip sum, the two samples of one chip added
  typedef struct packed {
    logic signed [CHIPSUM_W-1:0] re;
    logic signed [CHIPSUM_W-1:0] im;
  } chipsum_t;

  // One hypothesis of the search, chip position in the receiver's symbol grid
  typedef struct packed {
    logic                     last;
    logic [HYP_W-1:0]         hyp;
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } search_beat_t;

  // Soft pair of one encoder input bit
  typedef struct packed {
    logic                     last;
    logic signed [SOFT_W-1:0] g1;
    logic signed [SOFT_W-1:0] g0;
  } soft_pair_t;

  // Decoded 6-bit symbol
  typedef struct packed {
    logic                last;
    logic [RS_SYM_W-1:0] data;
  } rx_sym_t;

  // Outcome of one RS block
  typedef struct packed {
    logic       fail;
    logic [2:0] corrections;
  } rs_status_t;

  // Record status
  typedef enum logic [2:0] {
    RX_OK          = 3'd0,
    RX_TIMEOUT     = 3'd1,
    RX_SFD_TIMEOUT = 3'd2,
    RX_PHR_ERROR   = 3'd3,
    RX_CRC_ERROR   = 3'd4,
    RX_BLOCKED     = 3'd5,
    RX_ABORTED     = 3'd6
  } rx_status_e;

  // Receive configuration, latched at RX_START
  typedef struct packed {
    logic [CODE_INDEX_W-1:0] code_index;
    logic [SFD_SYMBOLS-1:0]  sfd_pol;
    logic [SCR_W-1:0]        scr_seed;
    sym_len_e                sym_len;
    burst_mode_e             burst_mode;
    logic [ANTD_W-1:0]       antd;
    logic [THRESHOLD_W-1:0]  acq_threshold;
    logic [ACQ_SYMBOLS_W-1:0] acq_symbols;
    logic [ACQ_SYMBOLS_W-1:0] verify_symbols;
    logic [ACQ_SYMBOLS_W-1:0] cir_symbols;
    logic [THRESHOLD_W-1:0]  fp_threshold;
    logic [NOISE_W-1:0]      noise_multiple;
    logic [RX_LEAD_W-1:0]    rx_lead;
    logic                    poll_enable;
    logic [PSDU_LEN_W-1:0]   poll_offset;
    logic [POLL_W-1:0]       poll_value;
    logic [POLL_W-1:0]       poll_mask;
  } rx_cfg_t;

  // Window outcome on the event port, match being the record's POLL bit
  typedef struct packed {
    logic                              valid;
    logic                              match;
    logic [TIME_W-1:0]                 timestamp;
    logic signed [CARRIER_PHASE_W-1:0] cfo;
  } poll_event_t;

  // Code polynomial of a code index, bit i the coefficient of x^i
  function automatic logic [7:0] code_poly(logic [CODE_INDEX_W-1:0] code);
    case (code)
      5'd0:    code_poly = 8'h83;
      5'd1:    code_poly = 8'h89;
      5'd2:    code_poly = 8'h8F;
      5'd3:    code_poly = 8'h91;
      5'd4:    code_poly = 8'h9D;
      5'd5:    code_poly = 8'hA7;
      5'd6:    code_poly = 8'hAB;
      5'd7:    code_poly = 8'hB9;
      5'd8:    code_poly = 8'hBF;
      5'd9:    code_poly = 8'hC1;
      5'd10:   code_poly = 8'hCB;
      5'd11:   code_poly = 8'hD3;
      5'd12:   code_poly = 8'hD5;
      5'd13:   code_poly = 8'hE5;
      5'd14:   code_poly = 8'hEF;
      5'd15:   code_poly = 8'hF1;
      5'd16:   code_poly = 8'hF7;
      default: code_poly = 8'hFD;
    endcase
  endfunction

endpackage
