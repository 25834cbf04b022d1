// Frame builder, PHR and PSDU symbols

module al_frame_builder
  import al_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input logic              i_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    // The builder reads only the PHR, PSDU and header fields of the context
    input desc_t             i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [SEQ_W-1:0] i_seq,

    // Response block values, held while the response is built
    input logic        [    TIME_W-1:0] i_poll_time,
    input logic        [    TIME_W-1:0] i_t_r,
    input logic signed [POLL_CFO_W-1:0] i_poll_cfo,

    output logic                     o_buf_rd_en,
    output logic                     o_buf_rd_sel,
    output logic      [TXBUF_AW-1:0] o_buf_rd_addr,
    input  logic      [        31:0] i_buf_rd_data,
    output sym_beat_t                o_sym,
    output logic                     o_valid,
    input  logic                     i_ready
);

  localparam int ACC_W = 14;
  localparam int ACC_CNT_W = 4;
  localparam int BLOCK_CNT_W = 6;
  localparam int PHR_CNT_W = 2;
  localparam int WORD_Q_DEPTH = 2;
  localparam int WORD_Q_CNT_W = 2;
  localparam logic [15:0] CRC_POLY_REFLECTED = 16'h8408;

  typedef logic [ACC_CNT_W-1:0] acc_cnt_t;
  typedef logic [PHR_SYMBOLS-1:0][RS_SYM_W-1:0] phr_syms_t;
  typedef logic [PSDU_LEN_W-1:0] len_t;
  localparam acc_cnt_t ACC_SYMBOL = acc_cnt_t'(RS_SYM_W);
  localparam acc_cnt_t ACC_BYTE = acc_cnt_t'(8);
  localparam acc_cnt_t ACC_ROOM = acc_cnt_t'(ACC_W - 8);
  localparam acc_cnt_t ACC_FULL = acc_cnt_t'(ACC_W);
  localparam len_t LEN_ONE = len_t'(1);
  localparam len_t LEN_FCS = len_t'(FCS_BYTES);
  localparam len_t LEN_HDR_FCS = len_t'(AUTO_HDR_BYTES + FCS_BYTES);
  localparam logic [BLOCK_CNT_W-1:0] BLOCK_LAST = BLOCK_CNT_W'(unsigned'(RS_K - 1));
  localparam logic [PHR_CNT_W-1:0] PHR_LAST = PHR_CNT_W'(unsigned'(PHR_SYMBOLS - 1));
  localparam logic [WORD_Q_CNT_W:0] WORD_Q_FULL = (WORD_Q_CNT_W + 1)'(unsigned'(WORD_Q_DEPTH));
  localparam logic [TXBUF_AW:0] WORDS_MAX = (TXBUF_AW + 1)'(unsigned'(TXBUF_WORDS));
  localparam int BLOCK_W = RESPONSE_BLOCK_BYTES * 8;
  localparam int BLOCK_CNT_BYTES_W = $clog2(RESPONSE_BLOCK_BYTES + 1);
  localparam logic [BLOCK_CNT_BYTES_W-1:0] BLOCK_BYTES = BLOCK_CNT_BYTES_W'(unsigned'(RESPONSE_BLOCK_BYTES));

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PHR,
    ST_PAYLOAD
  } state_e;

  typedef enum logic [2:0] {
    BYTE_HDR_TAG_LO,
    BYTE_HDR_TAG_HI,
    BYTE_HDR_SEQ,
    BYTE_DATA,
    BYTE_FCS_LO,
    BYTE_FCS_HI,
    BYTE_END
  } byte_sel_e;

  // Advance CRC-16/KERMIT by one byte, LSB first
  function automatic logic [15:0] crc_byte(logic [15:0] crc, logic [7:0] data);
    logic [15:0] c;
    c = crc ^ {8'h00, data};
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ CRC_POLY_REFLECTED) : (c >> 1);
    return c;
  endfunction

  state_e state_r;
  state_e state_nxt;
  logic [PHR_CNT_W-1:0] phr_cnt_r;
  logic [PHR_CNT_W-1:0] phr_cnt_nxt;
  logic [BLOCK_CNT_W-1:0] block_cnt_r;
  logic [BLOCK_CNT_W-1:0] block_cnt_nxt;

  // Byte stream
  byte_sel_e byte_sel_r;
  byte_sel_e byte_sel_nxt;
  logic [PSDU_LEN_W-1:0] data_left_r;
  logic [PSDU_LEN_W-1:0] data_left_nxt;
  logic [1:0] byte_lane_r;
  logic [1:0] byte_lane_nxt;
  logic [15:0] crc_r;
  logic [15:0] crc_nxt;

  // TX buffer reads and word queue
  logic [TXBUF_AW:0] words_left_r;
  logic [TXBUF_AW:0] words_left_nxt;
  logic [TXBUF_AW-1:0] rd_addr_r;
  logic [TXBUF_AW-1:0] rd_addr_nxt;
  logic rd_pend_r;
  logic [WORD_Q_DEPTH-1:0][31:0] word_q_r;
  logic [WORD_Q_DEPTH-1:0][31:0] word_q_nxt;
  logic [WORD_Q_CNT_W-1:0] word_q_cnt_r;
  logic [WORD_Q_CNT_W-1:0] word_q_cnt_nxt;

  // Bit accumulator
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_nxt;
  acc_cnt_t acc_cnt_r;
  acc_cnt_t acc_cnt_nxt;

  // Response block, shifted out a byte at a time once its offset is reached
  logic [BLOCK_W-1:0] block_r;
  logic [BLOCK_W-1:0] block_nxt;
  logic [PSDU_LEN_W-1:0] block_wait_r;
  logic [PSDU_LEN_W-1:0] block_wait_nxt;
  logic [BLOCK_CNT_BYTES_W-1:0] block_left_r;
  logic [BLOCK_CNT_BYTES_W-1:0] block_left_nxt;
  logic block_on;
  logic signed [RESPONSE_CFO_W-1:0] block_cfo;

  sym_beat_t out_r;
  sym_beat_t out_nxt;
  logic out_valid_r;
  logic out_valid_nxt;

  logic out_load;
  logic [TXBUF_AW:0] word_count;
  phr_syms_t phr_syms;
  logic [PSDU_LEN_W-1:0] start_data_bytes;
  logic rd_issue;
  logic [7:0] cur_byte;
  logic cur_valid;
  logic bytes_done;
  logic emit;
  logic emit_last;
  acc_cnt_t kept_cnt;
  logic [ACC_W-1:0] kept_bits;
  logic take_byte;
  logic word_pop;

  assign out_load = !out_valid_r || i_ready;

  // Round the buffer bytes up to words in one more bit, because 1021 bytes fill all 256 words
  assign word_count = (TXBUF_AW + 1)'(start_data_bytes[PSDU_LEN_W-1:2])
      + (TXBUF_AW + 1)'(start_data_bytes[1:0] != 2'b00);

  // Substitute the block for buffer bytes from its offset on
  assign block_on = (block_wait_r == '0) && (block_left_r != '0);
  assign block_cfo = RESPONSE_CFO_W'(i_poll_cfo);

  // Pack the PHR fields
  assign phr_syms = phr_syms_t'({
    7'd0, i_ctx.sts_segments, i_ctx.sts_mode, i_ctx.burst_mode, i_ctx.sym_len, i_ctx.psdu_len
  });

  assign start_data_bytes = i_ctx.auto_hdr ?
      (i_ctx.psdu_len - LEN_HDR_FCS) :
      (i_ctx.psdu_len - LEN_FCS);

  // Prefetch one word ahead of the one being unpacked
  assign rd_issue = (words_left_r != '0) &&
      ({1'b0, word_q_cnt_r} + {2'b0, rd_pend_r} < WORD_Q_FULL);
  assign o_buf_rd_en = rd_issue;
  assign o_buf_rd_sel = i_ctx.buffer;
  assign o_buf_rd_addr = rd_addr_r;

  // Select the next PSDU byte
  always_comb begin
    cur_valid = 1'b1;
    case (byte_sel_r)
      BYTE_HDR_TAG_LO: cur_byte = i_ctx.tag_id[7:0];
      BYTE_HDR_TAG_HI: cur_byte = i_ctx.tag_id[15:8];
      BYTE_HDR_SEQ: cur_byte = i_seq;
      BYTE_DATA: begin
        cur_byte  = block_on ? block_r[7:0] : word_q_r[0][{byte_lane_r, 3'b000}+:8];
        cur_valid = (word_q_cnt_r != '0);
      end
      BYTE_FCS_LO: cur_byte = crc_r[7:0];
      BYTE_FCS_HI: cur_byte = crc_r[15:8];
      BYTE_END: begin
        cur_byte  = '0;
        cur_valid = 1'b0;
      end
      default: begin
        cur_byte  = '0;
        cur_valid = 1'b0;
      end
    endcase
  end

  // Emit a payload symbol once six bits are in, or the padded rest at the end
  assign bytes_done = (byte_sel_r == BYTE_END);
  assign emit = (state_r == ST_PAYLOAD) && out_load &&
      ((acc_cnt_r >= ACC_SYMBOL) || (bytes_done && acc_cnt_r != '0));
  assign emit_last = bytes_done && (acc_cnt_r <= ACC_SYMBOL);
  assign kept_cnt = !emit ? acc_cnt_r : (acc_cnt_r > ACC_SYMBOL) ? acc_cnt_r - ACC_SYMBOL : '0;
  assign kept_bits = emit ? (acc_r >> RS_SYM_W) : acc_r;
  assign take_byte = cur_valid && (state_r != ST_IDLE) && (kept_cnt <= ACC_ROOM);
  assign word_pop = take_byte && (byte_sel_r == BYTE_DATA) &&
      (byte_lane_r == 2'd3 || data_left_r == LEN_ONE);

  always_comb begin
    state_nxt = state_r;
    phr_cnt_nxt = phr_cnt_r;
    block_cnt_nxt = block_cnt_r;
    byte_sel_nxt = byte_sel_r;
    data_left_nxt = data_left_r;
    byte_lane_nxt = byte_lane_r;
    crc_nxt = crc_r;
    words_left_nxt = words_left_r;
    rd_addr_nxt = rd_addr_r;
    word_q_nxt = word_q_r;
    word_q_cnt_nxt = word_q_cnt_r;
    acc_nxt = kept_bits;
    acc_cnt_nxt = kept_cnt;
    out_nxt = out_r;
    out_valid_nxt = out_valid_r && !i_ready;
    block_nxt = block_r;
    block_wait_nxt = block_wait_r;
    block_left_nxt = block_left_r;

    // Send the four PHR symbols as one block
    if (state_r == ST_PHR && out_load) begin
      out_nxt.phr = 1'b1;
      out_nxt.data = phr_syms[phr_cnt_r];
      out_nxt.block_last = (phr_cnt_r == PHR_LAST);
      out_nxt.section_last = (phr_cnt_r == PHR_LAST);
      out_valid_nxt = 1'b1;
      phr_cnt_nxt = phr_cnt_r + 1'b1;
      if (phr_cnt_r == PHR_LAST) begin
        state_nxt = (i_ctx.psdu_len == '0) ? ST_IDLE : ST_PAYLOAD;
      end
    end

    // Send payload symbols in blocks of 55
    if (emit) begin
      out_nxt.phr = 1'b0;
      out_nxt.data = acc_r[RS_SYM_W-1:0];
      out_nxt.block_last = emit_last || (block_cnt_r == BLOCK_LAST);
      out_nxt.section_last = emit_last;
      out_valid_nxt = 1'b1;
      block_cnt_nxt = (block_cnt_r == BLOCK_LAST) ? '0 : block_cnt_r + 1'b1;
      if (emit_last) state_nxt = ST_IDLE;
    end

    // Append a byte behind the kept bits and fold it into the FCS
    if (take_byte) begin
      acc_nxt = kept_bits | (ACC_W'(cur_byte) << kept_cnt);
      acc_cnt_nxt = kept_cnt + ACC_BYTE;
      case (byte_sel_r)
        BYTE_HDR_TAG_LO: byte_sel_nxt = BYTE_HDR_TAG_HI;
        BYTE_HDR_TAG_HI: byte_sel_nxt = BYTE_HDR_SEQ;
        BYTE_HDR_SEQ: byte_sel_nxt = (data_left_r == '0) ? BYTE_FCS_LO : BYTE_DATA;
        BYTE_DATA: byte_sel_nxt = (data_left_r == LEN_ONE) ? BYTE_FCS_LO : BYTE_DATA;
        BYTE_FCS_LO: byte_sel_nxt = BYTE_FCS_HI;
        BYTE_FCS_HI: byte_sel_nxt = BYTE_END;
        BYTE_END: byte_sel_nxt = BYTE_END;
        default: byte_sel_nxt = BYTE_END;
      endcase
      if (byte_sel_r != BYTE_FCS_LO && byte_sel_r != BYTE_FCS_HI)
        crc_nxt = crc_byte(crc_r, cur_byte);
      if (byte_sel_r == BYTE_DATA) begin
        data_left_nxt = data_left_r - 1'b1;
        byte_lane_nxt = byte_lane_r + 2'd1;
      end

      // Count PSDU bytes to the block, then step through it
      if (block_wait_r != '0) begin
        block_wait_nxt = block_wait_r - 1'b1;
      end else if (block_left_r != '0) begin
        block_left_nxt = block_left_r - 1'b1;
        block_nxt = block_r >> 8;
      end
    end

    // Read each buffer word once
    if (rd_issue) begin
      words_left_nxt = words_left_r - 1'b1;
      rd_addr_nxt = rd_addr_r + 1'b1;
    end

    // Queue the returning word behind the one being unpacked
    if (word_pop) begin
      word_q_nxt[0]  = word_q_r[1];
      word_q_cnt_nxt = word_q_cnt_r - 1'b1;
    end
    if (rd_pend_r) begin
      if (word_q_cnt_nxt == '0) word_q_nxt[0] = i_buf_rd_data;
      else word_q_nxt[1] = i_buf_rd_data;
      word_q_cnt_nxt = word_q_cnt_nxt + 1'b1;
    end

    // Start a frame with the PHR
    if (i_start) begin
      state_nxt = ST_PHR;
      phr_cnt_nxt = '0;
      block_cnt_nxt = '0;
      crc_nxt = '0;
      acc_cnt_nxt = '0;
      byte_lane_nxt = '0;
      word_q_cnt_nxt = '0;
      rd_addr_nxt = '0;
      acc_nxt = '0;
      data_left_nxt = start_data_bytes;
      block_nxt = {block_cfo, i_t_r, i_poll_time};
      block_wait_nxt = i_ctx.resp_offset;
      block_left_nxt = i_ctx.resp_enable ? BLOCK_BYTES : '0;
      words_left_nxt = word_count;
      if (i_ctx.psdu_len == '0) begin
        words_left_nxt = '0;
        byte_sel_nxt   = BYTE_END;
      end else if (i_ctx.auto_hdr) byte_sel_nxt = BYTE_HDR_TAG_LO;
      else if (start_data_bytes == '0) byte_sel_nxt = BYTE_FCS_LO;
      else byte_sel_nxt = BYTE_DATA;
    end

    if (i_abort) begin
      state_nxt = ST_IDLE;
      byte_sel_nxt = BYTE_END;
      words_left_nxt = '0;
      word_q_cnt_nxt = '0;
      acc_cnt_nxt = '0;
      out_valid_nxt = 1'b0;
      block_left_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      phr_cnt_r <= '0;
      block_cnt_r <= '0;
      byte_sel_r <= BYTE_END;
      data_left_r <= '0;
      byte_lane_r <= '0;
      words_left_r <= '0;
      rd_addr_r <= '0;
      rd_pend_r <= 1'b0;
      word_q_cnt_r <= '0;
      acc_cnt_r <= '0;
      out_valid_r <= 1'b0;
      block_wait_r <= '0;
      block_left_r <= '0;
    end else begin
      state_r <= state_nxt;
      phr_cnt_r <= phr_cnt_nxt;
      block_cnt_r <= block_cnt_nxt;
      byte_sel_r <= byte_sel_nxt;
      data_left_r <= data_left_nxt;
      byte_lane_r <= byte_lane_nxt;
      words_left_r <= words_left_nxt;
      rd_addr_r <= rd_addr_nxt;
      rd_pend_r <= rd_issue && !i_abort && !i_start;
      word_q_cnt_r <= word_q_cnt_nxt;
      acc_cnt_r <= acc_cnt_nxt;
      out_valid_r <= out_valid_nxt;
      block_wait_r <= block_wait_nxt;
      block_left_r <= block_left_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_r <= crc_nxt;
    word_q_r <= word_q_nxt;
    acc_r <= acc_nxt;
    out_r <= out_nxt;
    block_r <= block_nxt;
  end

  assign o_sym   = out_r;
  assign o_valid = out_valid_r;

`ifndef SYNTHESIS
  // Handshake rules
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_valid && !i_ready |=> o_valid && $stable(
      o_sym
  ));

  // Word queue and accumulator bounds
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {1'b0, word_q_cnt_r} + {2'b0, rd_pend_r} <= WORD_Q_FULL);
  a_queue_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_pop |-> word_q_cnt_r != '0);
  a_acc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_cnt_r <= ACC_FULL);
  a_psdu_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_ctx.psdu_len != '0 |-> i_ctx.psdu_len >= (i_ctx.auto_hdr ? LEN_HDR_FCS : LEN_FCS));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  // The block replaces buffer bytes only, and ends before the FCS
  a_block_in_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_byte && block_on |-> byte_sel_r == BYTE_DATA);
  a_block_before_fcs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_byte && byte_sel_r == BYTE_FCS_LO |-> block_left_r == '0);
  a_block_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_ctx.resp_enable |-> i_ctx.timing == TIMING_RESPONSE
    && 32'(i_ctx.resp_offset) + 32'(RESPONSE_BLOCK_BYTES + FCS_BYTES) <= 32'(i_ctx.psdu_len));

  a_reads_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> words_left_r <= WORDS_MAX);
`endif

endmodule
