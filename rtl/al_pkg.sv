// Alloa-UWB shared definitions

package al_pkg;

  // Time and lanes
  localparam int TIME_W = 40;
  localparam int LANES = 5;
  localparam int SAMPLE_W = 8;
  localparam int UNITS_PER_SAMPLE = 16;
  localparam int UNITS_PER_CYCLE = 80;
  localparam int UNITS_PER_CHIP = 64;
  localparam int SAMPLES_PER_CHIP = 4;
  localparam int LANE_W = 3;
  localparam int PHASE_W = 4;

  // Scheduling
  localparam int LEAD_FIXED = 128;
  localparam int ARM_LATENCY = 1;
  localparam int DECIDE_LATENCY = 4;
  localparam int POLL_ARM_LATENCY = 1;
  localparam int RECORD_LATENCY = 4;
  localparam int GEARBOX_LATENCY = 1;
  localparam int SHAPER_LATENCY = 5;
  localparam int PIPE = GEARBOX_LATENCY + SHAPER_LATENCY;
  localparam int ABORT_TAIL = PIPE + 6;
  localparam int ABORT_HOLD = 16;
  localparam int PREAMBLE_SYMBOL_UNITS = 32512;

  // Pulse shaper
  localparam int TAPS = 32;
  localparam int PHASES = 16;
  localparam int SHAPES = 2;
  localparam int COEF_W = 10;
  localparam int GAIN_W = 6;
  localparam int SHAPER_SHIFT = 8;
  localparam int WINDOW_SLOTS = TAPS + LANES - 1;

  // AFE enables
  localparam int AFE_N = 3;
  localparam int AFE_TX = 0;
  localparam int AFE_PA = 1;
  localparam int AFE_LO = 2;
  localparam int AFE_CNT_W = 12;

  // Frame limits
  localparam int PSDU_LEN_W = 10;
  localparam int PSDU_MAX = 1023;
  localparam int PREAMBLE_W = 11;
  localparam int PREAMBLE_MIN = 16;
  localparam int PREAMBLE_MAX = 1024;
  localparam int CODE_INDEX_W = 5;
  localparam int CODE_COUNT = 18;
  localparam int SFD_SYMBOLS = 8;
  localparam int MSEQ_LEN = 127;
  localparam int AUTO_HDR_BYTES = 3;
  localparam int FCS_BYTES = 2;
  localparam int SEQ_W = 8;
  localparam int TAG_ID_W = 16;
  localparam int ANTD_W = 16;
  localparam int SCR_W = 15;
  localparam int PHR_BITS = 24;
  localparam int PHR_SYMBOLS = 4;

  // Reed-Solomon and convolutional code
  localparam int RS_SYM_W = 6;
  localparam int RS_K = 55;
  localparam int RS_PARITY = 8;
  localparam int CONV_TAIL = 6;
  localparam logic [6:0] CONV_G0 = 7'o133;
  localparam logic [6:0] CONV_G1 = 7'o171;

  // Queues and buffers
  localparam int DESC_DEPTH = 4;
  localparam int TAG_DEPTH = 8;
  localparam int RECORD_DEPTH = 8;
  localparam int CHIP_FIFO_DEPTH = 8;
  localparam int TXBUF_WORDS = 256;
  localparam int TXBUF_AW = 8;
  localparam int REF_W = 4;

  // STS, in chips and bits
  localparam int STS_KEY_W = 128;
  localparam int STS_IV_W = 96;
  localparam int AES_BLOCK_W = 128;
  localparam int STS_CTR_W = 32;
  localparam int STS_GAP_CHIPS = 512;
  localparam int STS_POSITIONS = 4096;
  localparam int STS_PULSE_SPACING = 8;
  localparam int STS_SEG_CODE_W = 2;

  // TDMA slot timer
  localparam int SLOT_PERIOD_W = 32;
  localparam int SLOT_CORR_W = 32;
  localparam int SLOT_FRAC_W = 32;
  localparam int SLOT_OFFSET_W = 32;
  localparam int JITTER_W = 16;
  localparam int JITTER_WIDTH_W = 5;
  localparam int JITTER_WIDTH_MAX = 16;
  localparam int SLOT_COUNT_W = 24;
  localparam int SLOT_PERIOD_MIN = 65536;
  localparam int SLOT_ENABLE_LEAD = 64;
  localparam int SLOT_READY_LATENCY = 40;
  localparam int SLOT_STEP_LATENCY = 2;
  localparam logic [JITTER_W-1:0] JITTER_TAPS = 16'hB400;

  // Test modes
  localparam int CW_LATENCY = 2;
  localparam int PN_START_DELAY = 32;
  localparam int PN_STOP_BOUND = 24;
  localparam int REPEAT_PUSH_WAIT = 4;
  localparam int REPEAT_INTERVAL_W = 32;

  // Poll response
  localparam int POLL_CFO_W = 12;
  localparam int RESPONSE_CFO_W = 16;
  localparam int RESPONSE_TIME_BYTES = 5;
  localparam int RESPONSE_BLOCK_BYTES = 2 * RESPONSE_TIME_BYTES + RESPONSE_CFO_W / 8;

  // ERROR and STATUS bits of the poll response
  localparam int ERROR_RESPONSE_BUSY = 9;
  localparam int STATUS_RESPONSE = 15;

  // Ternary chip, two's complement of -1, 0 and +1
  typedef logic [1:0] chip_t;
  localparam chip_t CHIP_ZERO = 2'b00;
  localparam chip_t CHIP_POS = 2'b01;
  localparam chip_t CHIP_NEG = 2'b11;

  // Chip word, chips[0] earliest
  typedef struct packed {
    logic        parity;
    logic        last;
    logic        rmarker;
    logic        first;
    chip_t [3:0] chips;
  } chip_word_t;

  // Descriptor fields
  typedef enum logic [1:0] {
    TIMING_IMMEDIATE = 2'd0,
    TIMING_AT_TIME   = 2'd1,
    TIMING_AT_SLOT   = 2'd2,
    TIMING_RESPONSE  = 2'd3
  } timing_mode_e;

  typedef enum logic [1:0] {
    SYM_512 = 2'd0,
    SYM_128 = 2'd1,
    SYM_32  = 2'd2
  } sym_len_e;

  typedef enum logic {
    BURST_PRF62 = 1'b0,
    BURST_PRF124 = 1'b1
  } burst_mode_e;

  typedef enum logic [1:0] {
    STS_OFF        = 2'd0,
    STS_BEFORE_PHR = 2'd1,
    STS_AFTER_PSDU = 2'd2
  } sts_mode_e;

  typedef enum logic [1:0] {
    TEST_OFF    = 2'd0,
    TEST_CW     = 2'd1,
    TEST_PN     = 2'd2,
    TEST_REPEAT = 2'd3
  } test_mode_e;

  typedef struct packed {
    logic [AFE_CNT_W-1:0] lead;
    logic [AFE_CNT_W-1:0] lag;
  } afe_timing_t;

  // Slot timer configuration, taken at enable
  typedef struct packed {
    logic [TIME_W-1:0]         start;
    logic [SLOT_PERIOD_W-1:0]  period;
    logic [SLOT_CORR_W-1:0]    corr;
    logic                      jitter_en;
    logic [JITTER_WIDTH_W-1:0] jitter_width;
    logic [JITTER_W-1:0]       jitter_seed;
  } slot_cfg_t;

  // Offered slot start with its jitter
  typedef struct packed {
    logic [TIME_W-1:0]   start;
    logic [JITTER_W-1:0] jitter;
  } slot_cand_t;

  typedef struct packed {
    timing_mode_e               timing;
    logic [TIME_W-1:0]          sched_time;
    logic [31:0]                slot_offset;
    logic                       buffer;
    logic [PSDU_LEN_W-1:0]      psdu_len;
    logic                       auto_hdr;
    logic [TAG_ID_W-1:0]        tag_id;
    sym_len_e                   sym_len;
    burst_mode_e                burst_mode;
    logic [PREAMBLE_W-1:0]      preamble_len;
    logic [CODE_INDEX_W-1:0]    code_index;
    logic [SFD_SYMBOLS-1:0]     sfd_pol;
    sts_mode_e                  sts_mode;
    logic [1:0]                 sts_segments;
    logic [127:0]               sts_key;
    logic [95:0]                sts_iv;
    logic                       shape;
    logic [GAIN_W-1:0]          gain;
    logic [ANTD_W-1:0]          antd;
    logic [SCR_W-1:0]           scr_seed;
    afe_timing_t [AFE_N-1:0]    afe;
    logic                       resp_enable;
    logic [PSDU_LEN_W-1:0]      resp_offset;
  } desc_t;

  // Completion record
  typedef enum logic [2:0] {
    REC_SENT     = 3'd0,
    REC_LATE     = 3'd1,
    REC_ABORTED  = 3'd2,
    REC_FLUSHED  = 3'd3,
    REC_UNDERRUN = 3'd4,
    REC_NO_POLL  = 3'd5
  } rec_status_e;

  // keep is set on a repetition's record, which does not release its buffer
  typedef struct packed {
    logic              keep;
    rec_status_e       status;
    logic              buffer;
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] timestamp;
  } record_t;

  // In-flight tag
  // A response's tag is marked, and a cancelled one records NO_POLL in place of LATE
  typedef struct packed {
    logic              response;
    logic              no_poll;
    logic              repetition;
    logic              late;
    logic              parity;
    logic              buffer;
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] t_r;
  } tag_t;

  // Coding chain streams
  typedef struct packed {
    logic                phr;
    logic                block_last;
    logic                section_last;
    logic [RS_SYM_W-1:0] data;
  } sym_beat_t;

  typedef struct packed {
    logic phr;
    logic section_last;
    logic g1;
    logic g0;
  } coded_beat_t;

  // Symbol length in chips from the descriptor code
  function automatic logic [9:0] sym_chips(sym_len_e code);
    case (code)
      SYM_512: sym_chips = 10'd512;
      SYM_128: sym_chips = 10'd128;
      default: sym_chips = 10'd32;
    endcase
  endfunction

  // Segment count from the descriptor code
  function automatic logic [2:0] sts_segment_count(logic [STS_SEG_CODE_W-1:0] code);
    case (code)
      2'd0: sts_segment_count = 3'd1;
      2'd1: sts_segment_count = 3'd2;
      default: sts_segment_count = 3'd4;
    endcase
  endfunction

  // PHR symbol length, 4L capped at 512
  function automatic logic [9:0] phr_sym_chips(sym_len_e code);
    case (code)
      SYM_32:  phr_sym_chips = 10'd128;
      default: phr_sym_chips = 10'd512;
    endcase
  endfunction

endpackage
