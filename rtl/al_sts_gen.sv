// STS generator

module al_sts_gen
  import al_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_abort,
    input  logic  [     STS_KEY_W-1:0] i_key,
    input  logic  [      STS_IV_W-1:0] i_iv,
    input  logic  [STS_SEG_CODE_W-1:0] i_segments,
    output chip_t [               3:0] o_chips,
    output logic                       o_valid,
    output logic                       o_last,
    input  logic                       i_ready
);

  localparam int CHIPS_PER_WORD = 4;
  localparam int GAP_WORDS = STS_GAP_CHIPS / CHIPS_PER_WORD;
  localparam int BLOCKS_PER_SEGMENT = STS_POSITIONS / AES_BLOCK_W;
  localparam int MAX_SEGMENTS = 4;
  localparam int GAP_W = $clog2(GAP_WORDS);
  localparam int PULSE_W = $clog2(STS_POSITIONS);
  localparam int BIT_W = $clog2(AES_BLOCK_W);
  localparam int SEGMENT_W = $clog2(MAX_SEGMENTS);
  localparam int BLOCK_COUNT_W = $clog2(MAX_SEGMENTS * BLOCKS_PER_SEGMENT) + 1;
  localparam logic [GAP_W-1:0] LAST_GAP_WORD = GAP_W'(GAP_WORDS - 1);
  localparam logic [PULSE_W-1:0] LAST_PULSE = PULSE_W'(STS_POSITIONS - 1);
  localparam logic [BIT_W-1:0] LAST_BIT = BIT_W'(AES_BLOCK_W - 1);
  localparam int SEGMENT_BLOCKS_SHIFT = $clog2(BLOCKS_PER_SEGMENT);

  // Leading gap, pulse positions of a segment, gap after a segment
  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_LEAD   = 2'd1,
    ST_PULSES = 2'd2,
    ST_GAP    = 2'd3
  } state_e;

  state_e                     state_r;
  state_e                     state_nxt;
  logic   [        GAP_W-1:0] gap_word_r;
  logic   [        GAP_W-1:0] gap_word_nxt;
  logic   [      PULSE_W-1:0] pulse_r;
  logic   [      PULSE_W-1:0] pulse_nxt;
  logic                       zero_word_r;
  logic                       zero_word_nxt;
  logic   [    SEGMENT_W-1:0] segment_r;
  logic   [    SEGMENT_W-1:0] segment_nxt;
  logic   [    SEGMENT_W-1:0] last_segment_r;
  logic   [    SEGMENT_W-1:0] last_segment_nxt;
  logic   [BLOCK_COUNT_W-1:0] fetch_block_r;
  logic   [BLOCK_COUNT_W-1:0] fetch_block_nxt;
  logic                       current_valid_r;
  logic                       current_valid_nxt;
  logic   [  AES_BLOCK_W-1:0] current_block_r;
  logic   [  AES_BLOCK_W-1:0] current_block_nxt;
  logic                       reserve_valid_r;
  logic                       reserve_valid_nxt;
  logic                       out_valid_r;
  logic                       out_valid_nxt;
  logic                       out_last_r;
  logic                       out_last_nxt;
  chip_t                      out_chip_r;
  chip_t                      out_chip_nxt;

  logic                       active;
  logic   [BLOCK_COUNT_W-1:0] block_total;
  logic                       pulse_word;
  logic                       advance;
  logic                       block_used;
  logic                       reserve_full;
  logic                       promote;
  logic                       fetch;
  logic                       aes_start;
  logic   [    STS_CTR_W-1:0] aes_counter;
  logic                       aes_busy;
  logic                       aes_done;
  logic   [  AES_BLOCK_W-1:0] aes_block;

  // Keystream blocks
  al_aes128 u_aes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(i_abort),
      .i_start(aes_start),
      .i_key  (i_key),
      .i_block({i_iv, aes_counter}),
      .o_busy (aes_busy),
      .o_done (aes_done),
      .o_block(aes_block)
  );

  // Decide what moves this cycle
  always_comb begin
    active       = state_r != ST_IDLE;
    block_total  = (BLOCK_COUNT_W'(last_segment_r) + 1'b1) << SEGMENT_BLOCKS_SHIFT;
    pulse_word   = (state_r == ST_PULSES) && !zero_word_r;
    advance      = active && (!out_valid_r || i_ready) && (!pulse_word || current_valid_r);
    block_used   = advance && pulse_word && (pulse_r[BIT_W-1:0] == LAST_BIT);
    reserve_full = reserve_valid_r || aes_done;

    // Refill only an empty block register, which keeps i_ready off the refill path.
    // The zero word after every pulse hides the cycle this costs.
    promote      = reserve_full && !current_valid_r;

    // Fetch the next block once the reserve is free, from registered state only
    fetch        = active && !aes_busy && !reserve_full && (fetch_block_r != block_total);

    aes_start    = i_start || fetch;
    aes_counter  = i_start ? '0 : STS_CTR_W'(fetch_block_r);
  end

  always_comb begin
    state_nxt         = state_r;
    gap_word_nxt      = gap_word_r;
    pulse_nxt         = pulse_r;
    zero_word_nxt     = zero_word_r;
    segment_nxt       = segment_r;
    last_segment_nxt  = last_segment_r;
    fetch_block_nxt   = fetch_block_r;
    current_valid_nxt = current_valid_r;
    current_block_nxt = current_block_r;
    reserve_valid_nxt = reserve_full && !promote;
    out_valid_nxt     = out_valid_r && !i_ready;
    out_last_nxt      = out_last_r;
    out_chip_nxt      = out_chip_r;

    // Emit one word
    if (advance) begin
      out_valid_nxt = 1'b1;
      out_chip_nxt  = CHIP_ZERO;
      out_last_nxt  = 1'b0;
      if (pulse_word) out_chip_nxt = current_block_r[AES_BLOCK_W-1] ? CHIP_POS : CHIP_NEG;
      if (state_r == ST_GAP && gap_word_r == LAST_GAP_WORD && segment_r == last_segment_r) begin
        out_last_nxt = 1'b1;
      end
    end

    // Walk the gaps and pulse positions
    if (advance) begin
      case (state_r)
        ST_LEAD, ST_GAP: begin
          gap_word_nxt = gap_word_r + 1'b1;
          if (gap_word_r == LAST_GAP_WORD) begin
            pulse_nxt     = '0;
            zero_word_nxt = 1'b0;
            if (state_r == ST_LEAD) begin
              state_nxt = ST_PULSES;
            end else if (segment_r == last_segment_r) begin
              state_nxt = ST_IDLE;
            end else begin
              state_nxt   = ST_PULSES;
              segment_nxt = segment_r + 1'b1;
            end
          end
        end
        ST_PULSES: begin
          zero_word_nxt = !zero_word_r;
          if (zero_word_r) begin
            pulse_nxt = pulse_r + 1'b1;
            if (pulse_r == LAST_PULSE) begin
              state_nxt    = ST_GAP;
              gap_word_nxt = '0;
            end
          end
        end
        default: ;
      endcase
    end

    // Shift out one keystream bit per pulse, refill from the reserve
    if (advance && pulse_word) begin
      current_block_nxt = {current_block_r[AES_BLOCK_W-2:0], 1'b0};
    end
    if (block_used) current_valid_nxt = 1'b0;
    if (promote) begin
      current_valid_nxt = 1'b1;
      current_block_nxt = aes_block;
    end

    if (fetch) fetch_block_nxt = fetch_block_r + 1'b1;

    // Load a new frame, block 0 already started
    if (i_start) begin
      state_nxt         = ST_LEAD;
      gap_word_nxt      = '0;
      pulse_nxt         = '0;
      zero_word_nxt     = 1'b0;
      segment_nxt       = '0;
      last_segment_nxt  = SEGMENT_W'(sts_segment_count(i_segments) - 1'b1);
      fetch_block_nxt   = BLOCK_COUNT_W'(1);
      current_valid_nxt = 1'b0;
      reserve_valid_nxt = 1'b0;
      out_valid_nxt     = 1'b0;
      out_last_nxt      = 1'b0;
    end

    if (i_abort) begin
      state_nxt         = ST_IDLE;
      current_valid_nxt = 1'b0;
      reserve_valid_nxt = 1'b0;
      out_valid_nxt     = 1'b0;
      out_last_nxt      = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      gap_word_r      <= '0;
      pulse_r         <= '0;
      zero_word_r     <= 1'b0;
      segment_r       <= '0;
      last_segment_r  <= '0;
      fetch_block_r   <= '0;
      current_valid_r <= 1'b0;
      reserve_valid_r <= 1'b0;
      out_valid_r     <= 1'b0;
      out_last_r      <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      gap_word_r      <= gap_word_nxt;
      pulse_r         <= pulse_nxt;
      zero_word_r     <= zero_word_nxt;
      segment_r       <= segment_nxt;
      last_segment_r  <= last_segment_nxt;
      fetch_block_r   <= fetch_block_nxt;
      current_valid_r <= current_valid_nxt;
      reserve_valid_r <= reserve_valid_nxt;
      out_valid_r     <= out_valid_nxt;
      out_last_r      <= out_last_nxt;
    end
  end

  // Keystream and output chip
  always_ff @(posedge i_clk) begin
    current_block_r <= current_block_nxt;
    out_chip_r      <= out_chip_nxt;
  end

  // Outputs
  always_comb begin
    o_chips = {CHIP_ZERO, CHIP_ZERO, CHIP_ZERO, out_chip_r};
    o_valid = out_valid_r;
    o_last  = out_valid_r && out_last_r;
  end

