// Preamble and SFD generator

module al_preamble_gen
  import al_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic                     i_abort,
    input  logic  [CODE_INDEX_W-1:0] i_code_index,
    input  logic  [  PREAMBLE_W-1:0] i_preamble_len,
    input  logic  [ SFD_SYMBOLS-1:0] i_sfd_pol,
    output chip_t [             3:0] o_chips,
    output logic                     o_valid,
    output logic                     o_last,
    input  logic                     i_ready
);

  localparam int DEGREE = 7;
  localparam int ELEMENT_W = $clog2(MSEQ_LEN);
  localparam int SFD_INDEX_W = $clog2(SFD_SYMBOLS);
  localparam logic [ELEMENT_W-1:0] LAST_ELEMENT = ELEMENT_W'(MSEQ_LEN - 1);
  localparam logic [SFD_INDEX_W-1:0] LAST_SFD = SFD_INDEX_W'(SFD_SYMBOLS - 1);
  localparam logic [CODE_INDEX_W-1:0] CODE_LIMIT = CODE_INDEX_W'(CODE_COUNT);
  localparam logic [PREAMBLE_W-1:0] PREAMBLE_LEN_MIN = PREAMBLE_W'(PREAMBLE_MIN);
  localparam logic [PREAMBLE_W-1:0] PREAMBLE_LEN_MAX = PREAMBLE_W'(PREAMBLE_MAX);

  typedef logic [DEGREE-1:0] taps_t;

  typedef enum logic [1:0] {
    ST_IDLE     = 2'd0,
    ST_PREAMBLE = 2'd1,
    ST_SFD      = 2'd2
  } state_e;

  // Primitive polynomials by code index, bit i the coefficient of x^i
  localparam logic [DEGREE:0] POLYS[CODE_COUNT] = '{
      8'h83,
      8'h89,
      8'h8F,
      8'h91,
      8'h9D,
      8'hA7,
      8'hAB,
      8'hB9,
      8'hBF,
      8'hC1,
      8'hCB,
      8'hD3,
      8'hD5,
      8'hE5,
      8'hEF,
      8'hF1,
      8'hF7,
      8'hFD
  };

  // Feedback taps, code index 0 for an out-of-range index
  function automatic taps_t code_taps(logic [CODE_INDEX_W-1:0] code);
    if (code < CODE_LIMIT) code_taps = POLYS[code][DEGREE-1:0];
    else code_taps = POLYS[0][DEGREE-1:0];
  endfunction

  state_e                   state_r;
  state_e                   state_nxt;
  taps_t                    taps_r;
  taps_t                    taps_nxt;
  logic   [     DEGREE-1:0] lfsr_r;
  logic   [     DEGREE-1:0] lfsr_nxt;
  logic   [  ELEMENT_W-1:0] element_r;
  logic   [  ELEMENT_W-1:0] element_nxt;
  logic   [ PREAMBLE_W-1:0] symbols_left_r;
  logic   [ PREAMBLE_W-1:0] symbols_left_nxt;
  logic   [SFD_INDEX_W-1:0] sfd_index_r;
  logic   [SFD_INDEX_W-1:0] sfd_index_nxt;
  logic                     out_valid_r;
  logic                     out_valid_nxt;
  logic                     out_last_r;
  logic                     out_last_nxt;
  chip_t                    out_chip_r;
  chip_t                    out_chip_nxt;

  logic                     advance;
  logic                     symbol_end;
  logic                     negate;
  logic                     feedback;

  // Step the sequence whenever the output stage is free
  always_comb begin
    advance    = (state_r != ST_IDLE) && (!out_valid_r || i_ready);
    symbol_end = element_r == LAST_ELEMENT;
    negate     = (state_r == ST_SFD) && i_sfd_pol[sfd_index_r];
    feedback   = ^(taps_r & lfsr_r);
  end

  always_comb begin
    state_nxt        = state_r;
    taps_nxt         = taps_r;
    lfsr_nxt         = lfsr_r;
    element_nxt      = element_r;
    symbols_left_nxt = symbols_left_r;
    sfd_index_nxt    = sfd_index_r;
    out_valid_nxt    = out_valid_r && !i_ready;
    out_last_nxt     = out_last_r;
    out_chip_nxt     = out_chip_r;

    // Emit the current element
    if (advance) begin
      out_valid_nxt = 1'b1;
      out_chip_nxt  = (lfsr_r[0] ^ negate) ? CHIP_POS : CHIP_NEG;
      out_last_nxt  = (state_r == ST_SFD) && (sfd_index_r == LAST_SFD) && symbol_end;
    end

    // Step the recurrence, restarting from all ones at each symbol
    if (advance) begin
      if (symbol_end) begin
        lfsr_nxt    = '1;
        element_nxt = '0;
      end else begin
        lfsr_nxt    = {feedback, lfsr_r[DEGREE-1:1]};
        element_nxt = element_r + 1'b1;
      end
    end

    // Count preamble and SFD symbols
    if (advance && symbol_end) begin
      if (state_r == ST_PREAMBLE) begin
        if (symbols_left_r == '0) begin
          state_nxt     = ST_SFD;
          sfd_index_nxt = '0;
        end else begin
          symbols_left_nxt = symbols_left_r - 1'b1;
        end
      end else if (sfd_index_r == LAST_SFD) begin
        state_nxt = ST_IDLE;
      end else begin
        sfd_index_nxt = sfd_index_r + 1'b1;
      end
    end

    // Load a new frame
    if (i_start) begin
      state_nxt        = ST_PREAMBLE;
      taps_nxt         = code_taps(i_code_index);
      lfsr_nxt         = '1;
      element_nxt      = '0;
      symbols_left_nxt = i_preamble_len - 1'b1;
      sfd_index_nxt    = '0;
      out_valid_nxt    = 1'b0;
    end

    if (i_abort) begin
      state_nxt     = ST_IDLE;
      out_valid_nxt = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      out_valid_r <= out_valid_nxt;
      out_last_r  <= out_last_nxt;
    end
  end

  // Sequence and counters
  always_ff @(posedge i_clk) begin
    taps_r         <= taps_nxt;
    lfsr_r         <= lfsr_nxt;
    element_r      <= element_nxt;
    symbols_left_r <= symbols_left_nxt;
    sfd_index_r    <= sfd_index_nxt;
    out_chip_r     <= out_chip_nxt;
  end

  // Outputs
  always_comb begin
    o_chips = {CHIP_ZERO, CHIP_ZERO, CHIP_ZERO, out_chip_r};
    o_valid = out_valid_r;
    o_last  = out_valid_r && out_last_r;
  end

`ifndef SYNTHESIS
  // Start only while idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !i_abort |-> state_r == ST_IDLE && !out_valid_r);

  // Hold a word until it is taken
  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_abort |=> o_valid && $stable(
      o_chips
  ) && $stable(
      o_last
  ));

  // Nothing offered after an abort
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> !o_valid && state_r == ST_IDLE);

  // One nonzero element then three zero chips
  a_word_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_chips[3:1] == '0 && o_chips[0] != CHIP_ZERO);

  // Preamble length within the specification's range
  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_preamble_len >= PREAMBLE_LEN_MIN && i_preamble_len <= PREAMBLE_LEN_MAX);
`endif

endmodule
