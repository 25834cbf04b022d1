// Host register file

module al_regfile
  import al_pkg::*;
#(
    localparam int REG_ADDR_W = 11,
    localparam int REG_INDEX_W = REG_ADDR_W - 2,
    localparam int QUEUE_COUNT_W = $clog2(DESC_DEPTH + 1),
    localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Address-phase decode
    input  logic [REG_INDEX_W-1:0] i_decode_index,
    output logic                   o_decode_mapped,

    // Access in the data phase, offered again in every cycle of a wait
    input  logic                   i_req,
    input  logic                   i_req_write,
    input  logic [REG_INDEX_W-1:0] i_req_index,
    input  logic [           31:0] i_wdata,
    output logic                   o_req_wait,
    output logic                   o_req_error,
    output logic [           31:0] o_rdata,

    // Bus errors from the slave
    input logic i_err_bad_access,
    input logic i_err_buf_owned,

    // Descriptor queue
    output logic                      o_push,
    output desc_t                     o_stage,
    input  logic  [QUEUE_COUNT_W-1:0] i_queue_count,
    input  logic  [              1:0] i_owned,
    input  logic                      i_slot_queued,
    input  logic                      i_response_active,
    output logic                      o_abort,
    output logic                      o_flush,

    // Record FIFO
    output logic                         o_rec_pop,
    input  logic                         i_rec_head_valid,
    input  record_t                      i_rec_head,
    input  logic    [RECORD_COUNT_W-1:0] i_rec_count,
    input  logic                         i_rec_stored,
    input  logic                         i_rec_stored_late,
    input  logic                         i_rec_overflow,

    // Frame control and timebase
    input  logic [TIME_W-1:0] i_time,
    output logic              o_time_load,
    output logic [TIME_W-1:0] o_time_load_value,
    input  logic              i_tx_busy,
    input  logic              i_seq_take,
    output logic [ SEQ_W-1:0] o_seq,
    input  logic              i_underrun,
    input  logic [ AFE_N-1:0] i_afe_en,
    output logic              o_irq,

    // Slot timer
    output logic                         o_slot_enable,
    output logic                         o_slot_disable,
    output slot_cfg_t                    o_slot_cfg,
    input  logic      [      TIME_W-1:0] i_slot_next,
    input  logic      [SLOT_COUNT_W-1:0] i_slot_count,
    input  logic                         i_slot_pending,

    // Test modes
    output test_mode_e                         o_test_mode,
    output logic       [         SAMPLE_W-1:0] o_test_cw,
    output logic       [            SCR_W-1:0] o_test_pn_seed,
    output logic                               o_test_pn_shape,
    output logic       [           GAIN_W-1:0] o_test_pn_gain,
    output logic       [REPEAT_INTERVAL_W-1:0] o_repeat_interval,
    input  logic                               i_test_active,
    input  logic                               i_repeat_active
);

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 11'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 11'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 11'h008;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = 11'h00C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_STATUS = 11'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_ENABLE = 11'h014;
  localparam logic [REG_ADDR_W-1:0] ADDR_ERROR = 11'h018;
  localparam logic [REG_ADDR_W-1:0] ADDR_SYSTIME_LO = 11'h020;
  localparam logic [REG_ADDR_W-1:0] ADDR_SYSTIME_HI = 11'h024;
  localparam logic [REG_ADDR_W-1:0] ADDR_TIME_LOAD_LO = 11'h028;
  localparam logic [REG_ADDR_W-1:0] ADDR_TIME_LOAD_HI = 11'h02C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TIME_LOAD = 11'h030;
  localparam logic [REG_ADDR_W-1:0] ADDR_SEQ_NEXT = 11'h034;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_CTRL = 11'h040;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_START_LO = 11'h044;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_START_HI = 11'h048;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_PERIOD = 11'h04C;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_CORR = 11'h050;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_JITTER_SEED = 11'h054;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_NEXT_LO = 11'h058;
  localparam logic [REG_ADDR_W-1:0] ADDR_SLOT_NEXT_HI = 11'h05C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TEST_CTRL = 11'h060;
  localparam logic [REG_ADDR_W-1:0] ADDR_TEST_CW = 11'h064;
  localparam logic [REG_ADDR_W-1:0] ADDR_TEST_PN = 11'h068;
  localparam logic [REG_ADDR_W-1:0] ADDR_TEST_REPEAT = 11'h06C;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_TIMING = 11'h100;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_TIME_LO = 11'h104;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_TIME_HI = 11'h108;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_SLOT_OFFSET = 11'h10C;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_FRAME = 11'h110;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_PHY = 11'h114;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_PREAMBLE = 11'h118;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS = 11'h11C;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_KEY0 = 11'h120;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_KEY1 = 11'h124;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_KEY2 = 11'h128;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_KEY3 = 11'h12C;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_IV0 = 11'h130;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_IV1 = 11'h134;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_STS_IV2 = 11'h138;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_SHAPE = 11'h140;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_ANTD = 11'h144;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_TAG = 11'h148;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_SCRAMBLER = 11'h14C;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_TX_EN = 11'h150;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_PA_EN = 11'h154;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_LO_EN = 11'h158;
  localparam logic [REG_ADDR_W-1:0] ADDR_D_RESPONSE = 11'h15C;
  localparam logic [REG_ADDR_W-1:0] ADDR_DESC_PUSH = 11'h160;
  localparam logic [REG_ADDR_W-1:0] ADDR_QUEUE_STATUS = 11'h164;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_STATUS = 11'h180;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_TS_LO = 11'h184;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_TS_HI = 11'h188;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_POP = 11'h18C;

  localparam logic [31:0] ID_VALUE = 32'h414C_5558;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0004;

  // Interrupt and error bits
  localparam int IRQ_W = 3;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_LATE = 1;
  localparam int IRQ_ERROR = 2;
  localparam int ERR_W = 10;
  localparam int ERR_PUSH_INVALID = 0;
  localparam int ERR_PUSH_FULL = 1;
  localparam int ERR_TIME_LOAD_BUSY = 2;
  localparam int ERR_BUF_OWNED = 3;
  localparam int ERR_BAD_ACCESS = 4;
  localparam int ERR_RECORD_OVF = 5;
  localparam int ERR_UNDERRUN = 6;
  localparam int ERR_SLOT_REFUSED = 7;
  localparam int ERR_MODE_REFUSED = 8;
  localparam int ERR_RESPONSE_BUSY = ERROR_RESPONSE_BUSY;

  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(unsigned'(DESC_DEPTH));
  localparam logic [PSDU_LEN_W-1:0] PSDU_LEN_ONE = PSDU_LEN_W'(1'b1);
  localparam logic [PSDU_LEN_W-1:0] PSDU_LEN_HDR_MAX = PSDU_LEN_W'(unsigned'(AUTO_HDR_BYTES + FCS_BYTES - 1));
  localparam logic [CODE_INDEX_W-1:0] CODE_LIMIT = CODE_INDEX_W'(unsigned'(CODE_COUNT));
  localparam logic [PREAMBLE_W-1:0] PREAMBLE_LOW = PREAMBLE_W'(unsigned'(PREAMBLE_MIN));
  localparam logic [PREAMBLE_W-1:0] PREAMBLE_HIGH = PREAMBLE_W'(unsigned'(PREAMBLE_MAX));

  // Response block limits, with one extra bit so that the sums do not wrap
  localparam int BLOCK_SUM_W = PSDU_LEN_W + 1;
  localparam logic [BLOCK_SUM_W-1:0] BLOCK_FCS_BYTES = BLOCK_SUM_W'(unsigned'(RESPONSE_BLOCK_BYTES + FCS_BYTES));
  localparam logic [PSDU_LEN_W-1:0] BLOCK_HDR_LOW = PSDU_LEN_W'(unsigned'(AUTO_HDR_BYTES));
  localparam int RESPONSE_ENABLE_BIT = 0;
  localparam int RESPONSE_OFFSET_LSB = 16;

  localparam int CTRL_ABORT = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int TIME_LOAD_LOW_BITS = 4;
  localparam int SCHED_LO_W = 32;
  localparam int SCHED_HI_W = TIME_W - SCHED_LO_W;
  localparam int STATUS_SLOT_ON = 13;
  localparam int STATUS_TEST_ACTIVE = 14;

  // Slot timer fields and limits
  localparam int SLOT_ENABLE_BIT = 0;
  localparam int SLOT_JITTER_BIT = 1;
  localparam int SLOT_WIDTH_LSB = 8;
  localparam int SLOT_NEXT_HI_W = SLOT_COUNT_W + SCHED_HI_W;
  localparam logic [SLOT_PERIOD_W-1:0] PERIOD_LOW = SLOT_PERIOD_W'(unsigned'(SLOT_PERIOD_MIN));
  localparam logic [JITTER_WIDTH_W-1:0] WIDTH_HIGH = JITTER_WIDTH_W'(unsigned'(JITTER_WIDTH_MAX));
  localparam logic [TIME_W-1:0] CYCLE_UNITS = TIME_W'(unsigned'(UNITS_PER_CYCLE));
  localparam logic [TIME_W-1:0] ENABLE_LEAD_UNITS = TIME_W'(unsigned'(SLOT_ENABLE_LEAD * UNITS_PER_CYCLE));

  // Test-mode fields
  localparam int TEST_MODE_W = 2;
  localparam int TEST_ACTIVE_BIT = 4;
  localparam int PN_SHAPE_BIT = 16;
  localparam int PN_GAIN_LSB = 24;
  localparam int WAIT_W = $clog2(REPEAT_PUSH_WAIT + 1);
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(unsigned'(REPEAT_PUSH_WAIT));

  // Airtime arithmetic, in chips of 64 time units
  localparam int AIRTIME_STAGES = 4;
  localparam int CHIP_SHIFT = $clog2(UNITS_PER_CHIP);
  localparam int PREAMBLE_CHIPS = PREAMBLE_SYMBOL_UNITS / UNITS_PER_CHIP;
  localparam int STS_SEGMENT_CHIPS = STS_POSITIONS * STS_PULSE_SPACING;
  localparam int PHR_CODED_BITS = (PHR_SYMBOLS + RS_PARITY) * RS_SYM_W + CONV_TAIL;
  localparam int SYM_512_SHIFT = 9;
  localparam int SYM_128_SHIFT = 7;
  localparam int SYM_32_SHIFT = 5;
  localparam int DIVIDE_SHIFT = 13;
  localparam int THIRD_W = PSDU_LEN_W + 2;
  localparam int THIRD_PRODUCT_W = THIRD_W + 12;
  localparam int BLOCK_W = 11;
  localparam int BLOCK_PRODUCT_W = BLOCK_W + 8;
  localparam int DATA_SYMBOLS_W = 11;
  localparam int BLOCKS_W = 5;
  localparam int CODED_BITS_W = 14;
  localparam int CHIPS_W = 24;
  localparam int ROOM_W = 28;

  // Reciprocals rounded up, so x * RECIP >> 13 is floor(x / 3) for x below 4096 and
  // floor(x / 55) for x below 1419, which covers every PSDU length. The bench checks all of them.
  localparam int THIRD_RECIP = 2731;
  localparam int BLOCK_RECIP = 149;

  function automatic logic word_is(logic [REG_INDEX_W-1:0] index, logic [REG_ADDR_W-1:0] offset);
    return {index, 2'b00} == offset;
  endfunction

  // Decode of mapped offsets
  always_comb begin
    case ({
      i_decode_index, 2'b00
    })
      ADDR_ID, ADDR_VERSION, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_ERROR,
          ADDR_SYSTIME_LO, ADDR_SYSTIME_HI, ADDR_TIME_LOAD_LO, ADDR_TIME_LOAD_HI, ADDR_TIME_LOAD,
          ADDR_SEQ_NEXT, ADDR_SLOT_CTRL, ADDR_SLOT_START_LO, ADDR_SLOT_START_HI, ADDR_SLOT_PERIOD,
          ADDR_SLOT_CORR, ADDR_SLOT_JITTER_SEED, ADDR_SLOT_NEXT_LO, ADDR_SLOT_NEXT_HI,
          ADDR_TEST_CTRL, ADDR_TEST_CW, ADDR_TEST_PN, ADDR_TEST_REPEAT, ADDR_D_TIMING,
          ADDR_D_TIME_LO, ADDR_D_TIME_HI, ADDR_D_SLOT_OFFSET, ADDR_D_FRAME, ADDR_D_PHY,
          ADDR_D_PREAMBLE, ADDR_D_STS, ADDR_D_STS_KEY0, ADDR_D_STS_KEY1, ADDR_D_STS_KEY2,
          ADDR_D_STS_KEY3, ADDR_D_STS_IV0, ADDR_D_STS_IV1, ADDR_D_STS_IV2, ADDR_D_SHAPE,
          ADDR_D_ANTD, ADDR_D_TAG, ADDR_D_SCRAMBLER, ADDR_D_TX_EN, ADDR_D_PA_EN, ADDR_D_LO_EN,
          ADDR_D_RESPONSE, ADDR_DESC_PUSH, ADDR_QUEUE_STATUS, ADDR_REC_STATUS, ADDR_REC_TS_LO, ADDR_REC_TS_HI,
          ADDR_REC_POP:
      o_decode_mapped = 1'b1;
      default: o_decode_mapped = 1'b0;
    endcase
  end

  logic                                wr;
  logic                                rd;
  logic                                active;
  logic                                busy;
  logic                                queue_full;
  logic                                stage_invalid;
  logic                                response_push;
  logic                                response_busy;
  logic                                push_request;
  logic                                push_write;
  logic                                time_load_write;
  logic                                time_load_blocked;
  logic                                abort_write;
  logic        [            ERR_W-1:0] error_set;
  logic        [            IRQ_W-1:0] irq_set;

  desc_t                               stage_r;
  desc_t                               stage_nxt;
  logic        [            IRQ_W-1:0] irq_status;
  logic        [            IRQ_W-1:0] irq_enable;
  logic        [            ERR_W-1:0] error_status;
  logic                                abort_r;
  logic                                flush_r;
  logic        [       SCHED_HI_W-1:0] systime_hi_r;
  logic        [       SCHED_HI_W-1:0] systime_hi_nxt;
  logic        [           TIME_W-1:0] time_load_r;
  logic        [           TIME_W-1:0] time_load_nxt;
  logic        [            SEQ_W-1:0] seq_r;
  logic        [            SEQ_W-1:0] seq_nxt;

  // Slot timer control
  slot_cfg_t                           slot_r;
  slot_cfg_t                           slot_nxt;
  logic                                slot_on_r;
  logic                                slot_on_nxt;
  logic        [   SLOT_NEXT_HI_W-1:0] slot_next_hi_r;
  logic        [   SLOT_NEXT_HI_W-1:0] slot_next_hi_nxt;
  logic        [           TIME_W-1:0] lead_time_r;
  logic        [           TIME_W-1:0] lead_time_nxt;
  logic        [       REG_ADDR_W-1:0] req_offset;
  logic                                slot_ctrl_write;
  logic                                slot_reg_write;
  logic                                new_enable;
  logic                                new_jitter;
  logic        [   JITTER_WIDTH_W-1:0] new_width;
  logic                                start_late;
  logic                                start_near;
  logic                                enable_ok;
  logic                                disable_ok;
  logic                                slot_refused;

  // Test-mode control
  test_mode_e                          mode_r;
  test_mode_e                          mode_nxt;
  test_mode_e                          new_mode;
  logic                                mode_write;
  logic                                mode_change;
  logic                                mode_enter;
  logic                                mode_refused;
  logic        [         SAMPLE_W-1:0] test_cw_r;
  logic        [            SCR_W-1:0] pn_seed_r;
  logic                                pn_shape_r;
  logic        [           GAIN_W-1:0] pn_gain_r;
  logic        [REPEAT_INTERVAL_W-1:0] interval_r;
  logic        [         SAMPLE_W-1:0] test_cw_taken_r;
  logic        [            SCR_W-1:0] pn_seed_taken_r;
  logic                                pn_shape_taken_r;
  logic        [           GAIN_W-1:0] pn_gain_taken_r;
  logic        [REPEAT_INTERVAL_W-1:0] interval_taken_r;
  logic                                repeat_first_r;
  logic                                repeat_first_nxt;
  logic        [           WAIT_W-1:0] wait_count_r;

  // Airtime pipeline
  logic        [   DATA_SYMBOLS_W-1:0] air_symbols_1_r;
  logic        [          CHIPS_W-1:0] air_fixed_1_r;
  logic        [          CHIPS_W-1:0] air_fixed;
  logic        [                  2:0] air_segments;
  logic        [   DATA_SYMBOLS_W-1:0] air_symbols_2_r;
  logic        [         BLOCKS_W-1:0] air_blocks_2_r;
  logic signed [           ROOM_W-1:0] air_room_2_r;
  logic        [     CODED_BITS_W-1:0] air_coded_symbols;
  logic        [     CODED_BITS_W-1:0] air_coded_bits;
  logic        [          CHIPS_W-1:0] air_payload;
  logic        [          CHIPS_W-1:0] air_payload_3_r;
  logic signed [           ROOM_W-1:0] air_room_3_r;
  logic                                air_short_4_r;

  logic                                unused_keep;

  // The keep flag matters only to the reference counts
  assign unused_keep = i_rec_head.keep;

  // Hold back a waited push
  assign push_request = i_req && i_req_write && word_is(i_req_index, ADDR_DESC_PUSH);
  assign o_req_wait = push_request && repeat_first_r && wait_count_r != WAIT_LAST;
  assign wr = i_req && i_req_write && !o_req_wait;
  assign rd = i_req && !i_req_write;

  assign active = mode_r != TEST_OFF || i_test_active || i_repeat_active;
  assign busy = (i_queue_count != '0) || i_tx_busy || active;
  assign queue_full = i_queue_count == QUEUE_FULL;

  // Check the staged descriptor
  always_comb begin
    stage_invalid = 1'b0;
    if (stage_r.timing == TIMING_AT_SLOT && !slot_on_r) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.timing == TIMING_RESPONSE && mode_r == TEST_REPEAT) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.resp_enable && stage_r.timing != TIMING_RESPONSE) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.resp_enable
        && BLOCK_SUM_W'(stage_r.resp_offset) + BLOCK_FCS_BYTES > BLOCK_SUM_W'(stage_r.psdu_len)) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.resp_enable && stage_r.auto_hdr && stage_r.resp_offset < BLOCK_HDR_LOW) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.psdu_len == PSDU_LEN_ONE) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.auto_hdr && stage_r.psdu_len != '0 && stage_r.psdu_len <= PSDU_LEN_HDR_MAX) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.sym_len == sym_len_e'(2'd3)) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.code_index >= CODE_LIMIT) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.sfd_pol == '0) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.preamble_len < PREAMBLE_LOW || stage_r.preamble_len > PREAMBLE_HIGH) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.sts_mode == sts_mode_e'(2'd3) || stage_r.sts_segments == 2'd3) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.scr_seed == '0) begin
      stage_invalid = 1'b1;
    end
    if (repeat_first_r && air_short_4_r) begin
      stage_invalid = 1'b1;
    end
  end

  // Commands
  assign push_write = wr && word_is(i_req_index, ADDR_DESC_PUSH);
  assign response_push = stage_r.timing == TIMING_RESPONSE;
  assign response_busy = response_push && i_response_active;
  assign o_push = push_write && !queue_full && !stage_invalid && !response_busy;
  assign time_load_write = wr && word_is(i_req_index, ADDR_TIME_LOAD);
  assign time_load_blocked = busy || slot_on_r;
  assign o_time_load = time_load_write && !time_load_blocked;
  assign o_time_load_value = {time_load_r[TIME_W-1:TIME_LOAD_LOW_BITS], TIME_LOAD_LOW_BITS'(0)};
  assign o_rec_pop = wr && word_is(i_req_index, ADDR_REC_POP);
  assign abort_write = wr && word_is(i_req_index, ADDR_CTRL) && i_wdata[CTRL_ABORT];
  assign o_req_error = (push_write && (queue_full || stage_invalid || response_busy)) || slot_refused
      || mode_refused;

  // Track the next cycle's time plus the enable lead, so the enable check needs compares only
  always_comb begin
    lead_time_nxt = i_time + (CYCLE_UNITS + ENABLE_LEAD_UNITS);
    if (o_time_load) begin
      lead_time_nxt = o_time_load_value + ENABLE_LEAD_UNITS;
    end
  end

  // Decide a slot timer write
  // Bit 39 of S_0 - T and of S_0 - (T + lead) is found from a 39-bit compare, which keeps a
  // 40-bit subtract off the bus response. S_0 lies ahead when both differences are positive.
  assign slot_ctrl_write = wr && word_is(i_req_index, ADDR_SLOT_CTRL);
  assign req_offset = {i_req_index, 2'b00};
  assign slot_reg_write = wr && req_offset >= ADDR_SLOT_START_LO && req_offset <= ADDR_SLOT_JITTER_SEED;
  assign new_enable = i_wdata[SLOT_ENABLE_BIT];
  assign new_jitter = i_wdata[SLOT_JITTER_BIT];
  assign new_width = i_wdata[SLOT_WIDTH_LSB+:JITTER_WIDTH_W];
  assign start_late = slot_r.start[TIME_W-1] ^ i_time[TIME_W-1]
      ^ (slot_r.start[TIME_W-2:0] < i_time[TIME_W-2:0]);
  assign start_near = slot_r.start[TIME_W-1] ^ lead_time_r[TIME_W-1]
      ^ (slot_r.start[TIME_W-2:0] < lead_time_r[TIME_W-2:0]);
  assign enable_ok = slot_r.period >= PERIOD_LOW && !start_late && !start_near
      && (!new_jitter || (slot_r.jitter_seed != '0 && new_width <= WIDTH_HIGH));
  assign disable_ok = !i_slot_queued && !i_slot_pending;

  always_comb begin
    slot_refused = slot_reg_write && slot_on_r;
    if (slot_ctrl_write) begin
      if (!slot_on_r) begin
        slot_refused = new_enable && !enable_ok;
      end else if (new_enable) begin
        slot_refused = new_jitter != slot_r.jitter_en || new_width != slot_r.jitter_width;
      end else begin
        slot_refused = !disable_ok;
      end
    end
  end

  assign o_slot_enable  = slot_ctrl_write && !slot_on_r && new_enable && !slot_refused;
  assign o_slot_disable = slot_ctrl_write && slot_on_r && !new_enable && !slot_refused;

  // Send the jitter fields of the enabling write
  always_comb begin
    o_slot_cfg = slot_r;
    o_slot_cfg.jitter_en = new_jitter;
    o_slot_cfg.jitter_width = new_width;
  end

  // Update slot registers, writable while the timer is off
  always_comb begin
    slot_nxt = slot_r;
    if (slot_reg_write && !slot_on_r) begin
      case ({
        i_req_index, 2'b00
      })
        ADDR_SLOT_START_LO: slot_nxt.start[SCHED_LO_W-1:0] = i_wdata;
        ADDR_SLOT_START_HI: slot_nxt.start[TIME_W-1:SCHED_LO_W] = i_wdata[SCHED_HI_W-1:0];
        ADDR_SLOT_PERIOD: slot_nxt.period = i_wdata;
        ADDR_SLOT_CORR: slot_nxt.corr = i_wdata;
        ADDR_SLOT_JITTER_SEED: slot_nxt.jitter_seed = i_wdata[JITTER_W-1:0];
        default: ;
      endcase
    end
    if (slot_ctrl_write && !slot_refused) begin
      slot_nxt.jitter_en = new_jitter;
      slot_nxt.jitter_width = new_width;
    end

    slot_on_nxt = slot_on_r;
    if (o_slot_enable) begin
      slot_on_nxt = 1'b1;
    end
    if (o_slot_disable) begin
      slot_on_nxt = 1'b0;
    end

    slot_next_hi_nxt = slot_next_hi_r;
    if (rd && word_is(i_req_index, ADDR_SLOT_NEXT_LO)) begin
      slot_next_hi_nxt = {i_slot_count, i_slot_next[TIME_W-1:SCHED_LO_W]};
    end
    if (!slot_on_nxt) begin
      slot_next_hi_nxt = '0;
    end
  end

  // Decide a test-mode write
  assign mode_write = wr && word_is(i_req_index, ADDR_TEST_CTRL);
  assign new_mode = test_mode_e'(i_wdata[TEST_MODE_W-1:0]);
  assign mode_change = mode_write && new_mode != TEST_OFF && new_mode != mode_r;
  assign mode_refused = mode_change
      && (mode_r != TEST_OFF || busy || (new_mode == TEST_PN && pn_seed_r == '0));
  assign mode_enter = mode_change && !mode_refused;

  // Leave on a write of 0, or on an abort in repeated-frame mode
  always_comb begin
    mode_nxt = mode_r;
    if (mode_enter) begin
      mode_nxt = new_mode;
    end
    if ((mode_write && new_mode == TEST_OFF) || (abort_write && mode_r == TEST_REPEAT)) begin
      mode_nxt = TEST_OFF;
    end

    repeat_first_nxt = repeat_first_r && !o_push && mode_nxt == TEST_REPEAT;
    if (mode_enter && new_mode == TEST_REPEAT) begin
      repeat_first_nxt = 1'b1;
    end
  end

  // Sum the sections that do not depend on P
  always_comb begin
    air_fixed = (CHIPS_W'(stage_r.preamble_len) + CHIPS_W'(SFD_SYMBOLS)) * CHIPS_W'(PREAMBLE_CHIPS)
        + CHIPS_W'(PHR_CODED_BITS) * CHIPS_W'(phr_sym_chips(stage_r.sym_len));
    air_segments = sts_segment_count(stage_r.sts_segments);
    if (stage_r.sts_mode != STS_OFF) begin
      air_fixed = air_fixed + CHIPS_W'(air_segments) * CHIPS_W'(STS_SEGMENT_CHIPS + STS_GAP_CHIPS)
          + CHIPS_W'(STS_GAP_CHIPS);
    end
  end

  // Count payload chips from the data symbols and RS blocks
  always_comb begin
    air_coded_symbols = CODED_BITS_W'(air_blocks_2_r) * CODED_BITS_W'(RS_PARITY);
    air_coded_symbols = air_coded_symbols + CODED_BITS_W'(air_symbols_2_r);
    air_coded_bits = air_coded_symbols * CODED_BITS_W'(RS_SYM_W) + CODED_BITS_W'(CONV_TAIL);
    case (stage_r.sym_len)
      SYM_512: air_payload = CHIPS_W'(air_coded_bits) << SYM_512_SHIFT;
      SYM_128: air_payload = CHIPS_W'(air_coded_bits) << SYM_128_SHIFT;
      default: air_payload = CHIPS_W'(air_coded_bits) << SYM_32_SHIFT;
    endcase
    if (stage_r.psdu_len == '0) begin
      air_payload = '0;
    end
  end

  // Run the airtime pipeline
  // The staged descriptor cannot change while the push waits, so every stage reads stage_r.
  always_ff @(posedge i_clk) begin
    air_symbols_1_r <= DATA_SYMBOLS_W'(THIRD_PRODUCT_W'({stage_r.psdu_len, 2'b10})
        * THIRD_PRODUCT_W'(THIRD_RECIP) >> DIVIDE_SHIFT);
    air_fixed_1_r <= air_fixed;
    air_symbols_2_r <= air_symbols_1_r;
    air_blocks_2_r <= BLOCKS_W'((BLOCK_PRODUCT_W'(air_symbols_1_r) + BLOCK_PRODUCT_W'(RS_K - 1))
        * BLOCK_PRODUCT_W'(BLOCK_RECIP) >> DIVIDE_SHIFT);
    air_room_2_r <= ROOM_W'(interval_taken_r[REPEAT_INTERVAL_W-1:CHIP_SHIFT]) - ROOM_W'(air_fixed_1_r);
    air_payload_3_r <= air_payload;
    air_room_3_r <= air_room_2_r;
    air_short_4_r <= air_room_3_r < $signed(ROOM_W'(air_payload_3_r));
  end

  // Staging registers
  always_comb begin
    stage_nxt = stage_r;
    if (wr) begin
      case ({
        i_req_index, 2'b00
      })
        ADDR_D_TIMING: stage_nxt.timing = timing_mode_e'(i_wdata[1:0]);
        ADDR_D_TIME_LO: stage_nxt.sched_time[SCHED_LO_W-1:0] = i_wdata;
        ADDR_D_TIME_HI: stage_nxt.sched_time[TIME_W-1:SCHED_LO_W] = i_wdata[SCHED_HI_W-1:0];
        ADDR_D_SLOT_OFFSET: stage_nxt.slot_offset = i_wdata;
        ADDR_D_FRAME: begin
          stage_nxt.psdu_len = i_wdata[PSDU_LEN_W-1:0];
          stage_nxt.buffer   = i_wdata[12];
          stage_nxt.auto_hdr = i_wdata[16];
        end
        ADDR_D_PHY: begin
          stage_nxt.sym_len = sym_len_e'(i_wdata[1:0]);
          stage_nxt.burst_mode = burst_mode_e'(i_wdata[4]);
          stage_nxt.code_index = i_wdata[8+:CODE_INDEX_W];
          stage_nxt.sfd_pol = i_wdata[16+:SFD_SYMBOLS];
        end
        ADDR_D_PREAMBLE: stage_nxt.preamble_len = i_wdata[PREAMBLE_W-1:0];
        ADDR_D_STS: begin
          stage_nxt.sts_mode = sts_mode_e'(i_wdata[1:0]);
          stage_nxt.sts_segments = i_wdata[5:4];
        end
        ADDR_D_STS_KEY0: stage_nxt.sts_key[0+:32] = i_wdata;
        ADDR_D_STS_KEY1: stage_nxt.sts_key[32+:32] = i_wdata;
        ADDR_D_STS_KEY2: stage_nxt.sts_key[64+:32] = i_wdata;
        ADDR_D_STS_KEY3: stage_nxt.sts_key[96+:32] = i_wdata;
        ADDR_D_STS_IV0: stage_nxt.sts_iv[0+:32] = i_wdata;
        ADDR_D_STS_IV1: stage_nxt.sts_iv[32+:32] = i_wdata;
        ADDR_D_STS_IV2: stage_nxt.sts_iv[64+:32] = i_wdata;
        ADDR_D_SHAPE: begin
          stage_nxt.shape = i_wdata[0];
          stage_nxt.gain  = i_wdata[8+:GAIN_W];
        end
        ADDR_D_ANTD: stage_nxt.antd = i_wdata[ANTD_W-1:0];
        ADDR_D_TAG: stage_nxt.tag_id = i_wdata[TAG_ID_W-1:0];
        ADDR_D_SCRAMBLER: stage_nxt.scr_seed = i_wdata[SCR_W-1:0];
        ADDR_D_TX_EN: stage_nxt.afe[AFE_TX] = {i_wdata[0+:AFE_CNT_W], i_wdata[16+:AFE_CNT_W]};
        ADDR_D_PA_EN: stage_nxt.afe[AFE_PA] = {i_wdata[0+:AFE_CNT_W], i_wdata[16+:AFE_CNT_W]};
        ADDR_D_LO_EN: stage_nxt.afe[AFE_LO] = {i_wdata[0+:AFE_CNT_W], i_wdata[16+:AFE_CNT_W]};
        ADDR_D_RESPONSE: begin
          stage_nxt.resp_enable = i_wdata[RESPONSE_ENABLE_BIT];
          stage_nxt.resp_offset = i_wdata[RESPONSE_OFFSET_LSB+:PSDU_LEN_W];
        end
        default: ;
      endcase
    end
  end

  // Error and interrupt events
  always_comb begin
    error_set = '0;
    error_set[ERR_PUSH_INVALID] = push_write && !queue_full && stage_invalid;
    error_set[ERR_PUSH_FULL] = push_write && queue_full;
    error_set[ERR_TIME_LOAD_BUSY] = time_load_write && time_load_blocked;
    error_set[ERR_BUF_OWNED] = i_err_buf_owned;
    error_set[ERR_BAD_ACCESS] = i_err_bad_access;
    error_set[ERR_RECORD_OVF] = i_rec_overflow;
    error_set[ERR_UNDERRUN] = i_underrun;
    error_set[ERR_SLOT_REFUSED] = slot_refused;
    error_set[ERR_MODE_REFUSED] = mode_refused;
    error_set[ERR_RESPONSE_BUSY] = push_write && !queue_full && !stage_invalid && response_busy;

    irq_set = '0;
    irq_set[IRQ_DONE] = i_rec_stored;
    irq_set[IRQ_LATE] = i_rec_stored_late;
    irq_set[IRQ_ERROR] = |error_set;
  end

  // Interrupt and error registers
  al_irq_bank #(
      .IRQ_W(IRQ_W),
      .ERR_W(ERR_W)
  ) u_irq_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_status_write(wr && word_is(i_req_index, ADDR_IRQ_STATUS)),
      .i_enable_write(wr && word_is(i_req_index, ADDR_IRQ_ENABLE)),
      .i_error_write (wr && word_is(i_req_index, ADDR_ERROR)),
      .i_irq_wdata   (i_wdata[IRQ_W-1:0]),
      .i_error_wdata (i_wdata[ERR_W-1:0]),
      .i_irq_set     (irq_set),
      .i_error_set   (error_set),
      .o_irq_status  (irq_status),
      .o_irq_enable  (irq_enable),
      .o_error       (error_status),
      .o_irq         (o_irq)
  );

  // Time and sequence number
  always_comb begin
    systime_hi_nxt = systime_hi_r;
    if (rd && word_is(i_req_index, ADDR_SYSTIME_LO)) begin
      systime_hi_nxt = i_time[TIME_W-1:SCHED_LO_W];
    end

    time_load_nxt = time_load_r;
    if (wr && word_is(i_req_index, ADDR_TIME_LOAD_LO)) begin
      time_load_nxt[SCHED_LO_W-1:TIME_LOAD_LOW_BITS] = i_wdata[SCHED_LO_W-1:TIME_LOAD_LOW_BITS];
    end
    if (wr && word_is(i_req_index, ADDR_TIME_LOAD_HI)) begin
      time_load_nxt[TIME_W-1:SCHED_LO_W] = i_wdata[SCHED_HI_W-1:0];
    end

    seq_nxt = seq_r;
    if (i_seq_take) begin
      seq_nxt = seq_r + 1'b1;
    end
    if (wr && word_is(i_req_index, ADDR_SEQ_NEXT)) begin
      seq_nxt = i_wdata[SEQ_W-1:0];
    end
  end

  // Read mux
  always_comb begin
    o_rdata = '0;
    case ({
      i_req_index, 2'b00
    })
      ADDR_ID: o_rdata = ID_VALUE;
      ADDR_VERSION: o_rdata = VERSION_VALUE;
      ADDR_STATUS: begin
        o_rdata[0] = busy;
        o_rdata[3:1] = i_queue_count;
        o_rdata[7:4] = i_rec_count;
        o_rdata[8+:AFE_N] = i_afe_en;
        o_rdata[11+:2] = i_owned;
        o_rdata[STATUS_SLOT_ON] = slot_on_r;
        o_rdata[STATUS_TEST_ACTIVE] = active;
        o_rdata[STATUS_RESPONSE] = i_response_active;
      end
      ADDR_IRQ_STATUS: o_rdata[IRQ_W-1:0] = irq_status;
      ADDR_IRQ_ENABLE: o_rdata[IRQ_W-1:0] = irq_enable;
      ADDR_ERROR: o_rdata[ERR_W-1:0] = error_status;
      ADDR_SYSTIME_LO: o_rdata = i_time[SCHED_LO_W-1:0];
      ADDR_SYSTIME_HI: o_rdata[SCHED_HI_W-1:0] = systime_hi_r;
      ADDR_TIME_LOAD_LO: begin
        o_rdata[SCHED_LO_W-1:TIME_LOAD_LOW_BITS] = time_load_r[SCHED_LO_W-1:TIME_LOAD_LOW_BITS];
      end
      ADDR_TIME_LOAD_HI: o_rdata[SCHED_HI_W-1:0] = time_load_r[TIME_W-1:SCHED_LO_W];
      ADDR_SEQ_NEXT: o_rdata[SEQ_W-1:0] = seq_r;
      ADDR_SLOT_CTRL: begin
        o_rdata[SLOT_ENABLE_BIT] = slot_on_r;
        o_rdata[SLOT_JITTER_BIT] = slot_r.jitter_en;
        o_rdata[SLOT_WIDTH_LSB+:JITTER_WIDTH_W] = slot_r.jitter_width;
      end
      ADDR_SLOT_START_LO: o_rdata = slot_r.start[SCHED_LO_W-1:0];
      ADDR_SLOT_START_HI: o_rdata[SCHED_HI_W-1:0] = slot_r.start[TIME_W-1:SCHED_LO_W];
      ADDR_SLOT_PERIOD: o_rdata = slot_r.period;
      ADDR_SLOT_CORR: o_rdata = slot_r.corr;
      ADDR_SLOT_JITTER_SEED: o_rdata[JITTER_W-1:0] = slot_r.jitter_seed;
      ADDR_SLOT_NEXT_LO: begin
        if (slot_on_r) begin
          o_rdata = i_slot_next[SCHED_LO_W-1:0];
        end
      end
      ADDR_SLOT_NEXT_HI: o_rdata = slot_next_hi_r;
      ADDR_TEST_CTRL: begin
        o_rdata[TEST_MODE_W-1:0] = mode_r;
        o_rdata[TEST_ACTIVE_BIT] = active;
      end
      ADDR_TEST_CW: o_rdata[SAMPLE_W-1:0] = test_cw_r;
      ADDR_TEST_PN: begin
        o_rdata[SCR_W-1:0] = pn_seed_r;
        o_rdata[PN_SHAPE_BIT] = pn_shape_r;
        o_rdata[PN_GAIN_LSB+:GAIN_W] = pn_gain_r;
      end
      ADDR_TEST_REPEAT: o_rdata = interval_r;
      ADDR_D_TIMING: o_rdata[1:0] = stage_r.timing;
      ADDR_D_TIME_LO: o_rdata = stage_r.sched_time[SCHED_LO_W-1:0];
      ADDR_D_TIME_HI: o_rdata[SCHED_HI_W-1:0] = stage_r.sched_time[TIME_W-1:SCHED_LO_W];
      ADDR_D_SLOT_OFFSET: o_rdata = stage_r.slot_offset;
      ADDR_D_FRAME: begin
        o_rdata[PSDU_LEN_W-1:0] = stage_r.psdu_len;
        o_rdata[12] = stage_r.buffer;
        o_rdata[16] = stage_r.auto_hdr;
      end
      ADDR_D_PHY: begin
        o_rdata[1:0] = stage_r.sym_len;
        o_rdata[4] = stage_r.burst_mode;
        o_rdata[8+:CODE_INDEX_W] = stage_r.code_index;
        o_rdata[16+:SFD_SYMBOLS] = stage_r.sfd_pol;
      end
      ADDR_D_PREAMBLE: o_rdata[PREAMBLE_W-1:0] = stage_r.preamble_len;
      ADDR_D_STS: begin
        o_rdata[1:0] = stage_r.sts_mode;
        o_rdata[5:4] = stage_r.sts_segments;
      end
      ADDR_D_STS_IV0: o_rdata = stage_r.sts_iv[0+:32];
      ADDR_D_STS_IV1: o_rdata = stage_r.sts_iv[32+:32];
      ADDR_D_STS_IV2: o_rdata = stage_r.sts_iv[64+:32];
      ADDR_D_SHAPE: begin
        o_rdata[0] = stage_r.shape;
        o_rdata[8+:GAIN_W] = stage_r.gain;
      end
      ADDR_D_ANTD: o_rdata[ANTD_W-1:0] = stage_r.antd;
      ADDR_D_TAG: o_rdata[TAG_ID_W-1:0] = stage_r.tag_id;
      ADDR_D_SCRAMBLER: o_rdata[SCR_W-1:0] = stage_r.scr_seed;
      ADDR_D_TX_EN: begin
        o_rdata[0+:AFE_CNT_W]  = stage_r.afe[AFE_TX].lead;
        o_rdata[16+:AFE_CNT_W] = stage_r.afe[AFE_TX].lag;
      end
      ADDR_D_PA_EN: begin
        o_rdata[0+:AFE_CNT_W]  = stage_r.afe[AFE_PA].lead;
        o_rdata[16+:AFE_CNT_W] = stage_r.afe[AFE_PA].lag;
      end
      ADDR_D_LO_EN: begin
        o_rdata[0+:AFE_CNT_W]  = stage_r.afe[AFE_LO].lead;
        o_rdata[16+:AFE_CNT_W] = stage_r.afe[AFE_LO].lag;
      end
      ADDR_D_RESPONSE: begin
        o_rdata[RESPONSE_ENABLE_BIT] = stage_r.resp_enable;
        o_rdata[RESPONSE_OFFSET_LSB+:PSDU_LEN_W] = stage_r.resp_offset;
      end
      ADDR_QUEUE_STATUS: o_rdata[QUEUE_COUNT_W-1:0] = i_queue_count;
      ADDR_REC_STATUS: begin
        if (i_rec_head_valid) begin
          o_rdata[0] = 1'b1;
          o_rdata[3:1] = i_rec_head.status;
          o_rdata[4] = i_rec_head.buffer;
          o_rdata[8+:SEQ_W] = i_rec_head.seq;
        end
      end
      ADDR_REC_TS_LO: begin
        if (i_rec_head_valid) begin
          o_rdata = i_rec_head.timestamp[SCHED_LO_W-1:0];
        end
      end
      ADDR_REC_TS_HI: begin
        if (i_rec_head_valid) begin
          o_rdata[SCHED_HI_W-1:0] = i_rec_head.timestamp[TIME_W-1:SCHED_LO_W];
        end
      end
      default: ;
    endcase
  end

  // Register update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      abort_r <= 1'b0;
      flush_r <= 1'b0;
      systime_hi_r <= '0;
      time_load_r <= '0;
      seq_r <= '0;
    end else begin
      stage_r <= stage_nxt;
      abort_r <= abort_write;
      flush_r <= wr && word_is(i_req_index, ADDR_CTRL) && i_wdata[CTRL_FLUSH];
      systime_hi_r <= systime_hi_nxt;
      time_load_r <= time_load_nxt;
      seq_r <= seq_nxt;
    end
  end

  // The system time reads 0 in the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      slot_on_r <= 1'b0;
      slot_next_hi_r <= '0;
      lead_time_r <= ENABLE_LEAD_UNITS;
    end else begin
      slot_r <= slot_nxt;
      slot_on_r <= slot_on_nxt;
      slot_next_hi_r <= slot_next_hi_nxt;
      lead_time_r <= lead_time_nxt;
    end
  end

  // Take the test registers at entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= TEST_OFF;
      test_cw_r <= '0;
      pn_seed_r <= '0;
      pn_shape_r <= 1'b0;
      pn_gain_r <= '0;
      interval_r <= '0;
      test_cw_taken_r <= '0;
      pn_seed_taken_r <= '0;
      pn_shape_taken_r <= 1'b0;
      pn_gain_taken_r <= '0;
      interval_taken_r <= '0;
      repeat_first_r <= 1'b0;
      wait_count_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      if (wr && word_is(i_req_index, ADDR_TEST_CW)) begin
        test_cw_r <= i_wdata[SAMPLE_W-1:0];
      end
      if (wr && word_is(i_req_index, ADDR_TEST_PN)) begin
        pn_seed_r  <= i_wdata[SCR_W-1:0];
        pn_shape_r <= i_wdata[PN_SHAPE_BIT];
        pn_gain_r  <= i_wdata[PN_GAIN_LSB+:GAIN_W];
      end
      if (wr && word_is(i_req_index, ADDR_TEST_REPEAT)) begin
        interval_r <= i_wdata;
      end
      if (mode_enter) begin
        test_cw_taken_r  <= test_cw_r;
        pn_seed_taken_r  <= pn_seed_r;
        pn_shape_taken_r <= pn_shape_r;
        pn_gain_taken_r  <= pn_gain_r;
        interval_taken_r <= interval_r;
      end
      repeat_first_r <= repeat_first_nxt;
      wait_count_r   <= o_req_wait ? wait_count_r + 1'b1 : '0;
    end
  end

  assign o_stage = stage_r;
  assign o_abort = abort_r;
  assign o_flush = flush_r;
  assign o_seq = seq_r;
  assign o_test_mode = mode_r;
  assign o_test_cw = test_cw_taken_r;
  assign o_test_pn_seed = pn_seed_taken_r;
  assign o_test_pn_shape = pn_shape_taken_r;
  assign o_test_pn_gain = pn_gain_taken_r;
  assign o_repeat_interval = interval_taken_r;

  // Check that the wait covers the airtime pipeline
  if (REPEAT_PUSH_WAIT < AIRTIME_STAGES) begin : g_wait_check
    $error("REPEAT_PUSH_WAIT is shorter than the airtime pipeline");
  end

`ifndef SYNTHESIS
  // Requests only out of reset
  a_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_req);

  // A refused request changes nothing
  a_push_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_error |-> !o_push);
  a_slot_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_refused |=> $stable(
      {slot_r, slot_on_r}
  ));
  a_mode_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_refused |=> $stable(mode_r));

  // Lead register tracks the system time
  a_lead_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_time_r == i_time + ENABLE_LEAD_UNITS);

  // A waited push is decided on inputs that held through the airtime pipeline
  logic [AIRTIME_STAGES-1:0] air_held_r;
  always_ff @(posedge i_clk) begin
    air_held_r <= {air_held_r[AIRTIME_STAGES-2:0], stage_nxt == stage_r && !mode_enter};
  end
  a_airtime_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push_request && repeat_first_r && !o_req_wait |-> &air_held_r);

  // Only an idle transmitter enters a mode, and the slot timer stays off with no slot frames
  a_enter_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_enter |-> !busy && mode_r == TEST_OFF);
  a_disable_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_disable |-> !i_slot_queued && !i_slot_pending);
  a_slot_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_push && stage_r.timing == TIMING_AT_SLOT |-> slot_on_r);

  // A response is pushed only while none is queued or armed, never in repeated-frame mode, and its
  // block lies between the header and the FCS
  a_response_push_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_push && response_push |-> !i_response_active && mode_r != TEST_REPEAT);
  a_response_block_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_push && stage_r.resp_enable |-> response_push
                   && 32'(stage_r.resp_offset) + 32'(RESPONSE_BLOCK_BYTES + FCS_BYTES) <= 32'(stage_r.psdu_len)
                   && (!stage_r.auto_hdr || 32'(stage_r.resp_offset) >= 32'(AUTO_HDR_BYTES)));
`endif

endmodule
