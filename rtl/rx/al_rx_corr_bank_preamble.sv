// Correlator bank preamble engine

module al_rx_corr_bank_preamble
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  bit EDGE_TAPS = 1'b0,
    localparam int POS_W     = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_abort,
    input  logic                             i_start,
    input  logic                             i_stop,
    input  logic        [SAMPLE_INDEX_W-1:0] i_base,
    input  logic                             i_wide,
    input  logic        [  CODE_INDEX_W-1:0] i_code,
    input  logic                             i_have,
    input  logic        [SAMPLE_INDEX_W-1:0] i_head,
    input  logic        [SAMPLE_INDEX_W-1:0] i_head_next,
    input  logic        [SAMPLE_INDEX_W-1:0] i_low,
    output logic        [         POS_W-1:0] o_read_pos,
    input  adc_sample_t [  BEAT_SAMPLES-1:0] i_read,
    output pre_beat_t                        o_beat,
    output logic                             o_wide_active,
    output logic                             o_late
);

  localparam int DEGREE = 7;
  localparam logic [SAMPLE_INDEX_W-1:0] BEAT_STEP = SAMPLE_INDEX_W'(BEAT_SAMPLES);
  localparam logic [SAMPLE_INDEX_W-1:0] SYMBOL_STEP = SAMPLE_INDEX_W'(SYMBOL_SAMPLES);
  localparam logic [SAMPLE_INDEX_W-1:0] SEAM_BACK = SAMPLE_INDEX_W'(SYMBOL_SAMPLES - BEAT_SAMPLES);
  localparam logic [PRE_BEAT_W-1:0] LAST_BEAT = PRE_BEAT_W'(PRE_BEATS - 1);
  localparam logic [CODE_INDEX_W-1:0] CODE_LIMIT = CODE_INDEX_W'(CODE_COUNT);
  localparam int CODE_SLOTS = 1 << CODE_INDEX_W;

  typedef logic [DEGREE-1:0] lfsr_t;
  typedef logic [PRE_WINDOW-1:0] window_t;

  // Every code polynomial has x^7 and x^0, so the functions below leave those coefficients unread
  /* verilator lint_off UNUSEDSIGNAL */

  // Feedback taps of a code
  function automatic lfsr_t code_taps(logic [CODE_INDEX_W-1:0] code);
    logic [DEGREE:0] poly;
    poly      = code_poly(code);
    code_taps = poly[DEGREE-1:0];
  endfunction

  // Code elements 0, -1 .. -15 from the all-ones state, run backwards
  function automatic window_t start_window(logic [DEGREE-1:1] taps);
    lfsr_t state;
    logic  prior;
    start_window    = '0;
    start_window[0] = 1'b1;
    state           = '1;
    for (int j = 1; j < PRE_WINDOW; j++) begin
      prior           = state[DEGREE-1] ^ (^(taps & state[DEGREE-2:0]));
      state           = {state[DEGREE-2:0], prior};
      start_window[j] = prior;
    end
  endfunction

  // Window of every code index, an index past the table taking code 0 as the transmitter does
  function automatic logic [CODE_SLOTS-1:0][PRE_WINDOW-1:0] start_windows();
    lfsr_t taps;
    for (int c = 0; c < CODE_SLOTS; c++) begin
      taps             = code_taps((c < CODE_COUNT) ? CODE_INDEX_W'(c) : '0);
      start_windows[c] = start_window(taps[DEGREE-1:1]);
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [CODE_SLOTS-1:0][PRE_WINDOW-1:0] START_WINDOWS = start_windows();

  // Next state of the sequence, as the transmitter runs it
  function automatic lfsr_t code_step(lfsr_t state, lfsr_t taps);
    code_step = {^(taps & state), state[DEGREE-1:1]};
  endfunction

  function automatic logic [CODE_INDEX_W-1:0] code_in_range(logic [CODE_INDEX_W-1:0] code);
    code_in_range = (code < CODE_LIMIT) ? code : '0;
  endfunction

  logic                             running_r;
  logic                             running_nxt;
  logic                             pending_r;
  logic                             pending_nxt;
  logic        [SAMPLE_INDEX_W-1:0] read_r;
  logic        [SAMPLE_INDEX_W-1:0] read_nxt;
  logic        [SAMPLE_INDEX_W-1:0] start_r;
  logic        [SAMPLE_INDEX_W-1:0] start_nxt;
  logic        [    PRE_BEAT_W-1:0] beat_r;
  logic        [    PRE_BEAT_W-1:0] beat_nxt;
  logic        [ BANK_SYMBOL_W-1:0] symbol_r;
  logic        [ BANK_SYMBOL_W-1:0] symbol_nxt;
  logic                             wide_r;
  logic                             wide_nxt;
  window_t                          window_r;
  window_t                          window_nxt;
  lfsr_t                            lfsr_r;
  lfsr_t                            lfsr_nxt;
  lfsr_t                            taps_r;
  lfsr_t                            taps_nxt;
  logic        [SAMPLE_INDEX_W-1:0] pend_base_r;
  logic        [SAMPLE_INDEX_W-1:0] pend_base_nxt;
  logic                             pend_wide_r;
  logic                             pend_wide_nxt;
  logic        [  CODE_INDEX_W-1:0] pend_code_r;
  logic        [  CODE_INDEX_W-1:0] pend_code_nxt;
  pre_beat_t                        beat_out_r;
  pre_beat_t                        beat_out_nxt;
  logic                             late_r;
  logic                             late_nxt;

  logic                             cmd_start_r;
  logic                             cmd_stop_r;
  logic        [SAMPLE_INDEX_W-1:0] cmd_base_r;
  logic                             cmd_wide_r;
  logic        [  CODE_INDEX_W-1:0] cmd_code_r;
  logic signed [SAMPLE_INDEX_W-1:0] ahead_r;
  logic signed [SAMPLE_INDEX_W-1:0] ahead_nxt;
  logic signed [SAMPLE_INDEX_W-1:0] behind;
  logic                             ready;
  logic                             emit;
  logic                             symbol_end;
  logic                             fresh;
  lfsr_t                            input_taps;
  lfsr_t                            pend_taps;

  // Register the commands, which keeps the base off the distance adder's input path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_start_r <= 1'b0;
      cmd_stop_r  <= 1'b0;
    end else begin
      cmd_start_r <= i_start && !i_abort;
      cmd_stop_r  <= i_stop && !i_abort;
    end
  end

  // Run a rake symbol one sample early when it carries the edge taps, so accumulator 0 holds the
  // tap before the window. The group still reports the base it was given.
  always_ff @(posedge i_clk) begin
    cmd_base_r <= i_base - SAMPLE_INDEX_W'(EDGE_TAPS && !i_wide);
    cmd_wide_r <= i_wide;
    cmd_code_r <= i_code;
  end

  // Emit a beat once its four samples are held
  always_comb begin
    behind     = read_r - i_low;
    ready      = running_r && i_have && (ahead_r >= 0);
    emit       = ready && !i_abort && !cmd_stop_r;
    symbol_end = beat_r == LAST_BEAT;
    fresh      = cmd_start_r && (!running_r || cmd_stop_r);
    input_taps = code_taps(code_in_range(cmd_code_r));
    pend_taps  = code_taps(pend_code_r);
  end

  always_comb begin
    running_nxt          = running_r;
    pending_nxt          = pending_r;
    read_nxt             = read_r;
    start_nxt            = start_r;
    beat_nxt             = beat_r;
    symbol_nxt           = symbol_r;
    wide_nxt             = wide_r;
    window_nxt           = window_r;
    lfsr_nxt             = lfsr_r;
    taps_nxt             = taps_r;
    pend_base_nxt        = pend_base_r;
    pend_wide_nxt        = pend_wide_r;
    pend_code_nxt        = pend_code_r;
    late_nxt             = emit && (behind < 0);

    beat_out_nxt         = beat_out_r;
    beat_out_nxt.valid   = emit;
    beat_out_nxt.first   = beat_r == '0;
    beat_out_nxt.last    = symbol_end;
    beat_out_nxt.half    = beat_r[0];
    beat_out_nxt.wide    = wide_r;
    beat_out_nxt.code    = window_r;
    beat_out_nxt.samples = i_read;
    beat_out_nxt.symbol  = symbol_r;
    beat_out_nxt.start   = start_r + SAMPLE_INDEX_W'(EDGE_TAPS && !wide_r);

    // Step the beat and, every second beat, the code window
    if (emit) begin
      read_nxt = read_r + BEAT_STEP;
      beat_nxt = beat_r + 1'b1;
      if (beat_r[0]) begin
        window_nxt = {window_r[PRE_WINDOW-2:0], lfsr_r[0]};
        lfsr_nxt   = code_step(lfsr_r, taps_r);
      end
    end

    // Close the symbol, then run on or take the held start
    if (emit && symbol_end) begin
      beat_nxt   = '0;
      symbol_nxt = symbol_r + 1'b1;
      start_nxt  = start_r + SYMBOL_STEP;
      if (pending_r) begin
        pending_nxt = 1'b0;
        read_nxt    = pend_base_r;
        start_nxt   = pend_base_r;
        wide_nxt    = pend_wide_r;
        window_nxt  = START_WINDOWS[pend_code_r];
        taps_nxt    = pend_taps;
        lfsr_nxt    = code_step('1, pend_taps);
      end
    end

    // Start at once from idle, otherwise hold the start for the symbol end
    if (fresh) begin
      running_nxt = 1'b1;
      pending_nxt = 1'b0;
      read_nxt    = cmd_base_r;
      start_nxt   = cmd_base_r;
      beat_nxt    = '0;
      symbol_nxt  = '0;
      wide_nxt    = cmd_wide_r;
      window_nxt  = START_WINDOWS[cmd_code_r];
      taps_nxt    = input_taps;
      lfsr_nxt    = code_step('1, input_taps);
    end else if (cmd_start_r) begin
      pending_nxt   = 1'b1;
      pend_base_nxt = cmd_base_r;
      pend_wide_nxt = cmd_wide_r;
      pend_code_nxt = code_in_range(cmd_code_r);
    end else if (cmd_stop_r) begin
      running_nxt = 1'b0;
      pending_nxt = 1'b0;
    end

    if (i_abort) begin
      running_nxt = 1'b0;
      pending_nxt = 1'b0;
      late_nxt    = 1'b0;
    end

    // Distance to the newest sample for the next cycle, so the beat decision reads a register.
    // It leaves abort and stop out to keep them off the adder, because the engine is idle after them.
    if (fresh) begin
      ahead_nxt = i_head_next - cmd_base_r - BEAT_STEP;
    end else if (ready && symbol_end && pending_r) begin
      ahead_nxt = i_head_next - pend_base_r - BEAT_STEP;
    end else begin
      ahead_nxt = i_head_next - read_r - (ready ? 2 * BEAT_STEP : BEAT_STEP);
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r        <= 1'b0;
      pending_r        <= 1'b0;
      beat_out_r.valid <= 1'b0;
      late_r           <= 1'b0;
    end else begin
      running_r        <= running_nxt;
      pending_r        <= pending_nxt;
      beat_out_r.valid <= beat_out_nxt.valid;
      late_r           <= late_nxt;
    end
  end

  // Grid, code and beat payload
  always_ff @(posedge i_clk) begin
    ahead_r            <= ahead_nxt;
    read_r             <= read_nxt;
    start_r            <= start_nxt;
    beat_r             <= beat_nxt;
    symbol_r           <= symbol_nxt;
    wide_r             <= wide_nxt;
    window_r           <= window_nxt;
    lfsr_r             <= lfsr_nxt;
    taps_r             <= taps_nxt;
    pend_base_r        <= pend_base_nxt;
    pend_wide_r        <= pend_wide_nxt;
    pend_code_r        <= pend_code_nxt;
    beat_out_r.first   <= beat_out_nxt.first;
    beat_out_r.last    <= beat_out_nxt.last;
    beat_out_r.half    <= beat_out_nxt.half;
    beat_out_r.wide    <= beat_out_nxt.wide;
    beat_out_r.code    <= beat_out_nxt.code;
    beat_out_r.samples <= beat_out_nxt.samples;
    beat_out_r.symbol  <= beat_out_nxt.symbol;
    beat_out_r.start   <= beat_out_nxt.start;
  end

  always_comb begin
    o_read_pos    = read_r[POS_W-1:0];
    o_beat        = beat_out_r;
    o_wide_active = running_r && wide_r;
    o_late        = late_r;
  end

`ifndef SYNTHESIS
  logic signed [SAMPLE_INDEX_W-1:0] seam_margin;
  logic signed [SAMPLE_INDEX_W-1:0] fresh_margin;

  assign seam_margin  = pend_base_r - (start_r + SEAM_BACK);
  assign fresh_margin = cmd_base_r - i_low;

  // The registered distance follows the newest sample and the read position
  a_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r |-> ahead_r == i_head - read_r - BEAT_STEP);

  // Code index within the table
  a_code_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_code < CODE_LIMIT);

  // A held start begins no more than one beat before the symbol end
  a_seam_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit && symbol_end && pending_r |-> seam_margin >= 0);

  // A start from idle does not reach back past the oldest sample held
  a_fresh_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fresh && i_have && !i_abort |-> fresh_margin >= 0);

  // The read position is the symbol start plus four samples a beat
  a_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r |-> read_r == start_r + SAMPLE_INDEX_W'(beat_r) * BEAT_STEP);

  // Abort and stop leave nothing running
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort || (cmd_stop_r && !cmd_start_r) |=> !running_r && !pending_r && !o_beat.valid);

  // No beat out of reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_beat.valid && !running_r);
`endif

endmodule