`ifndef SYNTHESIS
  logic [BLOCK_COUNT_W-1:0] loaded_blocks_r;

  // Count the blocks moved into use, for the order check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) loaded_blocks_r <= '0;
    else if (promote) loaded_blocks_r <= loaded_blocks_r + 1'b1;
  end

  // Start only while idle, with the last word gone or leaving
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !i_abort |-> state_r == ST_IDLE && (!out_valid_r || i_ready) && !aes_busy && !reserve_full);

  // Hold a word until it is taken
  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_abort |=> o_valid && $stable(
      o_chips
  ) && $stable(
      o_last
  ));

  // No keystream bit used before its block is in place
  a_block_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance && pulse_word |-> current_valid_r);

  // Pulse m reads block m / 128, in order
  a_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance && pulse_word |-> loaded_blocks_r == BLOCK_COUNT_W'({segment_r, pulse_r[PULSE_W-1:BIT_W]}) + 1'b1);

  // Never fetch past the frame's blocks
  a_fetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> fetch_block_r <= block_total && loaded_blocks_r <= fetch_block_r);

  // Segment index within the frame's count
  a_segment_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active |-> segment_r <= last_segment_r);

  // Every block fetched and used by the last word
  a_last_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_last |-> state_r == ST_IDLE && fetch_block_r == block_total && !current_valid_r && !reserve_full
      && !aes_busy);

  // Idle after an abort
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> state_r == ST_IDLE && !o_valid && !aes_busy && !aes_done && !current_valid_r
      && !reserve_valid_r);

  // One chip word shape
  a_word_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_chips[3:1] == '0);
`endif

endmodule
