// Receiver deframer

module al_rx_deframe
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_rs_pkg::*;
#(
    localparam int DATA_SYMBOLS_W    = 11,
    localparam int CORRECTIONS_W     = 7,
    localparam int PHR_CORRECTIONS_W = 3,
    localparam int WORD_W            = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Frame start with its configuration
    input  logic        i_start,
    input  sym_len_e    i_sym_len,
    input  burst_mode_e i_burst_mode,
    input  logic        i_buffer,
    output logic        o_idle,

    // Poll filter of the window, held from its start to its end
    input logic                  i_poll_enable,
    input logic [PSDU_LEN_W-1:0] i_poll_offset,
    input logic [    POLL_W-1:0] i_poll_value,
    input logic [    POLL_W-1:0] i_poll_mask,

    // Viterbi sections
    output logic                         o_vit_start,
    output logic [RX_SECTION_BITS_W-1:0] o_vit_bits,
    input  logic                         i_vit_idle,

    // Viterbi symbols to the RS decoder, with block ends set here
    input  logic    i_vit_sym_valid,
    output logic    o_vit_sym_ready,
    input  rx_sym_t i_vit_sym,
    output logic    o_rs_sym_valid,
    input  logic    i_rs_sym_ready,
    output rx_sym_t o_rs_sym,

    // RS block commands
    output logic     o_rs_cmd_valid,
    input  logic     i_rs_cmd_ready,
    output block_k_t o_rs_cmd_k,

    // Corrected data symbols
    input  logic       i_data_valid,
    output logic       o_data_ready,
    input  rx_sym_t    i_data,
    input  rs_status_t i_data_status,

    // PHR event
    output logic                         o_phr_valid,
    output logic                         o_phr_ok,
    output logic [       PSDU_LEN_W-1:0] o_phr_psdu_len,
    output logic [RX_SECTION_BITS_W-1:0] o_phr_payload_bits,
    output logic [PHR_CORRECTIONS_W-1:0] o_phr_corrections,

    // Frame event
    output logic                     o_done_valid,
    output logic                     o_done_crc_ok,
    output logic                     o_done_block_fail,
    output logic [CORRECTIONS_W-1:0] o_done_corrections,
    output logic [   PSDU_LEN_W-1:0] o_done_bytes,
    output logic                     o_done_poll,

    // RX buffer write port
    output logic                o_wr_en,
    output logic                o_wr_buffer,
    output logic [RXBUF_AW-1:0] o_wr_addr,
    output logic [  WORD_W-1:0] o_wr_data
);

  localparam int BYTE_W = 8;
  localparam int BYTE_LANE_W = $clog2(WORD_W / BYTE_W);
  localparam int ACC_W = BYTE_W - 1 + RS_SYM_W;
  localparam int ACC_COUNT_W = $clog2(ACC_W + 1);
  localparam int BLOCKS_W = 5;
  localparam int CHECK_STEPS = 4;
  localparam int CHECK_STEP_W = $clog2(CHECK_STEPS);
  localparam int CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY_REFLECTED = 16'h8408;
  localparam int POLL_LANE_W = $clog2(POLL_BYTES);
  localparam int POLL_SPAN_W = PSDU_LEN_W + 1;

  // Reciprocals for ceil(8P/6) = floor((4P+2)/3) and ceil(D/55), exact over every PSDU length
  localparam int RECIP_3 = 43691;
  localparam int RECIP_3_SHIFT = 17;
  localparam int RECIP_3_W = 16;
  localparam int RECIP_55 = 1192;
  localparam int RECIP_55_SHIFT = 16;
  localparam int RECIP_55_W = 11;
  localparam int THIRD_IN_W = PSDU_LEN_W + 2;
  localparam int THIRD_PRODUCT_W = THIRD_IN_W + RECIP_3_W;
  localparam int BLOCKS_PRODUCT_W = DATA_SYMBOLS_W + RECIP_55_W;

  // PHR fields
  localparam int PHR_LEN_LSB = 0;
  localparam int PHR_RATE_LSB = 10;
  localparam int PHR_BURST_BIT = 12;
  localparam int PHR_STS_LSB = 13;
  localparam int PHR_ZERO_LSB = 17;
  localparam int PHR_ZERO_W = PHR_BITS - PHR_ZERO_LSB;

  typedef logic [DATA_SYMBOLS_W-1:0] data_count_t;
  typedef logic [BLOCKS_W-1:0] block_count_t;
  typedef logic [RX_SECTION_BITS_W-1:0] section_bits_t;
  typedef logic [CORRECTIONS_W-1:0] corrections_t;
  typedef logic [PSDU_LEN_W-1:0] byte_count_t;
  typedef logic [ACC_COUNT_W-1:0] acc_count_t;
  typedef logic [CHECK_STEP_W-1:0] check_step_t;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_PHR,
    STATE_CHECK,
    STATE_PAYLOAD
  } state_e;

  localparam data_count_t BLOCK_K_MAX = data_count_t'(RS_K);
  localparam data_count_t PHR_DATA_SYMBOLS = data_count_t'(PHR_SYMBOLS);
  localparam pos_t PARITY_LAST = pos_t'(RS_PARITY - 1);
  localparam section_bits_t PHR_SECTION_BITS = section_bits_t'(PHR_CODED_BITS);
  localparam byte_count_t FCS_MIN_BYTES = byte_count_t'(FCS_BYTES);

  // CRC-16/KERMIT step of one byte, LSB first
  function automatic logic [CRC_W-1:0] crc_byte(logic [CRC_W-1:0] crc, logic [BYTE_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc ^ CRC_W'(data);
    for (int i = 0; i < BYTE_W; i++) begin
      value = value[0] ? ((value >> 1) ^ CRC_POLY_REFLECTED) : (value >> 1);
    end
    return value;
  endfunction

  // Smaller of a count and a full block
  function automatic data_count_t block_k(data_count_t left);
    return (left > BLOCK_K_MAX) ? BLOCK_K_MAX : left;
  endfunction

  state_e state_r;
  state_e state_nxt;

  // Frame configuration
  sym_len_e sym_len_r;
  burst_mode_e burst_mode_r;
  logic buffer_r;

  // Viterbi section request
  logic vit_pending_r;
  logic vit_pending_nxt;
  section_bits_t section_bits_r;
  section_bits_t section_bits_nxt;

  // Block bookkeeping on the three streams
  data_count_t cmd_left_r;
  data_count_t cmd_left_nxt;
  data_count_t link_left_r;
  data_count_t link_left_nxt;
  pos_t link_pos_r;
  pos_t link_pos_nxt;
  data_count_t data_left_r;
  data_count_t data_left_nxt;

  // PHR and its check
  logic [PHR_BITS-1:0] phr_word_r;
  logic [PHR_BITS-1:0] phr_word_nxt;
  logic phr_fail_r;
  logic phr_fail_nxt;
  check_step_t check_step_r;
  check_step_t check_step_nxt;
  logic fields_ok_r;
  logic fields_ok_nxt;
  data_count_t data_symbols_r;
  data_count_t data_symbols_nxt;
  block_count_t blocks_r;
  block_count_t blocks_nxt;
  section_bits_t payload_bits_r;
  section_bits_t payload_bits_nxt;

  // Symbol to byte unpacking
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_nxt;
  acc_count_t acc_count_r;
  acc_count_t acc_count_nxt;
  logic byte_valid_r;
  logic byte_valid_nxt;
  logic [BYTE_W-1:0] byte_r;
  logic [BYTE_W-1:0] byte_nxt;
  logic byte_final_r;
  logic byte_final_nxt;

  // Words, CRC and outcome
  byte_count_t byte_count_r;
  byte_count_t byte_count_nxt;
  logic [WORD_W-1:0] word_r;
  logic [WORD_W-1:0] word_nxt;
  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  logic wr_en_r;
  logic wr_en_nxt;
  logic [RXBUF_AW-1:0] wr_addr_r;
  logic [RXBUF_AW-1:0] wr_addr_nxt;
  logic block_fail_r;
  logic block_fail_nxt;
  corrections_t corrections_r;
  corrections_t corrections_nxt;
  logic done_pending_r;
  logic done_pending_nxt;

  // Events
  logic phr_valid_r;
  logic phr_valid_nxt;
  logic phr_ok_r;
  logic phr_ok_nxt;
  section_bits_t phr_payload_bits_r;
  section_bits_t phr_payload_bits_nxt;
  logic [PHR_CORRECTIONS_W-1:0] phr_corrections_r;
  logic [PHR_CORRECTIONS_W-1:0] phr_corrections_nxt;
  logic done_valid_r;
  logic done_valid_nxt;
  logic done_crc_ok_r;
  logic done_crc_ok_nxt;

  // Poll filter, each step registered ahead of the frame's end
  logic [POLL_SPAN_W-1:0] poll_need_r;
  logic poll_fits_r;
  logic [PSDU_LEN_W-1:0] poll_distance;
  logic poll_take;
  logic [POLL_W-1:0] poll_bytes_r;
  logic poll_equal_r;
  logic poll_match_r;

  logic live;
  logic start_take;
  logic vit_start;
  logic link_fire;
  logic link_last;
  pos_t link_last_pos;
  data_count_t link_k;
  logic cmd_fire;
  logic data_fire;
  logic data_final;
  logic [ACC_W-1:0] acc_joined;
  acc_count_t acc_total;
  logic [BYTE_LANE_W-1:0] lane;
  logic [THIRD_IN_W-1:0] third_in;
  logic [THIRD_PRODUCT_W-1:0] third_product;
  logic [BLOCKS_PRODUCT_W-1:0] blocks_product;
  data_count_t coded_symbols;
  logic rate_match;
  logic rate_supported;
  logic rate_ok;
  logic burst_ok;
  logic sts_ok;
  logic reserved_ok;
  logic payload_follows;
  logic empty_psdu;
  logic fcs_ok;

  // Handshakes
  assign live = i_rst_n && !i_abort;
  assign start_take = i_start && (state_r == STATE_IDLE) && !i_abort;
  assign vit_start = vit_pending_r && i_vit_idle && live;
  assign cmd_fire = o_rs_cmd_valid && i_rs_cmd_ready && !i_abort;
  assign link_fire = i_vit_sym_valid && i_rs_sym_ready && !i_abort;
  assign data_fire = i_data_valid && o_data_ready && !i_abort;
  assign data_final = (data_left_r == data_count_t'(1));

  // Mark the last symbol of each RS block on the way through
  assign link_k = block_k(link_left_r);
  assign link_last_pos = pos_t'(link_k) + PARITY_LAST;
  assign link_last = (link_pos_r == link_last_pos);

  assign o_rs_sym_valid = i_vit_sym_valid;
  assign o_rs_sym.data = i_vit_sym.data;
  assign o_rs_sym.last = link_last;
  assign o_vit_sym_ready = i_rs_sym_ready;

  assign o_rs_cmd_valid = i_rst_n && (cmd_left_r != '0);
  assign o_rs_cmd_k = block_k_t'(block_k(cmd_left_r));

  assign o_data_ready = (state_r == STATE_PHR) || (state_r == STATE_PAYLOAD);

  // Append a symbol above the bits held
  assign acc_joined = acc_r | (ACC_W'(i_data.data) << acc_count_r);
  assign acc_total = acc_count_r + acc_count_t'(RS_SYM_W);

  assign lane = byte_count_r[BYTE_LANE_W-1:0];

  // Data symbols, blocks and section length of the announced PSDU
  assign third_in = {phr_word_r[PHR_LEN_LSB+:PSDU_LEN_W], 2'b10};
  assign third_product = THIRD_PRODUCT_W'(third_in) * THIRD_PRODUCT_W'(RECIP_3);
  assign blocks_product = (BLOCKS_PRODUCT_W'(data_symbols_r) + BLOCKS_PRODUCT_W'(RS_K - 1)) *
      BLOCKS_PRODUCT_W'(RECIP_55);
  assign coded_symbols = data_symbols_r + (data_count_t'(blocks_r) << 3);

  // Take only the configured rate, and only 512 or 128 chips
  assign rate_match = (phr_word_r[PHR_RATE_LSB+:2] == sym_len_r);
  assign rate_supported = (sym_len_r == SYM_512) || (sym_len_r == SYM_128);
  assign rate_ok = rate_match && rate_supported;

  // Take the configured burst mode, no STS and zero reserved bits
  assign burst_ok = (phr_word_r[PHR_BURST_BIT] == burst_mode_r);
  assign sts_ok = (phr_word_r[PHR_STS_LSB+:2] == STS_OFF);
  assign reserved_ok = (phr_word_r[PHR_ZERO_LSB+:PHR_ZERO_W] == '0);

  // Payload after an accepted PHR with a PSDU
  assign empty_psdu = (phr_word_r[PHR_LEN_LSB+:PSDU_LEN_W] == '0);
  assign payload_follows = fields_ok_r && !empty_psdu;

  // The CRC runs over the FCS as well, which leaves zero exactly when the FCS matches
  assign fcs_ok = (crc_r == '0) && (byte_count_r >= FCS_MIN_BYTES);

  always_comb begin
    state_nxt = state_r;
    vit_pending_nxt = vit_pending_r;
    section_bits_nxt = section_bits_r;
    cmd_left_nxt = cmd_left_r;
    link_left_nxt = link_left_r;
    link_pos_nxt = link_pos_r;
    data_left_nxt = data_left_r;
    phr_word_nxt = phr_word_r;
    phr_fail_nxt = phr_fail_r;
    check_step_nxt = check_step_r;
    fields_ok_nxt = fields_ok_r;
    data_symbols_nxt = data_symbols_r;
    blocks_nxt = blocks_r;
    payload_bits_nxt = payload_bits_r;
    acc_nxt = acc_r;
    acc_count_nxt = acc_count_r;
    byte_valid_nxt = 1'b0;
    byte_nxt = byte_r;
    byte_final_nxt = 1'b0;
    byte_count_nxt = byte_count_r;
    word_nxt = word_r;
    crc_nxt = crc_r;
    wr_en_nxt = 1'b0;
    wr_addr_nxt = wr_addr_r;
    block_fail_nxt = block_fail_r;
    corrections_nxt = corrections_r;
    done_pending_nxt = 1'b0;
    phr_valid_nxt = 1'b0;
    phr_ok_nxt = phr_ok_r;
    phr_payload_bits_nxt = phr_payload_bits_r;
    phr_corrections_nxt = phr_corrections_r;
    done_valid_nxt = 1'b0;
    done_crc_ok_nxt = done_crc_ok_r;

    // Take a frame, the PHR first
    if (start_take) begin
      state_nxt = STATE_PHR;
      vit_pending_nxt = 1'b1;
      section_bits_nxt = PHR_SECTION_BITS;
      cmd_left_nxt = PHR_DATA_SYMBOLS;
      link_left_nxt = PHR_DATA_SYMBOLS;
      link_pos_nxt = '0;
      data_left_nxt = PHR_DATA_SYMBOLS;
    end

    if (vit_start) vit_pending_nxt = 1'b0;

    // Count commands and the symbols of each block
    if (cmd_fire) cmd_left_nxt = cmd_left_r - block_k(cmd_left_r);
    if (link_fire) begin
      if (link_last) begin
        link_pos_nxt  = '0;
        link_left_nxt = link_left_r - link_k;
      end else begin
        link_pos_nxt = link_pos_r + 1'b1;
      end
    end

    // Collect the PHR, symbol 0 ending in the low bits
    if (data_fire && state_r == STATE_PHR) begin
      phr_word_nxt  = {i_data.data, phr_word_r[PHR_BITS-1:RS_SYM_W]};
      data_left_nxt = data_left_r - 1'b1;
      if (data_final) begin
        state_nxt = STATE_CHECK;
        check_step_nxt = '0;
        phr_fail_nxt = i_data_status.fail;
        phr_corrections_nxt = i_data_status.corrections;
      end
    end

    // Check the fields and size the payload, and stay busy in the cycle of the event
    if (state_r == STATE_CHECK && phr_valid_r) begin
      state_nxt = STATE_IDLE;
    end else if (state_r == STATE_CHECK) begin
      check_step_nxt = check_step_r + 1'b1;
      case (check_step_r)
        check_step_t'(0): begin
          fields_ok_nxt = !phr_fail_r && rate_ok && burst_ok && sts_ok && reserved_ok;
          data_symbols_nxt = data_count_t'(third_product >> RECIP_3_SHIFT);
        end
        check_step_t'(1): begin
          blocks_nxt = block_count_t'(blocks_product >> RECIP_55_SHIFT);
        end
        check_step_t'(2): begin
          payload_bits_nxt = section_bits_t'(RS_SYM_W) * (section_bits_t'(coded_symbols) + 1'b1);
        end
        default: begin
          phr_valid_nxt = 1'b1;
          phr_ok_nxt = fields_ok_r;
          phr_payload_bits_nxt = payload_follows ? payload_bits_r : '0;
          acc_nxt = '0;
          acc_count_nxt = '0;
          byte_count_nxt = '0;
          crc_nxt = '0;
          block_fail_nxt = 1'b0;
          corrections_nxt = corrections_t'(phr_corrections_r);
          if (fields_ok_r) state_nxt = STATE_PAYLOAD;

          // Start the payload section, or end a PHR-only frame at once
          if (payload_follows) begin
            vit_pending_nxt = 1'b1;
            section_bits_nxt = payload_bits_r;
            cmd_left_nxt = data_symbols_r;
            link_left_nxt = data_symbols_r;
            link_pos_nxt = '0;
            data_left_nxt = data_symbols_r;
          end else if (fields_ok_r) begin
            done_pending_nxt = 1'b1;
          end
        end
      endcase
    end

    // Unpack payload symbols into bytes, LSB first
    if (data_fire && state_r == STATE_PAYLOAD) begin
      data_left_nxt = data_left_r - 1'b1;
      if (acc_total >= acc_count_t'(BYTE_W)) begin
        byte_valid_nxt = 1'b1;
        byte_nxt = acc_joined[BYTE_W-1:0];
        acc_nxt = acc_joined >> BYTE_W;
        acc_count_nxt = acc_total - acc_count_t'(BYTE_W);
      end else begin
        acc_nxt = acc_joined;
        acc_count_nxt = acc_total;
      end

      // Drop the padding of the last symbol
      if (data_final) begin
        byte_final_nxt = 1'b1;
        acc_nxt = '0;
        acc_count_nxt = '0;
      end

      // Add up the outcome of each block
      if (i_data.last) begin
        corrections_nxt = corrections_r + corrections_t'(i_data_status.corrections);
        block_fail_nxt  = block_fail_r || i_data_status.fail;
      end
    end

    // Place each byte in its lane and write whole words
    if (byte_valid_r) begin
      if (lane == '0) begin
        word_nxt = WORD_W'(byte_r);
      end else begin
        word_nxt[BYTE_W*lane+:BYTE_W] = byte_r;
      end
      crc_nxt = crc_byte(crc_r, byte_r);
      byte_count_nxt = byte_count_r + 1'b1;
      wr_en_nxt = (lane == '1) || byte_final_r;
      wr_addr_nxt = RXBUF_AW'(byte_count_r >> BYTE_LANE_W);
      if (byte_final_r) done_pending_nxt = 1'b1;
    end

    // Report once the last word is written
    if (done_pending_r) begin
      done_valid_nxt  = 1'b1;
      done_crc_ok_nxt = empty_psdu || (fcs_ok && !block_fail_r);
    end
    if (done_valid_r) state_nxt = STATE_IDLE;

    if (i_abort) begin
      state_nxt = STATE_IDLE;
      vit_pending_nxt = 1'b0;
      cmd_left_nxt = '0;
      link_left_nxt = '0;
      link_pos_nxt = '0;
      data_left_nxt = '0;
      acc_count_nxt = '0;
      byte_valid_nxt = 1'b0;
      byte_final_nxt = 1'b0;
      wr_en_nxt = 1'b0;
      done_pending_nxt = 1'b0;
      phr_valid_nxt = 1'b0;
      done_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      vit_pending_r <= 1'b0;
      cmd_left_r <= '0;
      link_left_r <= '0;
      link_pos_r <= '0;
      data_left_r <= '0;
      check_step_r <= '0;
      acc_count_r <= '0;
      byte_valid_r <= 1'b0;
      byte_final_r <= 1'b0;
      byte_count_r <= '0;
      wr_en_r <= 1'b0;
      done_pending_r <= 1'b0;
      phr_valid_r <= 1'b0;
      done_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      vit_pending_r <= vit_pending_nxt;
      cmd_left_r <= cmd_left_nxt;
      link_left_r <= link_left_nxt;
      link_pos_r <= link_pos_nxt;
      data_left_r <= data_left_nxt;
      check_step_r <= check_step_nxt;
      acc_count_r <= acc_count_nxt;
      byte_valid_r <= byte_valid_nxt;
      byte_final_r <= byte_final_nxt;
      byte_count_r <= byte_count_nxt;
      wr_en_r <= wr_en_nxt;
      done_pending_r <= done_pending_nxt;
      phr_valid_r <= phr_valid_nxt;
      done_valid_r <= done_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_take) begin
      sym_len_r <= i_sym_len;
      burst_mode_r <= i_burst_mode;
      buffer_r <= i_buffer;
    end
    section_bits_r <= section_bits_nxt;
    phr_word_r <= phr_word_nxt;
    phr_fail_r <= phr_fail_nxt;
    fields_ok_r <= fields_ok_nxt;
    data_symbols_r <= data_symbols_nxt;
    blocks_r <= blocks_nxt;
    payload_bits_r <= payload_bits_nxt;
    acc_r <= acc_nxt;
    byte_r <= byte_nxt;
    word_r <= word_nxt;
    crc_r <= crc_nxt;
    wr_addr_r <= wr_addr_nxt;
    block_fail_r <= block_fail_nxt;
    corrections_r <= corrections_nxt;
    phr_ok_r <= phr_ok_nxt;
    phr_payload_bits_r <= phr_payload_bits_nxt;
    phr_corrections_r <= phr_corrections_nxt;
    done_crc_ok_r <= done_crc_ok_nxt;
  end

  // Capture the filter's four bytes as they pass
  // Distances wrap past 1023, but such an offset never fits before the FCS, so a stray capture
  // is never compared.
  assign poll_distance = byte_count_r - i_poll_offset;
  assign poll_take = byte_valid_r && poll_distance[PSDU_LEN_W-1:POLL_LANE_W] == '0;

  always_ff @(posedge i_clk) begin
    if (poll_take) begin
      poll_bytes_r[BYTE_W*poll_distance[POLL_LANE_W-1:0]+:BYTE_W] <= byte_r;
    end
  end

  // Place the bytes before the FCS, compare, and qualify
  always_ff @(posedge i_clk) begin
    poll_need_r  <= POLL_SPAN_W'(i_poll_offset) + POLL_SPAN_W'(POLL_BYTES + FCS_BYTES);
    poll_fits_r  <= poll_need_r <= POLL_SPAN_W'(phr_word_r[PHR_LEN_LSB+:PSDU_LEN_W]);
    poll_equal_r <= ((poll_bytes_r ^ i_poll_value) & i_poll_mask) == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poll_match_r <= 1'b0;
    end else begin
      poll_match_r <= i_poll_enable && poll_fits_r && poll_equal_r;
    end
  end

  assign o_idle = (state_r == STATE_IDLE);
  assign o_vit_start = vit_start;
  assign o_vit_bits = section_bits_r;

  // Events and writes in the cycle of an abort are void
  assign o_phr_valid = phr_valid_r && live;
  assign o_phr_ok = phr_ok_r;
  assign o_phr_psdu_len = phr_word_r[PHR_LEN_LSB+:PSDU_LEN_W];
  assign o_phr_payload_bits = phr_payload_bits_r;
  assign o_phr_corrections = phr_corrections_r;

  assign o_done_valid = done_valid_r && live;
  assign o_done_crc_ok = done_crc_ok_r;
  assign o_done_block_fail = block_fail_r;
  assign o_done_corrections = corrections_r;
  assign o_done_bytes = byte_count_r;
  assign o_done_poll = poll_match_r;

  assign o_wr_en = wr_en_r && live;
  assign o_wr_buffer = buffer_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = word_r;

`ifndef SYNTHESIS
  // Handshake rules
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_rs_cmd_valid && !i_rs_cmd_ready |=> o_rs_cmd_valid && $stable(
      o_rs_cmd_k
  ));
  a_link_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_rs_sym_valid && !i_rs_sym_ready |=> o_rs_sym_valid && $stable(
      o_rs_sym
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_rs_cmd_valid && !o_wr_en && !o_phr_valid && !o_done_valid && !o_vit_start);

  // Streams only inside a frame
  a_data_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_data_valid |-> state_r == STATE_PHR || state_r == STATE_PAYLOAD);
  a_link_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    link_fire |-> link_left_r != '0);
  a_data_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) data_fire |-> data_left_r != '0);

  // Block ends agree on every stream
  a_section_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    link_fire |-> i_vit_sym.last == (link_last && link_left_r == link_k));
  a_data_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    data_fire && data_final |-> i_data.last);
  a_link_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_pos_r <= link_last_pos);

  // Events and writes
  a_busy_on_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phr_valid_r || done_valid_r |-> !o_idle);
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(phr_valid_r && done_valid_r));
  a_write_in_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en_r |-> state_r == STATE_PAYLOAD);
  a_write_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    byte_valid_r |-> int'(byte_count_r) < int'(phr_word_r[PHR_LEN_LSB+:PSDU_LEN_W]));
  a_done_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_valid_r |-> byte_count_r == phr_word_r[PHR_LEN_LSB+:PSDU_LEN_W]);
  a_final_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    data_fire && data_final && state_r == STATE_PAYLOAD |-> acc_total >= acc_count_t'(BYTE_W));
  a_accumulator_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_count_r < acc_count_t'(BYTE_W));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vit_start |-> i_vit_idle && vit_pending_r);
  // Lanes of the filter taken in this frame, and captures of the last three cycles
  logic [POLL_BYTES-1:0] poll_lanes_r;
  logic [2:0] poll_recent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_take) begin
      poll_lanes_r <= '0;
    end else if (poll_take) begin
      poll_lanes_r[poll_distance[POLL_LANE_W-1:0]] <= 1'b1;
    end
    poll_recent_r <= {poll_recent_r[1:0], poll_take && i_rst_n};
  end

  // A match reports four bytes of this frame, compared before its end
  a_poll_bytes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_valid_r && poll_match_r |-> poll_lanes_r == '1 && poll_fits_r);
  a_poll_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_valid_r && poll_fits_r |-> poll_recent_r == '0 && !poll_take);

  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> o_idle && !o_rs_cmd_valid && !wr_en_r && !phr_valid_r && !done_valid_r);
`endif

endmodule
