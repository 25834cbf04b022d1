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

    // Access in the first data-phase cycle
    input  logic                   i_req,
    input  logic                   i_req_write,
    input  logic [REG_INDEX_W-1:0] i_req_index,
    input  logic [           31:0] i_wdata,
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
    input  logic              i_desc_pop,
    output logic [ SEQ_W-1:0] o_seq,
    input  logic              i_underrun,
    input  logic [ AFE_N-1:0] i_afe_en,
    output logic              o_irq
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
  localparam logic [REG_ADDR_W-1:0] ADDR_DESC_PUSH = 11'h160;
  localparam logic [REG_ADDR_W-1:0] ADDR_QUEUE_STATUS = 11'h164;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_STATUS = 11'h180;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_TS_LO = 11'h184;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_TS_HI = 11'h188;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_POP = 11'h18C;

  localparam logic [31:0] ID_VALUE = 32'h414C_5558;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Interrupt and error bits
  localparam int IRQ_W = 3;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_LATE = 1;
  localparam int IRQ_ERROR = 2;
  localparam int ERR_W = 7;
  localparam int ERR_PUSH_INVALID = 0;
  localparam int ERR_PUSH_FULL = 1;
  localparam int ERR_TIME_LOAD_BUSY = 2;
  localparam int ERR_BUF_OWNED = 3;
  localparam int ERR_BAD_ACCESS = 4;
  localparam int ERR_RECORD_OVF = 5;
  localparam int ERR_UNDERRUN = 6;

  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(unsigned'(DESC_DEPTH));
  localparam logic [PSDU_LEN_W-1:0] PSDU_LEN_ONE = PSDU_LEN_W'(1'b1);
  localparam logic [PSDU_LEN_W-1:0] PSDU_LEN_HDR_MAX = PSDU_LEN_W'(unsigned'(AUTO_HDR_BYTES + FCS_BYTES - 1));
  localparam logic [CODE_INDEX_W-1:0] CODE_LIMIT = CODE_INDEX_W'(unsigned'(CODE_COUNT));
  localparam logic [PREAMBLE_W-1:0] PREAMBLE_LOW = PREAMBLE_W'(unsigned'(PREAMBLE_MIN));
  localparam logic [PREAMBLE_W-1:0] PREAMBLE_HIGH = PREAMBLE_W'(unsigned'(PREAMBLE_MAX));

  localparam int CTRL_ABORT = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int TIME_LOAD_LOW_BITS = 4;
  localparam int SCHED_LO_W = 32;
  localparam int SCHED_HI_W = TIME_W - SCHED_LO_W;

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
          ADDR_SEQ_NEXT, ADDR_D_TIMING, ADDR_D_TIME_LO, ADDR_D_TIME_HI, ADDR_D_SLOT_OFFSET,
          ADDR_D_FRAME, ADDR_D_PHY, ADDR_D_PREAMBLE, ADDR_D_STS, ADDR_D_STS_KEY0, ADDR_D_STS_KEY1,
          ADDR_D_STS_KEY2, ADDR_D_STS_KEY3, ADDR_D_STS_IV0, ADDR_D_STS_IV1, ADDR_D_STS_IV2,
          ADDR_D_SHAPE, ADDR_D_ANTD, ADDR_D_TAG, ADDR_D_SCRAMBLER, ADDR_D_TX_EN, ADDR_D_PA_EN,
          ADDR_D_LO_EN, ADDR_DESC_PUSH, ADDR_QUEUE_STATUS, ADDR_REC_STATUS, ADDR_REC_TS_LO,
          ADDR_REC_TS_HI, ADDR_REC_POP:
      o_decode_mapped = 1'b1;
      default: o_decode_mapped = 1'b0;
    endcase
  end

  logic                   wr;
  logic                   rd;
  logic                   busy;
  logic                   queue_full;
  logic                   stage_invalid;
  logic                   push_write;
  logic                   time_load_write;
  logic  [     ERR_W-1:0] error_set;
  logic  [     IRQ_W-1:0] irq_set;

  desc_t                  stage_r;
  desc_t                  stage_nxt;
  logic  [     IRQ_W-1:0] irq_status_r;
  logic  [     IRQ_W-1:0] irq_status_nxt;
  logic  [     IRQ_W-1:0] irq_enable_r;
  logic  [     IRQ_W-1:0] irq_enable_nxt;
  logic  [     ERR_W-1:0] error_r;
  logic  [     ERR_W-1:0] error_nxt;
  logic                   irq_r;
  logic                   abort_r;
  logic                   flush_r;
  logic  [SCHED_HI_W-1:0] systime_hi_r;
  logic  [SCHED_HI_W-1:0] systime_hi_nxt;
  logic  [    TIME_W-1:0] time_load_r;
  logic  [    TIME_W-1:0] time_load_nxt;
  logic  [     SEQ_W-1:0] seq_r;
  logic  [     SEQ_W-1:0] seq_nxt;

  assign wr = i_req && i_req_write;
  assign rd = i_req && !i_req_write;

  assign busy = (i_queue_count != '0) || i_tx_busy;
  assign queue_full = i_queue_count == QUEUE_FULL;

  // Check the staged descriptor
  always_comb begin
    stage_invalid = 1'b0;
    if (stage_r.timing == TIMING_AT_SLOT || stage_r.timing == timing_mode_e'(2'd3)) begin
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
    if (stage_r.sts_mode != STS_OFF) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.sts_segments == 2'd3) begin
      stage_invalid = 1'b1;
    end
    if (stage_r.scr_seed == '0) begin
      stage_invalid = 1'b1;
    end
  end

  // Commands
  assign push_write = wr && word_is(i_req_index, ADDR_DESC_PUSH);
  assign o_push = push_write && !queue_full && !stage_invalid;
  assign time_load_write = wr && word_is(i_req_index, ADDR_TIME_LOAD);
  assign o_time_load = time_load_write && !busy;
  assign o_time_load_value = {time_load_r[TIME_W-1:TIME_LOAD_LOW_BITS], TIME_LOAD_LOW_BITS'(0)};
  assign o_rec_pop = wr && word_is(i_req_index, ADDR_REC_POP);
  assign o_req_error = push_write && (queue_full || stage_invalid);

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
        default: ;
      endcase
    end
  end

  // Error and interrupt events
  always_comb begin
    error_set = '0;
    error_set[ERR_PUSH_INVALID] = push_write && !queue_full && stage_invalid;
    error_set[ERR_PUSH_FULL] = push_write && queue_full;
    error_set[ERR_TIME_LOAD_BUSY] = time_load_write && busy;
    error_set[ERR_BUF_OWNED] = i_err_buf_owned;
    error_set[ERR_BAD_ACCESS] = i_err_bad_access;
    error_set[ERR_RECORD_OVF] = i_rec_overflow;
    error_set[ERR_UNDERRUN] = i_underrun;

    irq_set = '0;
    irq_set[IRQ_DONE] = i_rec_stored;
    irq_set[IRQ_LATE] = i_rec_stored_late;
    irq_set[IRQ_ERROR] = |error_set;
  end

  // Status bits, set wins over clear
  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    error_nxt = error_r;
    if (wr && word_is(i_req_index, ADDR_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~i_wdata[IRQ_W-1:0];
    end
    if (wr && word_is(i_req_index, ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = i_wdata[IRQ_W-1:0];
    end
    if (wr && word_is(i_req_index, ADDR_ERROR)) begin
      error_nxt = error_r & ~i_wdata[ERR_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_set;
    error_nxt = error_nxt | error_set;
  end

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
    if (i_desc_pop) begin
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
      end
      ADDR_IRQ_STATUS: o_rdata[IRQ_W-1:0] = irq_status_r;
      ADDR_IRQ_ENABLE: o_rdata[IRQ_W-1:0] = irq_enable_r;
      ADDR_ERROR: o_rdata[ERR_W-1:0] = error_r;
      ADDR_SYSTIME_LO: o_rdata = i_time[SCHED_LO_W-1:0];
      ADDR_SYSTIME_HI: o_rdata[SCHED_HI_W-1:0] = systime_hi_r;
      ADDR_TIME_LOAD_LO: begin
        o_rdata[SCHED_LO_W-1:TIME_LOAD_LOW_BITS] = time_load_r[SCHED_LO_W-1:TIME_LOAD_LOW_BITS];
      end
      ADDR_TIME_LOAD_HI: o_rdata[SCHED_HI_W-1:0] = time_load_r[TIME_W-1:SCHED_LO_W];
      ADDR_SEQ_NEXT: o_rdata[SEQ_W-1:0] = seq_r;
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
      ADDR_D_STS_KEY0: o_rdata = stage_r.sts_key[0+:32];
      ADDR_D_STS_KEY1: o_rdata = stage_r.sts_key[32+:32];
      ADDR_D_STS_KEY2: o_rdata = stage_r.sts_key[64+:32];
      ADDR_D_STS_KEY3: o_rdata = stage_r.sts_key[96+:32];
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
      irq_status_r <= '0;
      irq_enable_r <= '0;
      error_r <= '0;
      irq_r <= 1'b0;
      abort_r <= 1'b0;
      flush_r <= 1'b0;
      systime_hi_r <= '0;
      time_load_r <= '0;
      seq_r <= '0;
    end else begin
      stage_r <= stage_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      error_r <= error_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      abort_r <= wr && word_is(i_req_index, ADDR_CTRL) && i_wdata[CTRL_ABORT];
      flush_r <= wr && word_is(i_req_index, ADDR_CTRL) && i_wdata[CTRL_FLUSH];
      systime_hi_r <= systime_hi_nxt;
      time_load_r <= time_load_nxt;
      seq_r <= seq_nxt;
    end
  end

  assign o_stage = stage_r;
  assign o_abort = abort_r;
  assign o_flush = flush_r;
  assign o_seq   = seq_r;
  assign o_irq   = irq_r;

`ifndef SYNTHESIS
  // Requests only out of reset
  a_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_req);

  // A refused push changes nothing
  a_push_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_error |-> !o_push);

  // Interrupt follows its sources
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
`endif

endmodule
