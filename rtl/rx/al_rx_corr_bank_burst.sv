// Correlator bank burst engine

module al_rx_corr_bank_burst
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int ENTRIES = 2,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int POS_W   = 4
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_abort,
    input  logic                              i_arm,
    input  logic        [ SAMPLE_INDEX_W-1:0] i_arm_start,
    input  logic        [   BURST_PAIR_W-1:0] i_arm_pairs,
    input  logic        [  BANK_SYMBOL_W-1:0] i_arm_symbol,
    input  logic        [        ENTRY_W-1:0] i_arm_entry,
    input  logic        [BURST_CHIPS_MAX-1:0] i_chips     [ENTRIES],
    output logic                              o_busy,
    input  logic                              i_have,
    input  logic        [ SAMPLE_INDEX_W-1:0] i_head,
    input  logic        [ SAMPLE_INDEX_W-1:0] i_head_next,
    input  logic        [ SAMPLE_INDEX_W-1:0] i_low,
    output logic        [          POS_W-1:0] o_read_pos,
    input  adc_sample_t [   BEAT_SAMPLES-1:0] i_read,
    output burst_beat_t                       o_beat,
    output logic                              o_done,
    output logic                              o_late
);

  localparam logic [SAMPLE_INDEX_W-1:0] BEAT_STEP = SAMPLE_INDEX_W'(BEAT_SAMPLES);
  localparam logic [BURST_BEAT_W-1:0] TAIL_BEATS = BURST_BEAT_W'(RAKE_TAPS / BEAT_SAMPLES - 1);
  localparam int PAIRS = BEAT_SAMPLES / 2;

  typedef logic [BURST_WINDOW-1:0] window_t;

  logic                             busy_r;
  logic                             busy_nxt;
  logic        [SAMPLE_INDEX_W-1:0] read_r;
  logic        [SAMPLE_INDEX_W-1:0] read_nxt;
  logic        [  BURST_BEAT_W-1:0] beat_r;
  logic        [  BURST_BEAT_W-1:0] beat_nxt;
  logic        [  BURST_BEAT_W-1:0] last_beat_r;
  logic        [  BURST_BEAT_W-1:0] last_beat_nxt;
  logic        [  BURST_PAIR_W-1:0] pairs_r;
  logic        [  BURST_PAIR_W-1:0] pairs_nxt;
  logic        [  BURST_BEAT_W-1:0] fetch_r;
  logic        [  BURST_BEAT_W-1:0] fetch_nxt;
  logic        [       ENTRY_W-1:0] entry_r;
  logic        [       ENTRY_W-1:0] entry_nxt;
  window_t                          nonzero_r;
  window_t                          nonzero_nxt;
  window_t                          negative_r;
  window_t                          negative_nxt;
  logic        [ BANK_SYMBOL_W-1:0] symbol_r;
  logic        [ BANK_SYMBOL_W-1:0] symbol_nxt;
  logic        [SAMPLE_INDEX_W-1:0] start_r;
  logic        [SAMPLE_INDEX_W-1:0] start_nxt;
  burst_beat_t                      beat_out_r;
  burst_beat_t                      beat_out_nxt;
  logic                             done_r;
  logic                             late_r;
  logic                             late_nxt;

  logic signed [SAMPLE_INDEX_W-1:0] ahead_r;
  logic signed [SAMPLE_INDEX_W-1:0] ahead_nxt;
  logic signed [SAMPLE_INDEX_W-1:0] behind;
  logic                             ready;
  logic                             emit;
  logic                             burst_end;
  logic                             fetch_live;
  logic        [               1:0] fetch_chips;

  // Emit a beat once its four samples are held
  always_comb begin
    behind      = read_r - i_low;
    ready       = busy_r && i_have && (ahead_r >= 0);
    emit        = ready && !i_abort;
    burst_end   = beat_r == last_beat_r;
    fetch_live  = BURST_PAIR_W'(fetch_r) < pairs_r;
    fetch_chips = i_chips[entry_r][{fetch_r[BURST_PAIR_W-2:0], 1'b0}+:2];
  end

  // Pre-add the samples two apart that one tap takes from a beat
  always_comb begin
    beat_out_nxt          = beat_out_r;
    beat_out_nxt.valid    = emit;
    beat_out_nxt.first    = beat_r == '0;
    beat_out_nxt.last     = burst_end;
    beat_out_nxt.nonzero  = nonzero_r;
    beat_out_nxt.negative = negative_r;
    beat_out_nxt.samples  = i_read;
    beat_out_nxt.symbol   = symbol_r;
    beat_out_nxt.start    = start_r;
    for (int p = 0; p < PAIRS; p++) begin
      beat_out_nxt.plus[p].re  = TERM_W'(i_read[p].re) + TERM_W'(i_read[p+PAIRS].re);
      beat_out_nxt.plus[p].im  = TERM_W'(i_read[p].im) + TERM_W'(i_read[p+PAIRS].im);
      beat_out_nxt.minus[p].re = TERM_W'(i_read[p].re) - TERM_W'(i_read[p+PAIRS].re);
      beat_out_nxt.minus[p].im = TERM_W'(i_read[p].im) - TERM_W'(i_read[p+PAIRS].im);
    end
  end

  always_comb begin
    busy_nxt      = busy_r;
    read_nxt      = read_r;
    beat_nxt      = beat_r;
    last_beat_nxt = last_beat_r;
    pairs_nxt     = pairs_r;
    fetch_nxt     = fetch_r;
    entry_nxt     = entry_r;
    nonzero_nxt   = nonzero_r;
    negative_nxt  = negative_r;
    symbol_nxt    = symbol_r;
    start_nxt     = start_r;
    late_nxt      = emit && (behind < 0);

    // Shift two chips into the window each beat, zero past the burst
    if (emit) begin
      read_nxt     = read_r + BEAT_STEP;
      beat_nxt     = beat_r + 1'b1;
      fetch_nxt    = fetch_r + 1'b1;
      nonzero_nxt  = {nonzero_r[BURST_WINDOW-3:0], fetch_live, fetch_live};
      negative_nxt = {negative_r[BURST_WINDOW-3:0], fetch_chips[0], fetch_chips[1]};
      if (burst_end) begin
        busy_nxt = 1'b0;
      end
    end

    // Load a burst with chips 0 and 1 in place
    if (i_arm) begin
      busy_nxt      = 1'b1;
      read_nxt      = i_arm_start;
      start_nxt     = i_arm_start;
      beat_nxt      = '0;
      last_beat_nxt = BURST_BEAT_W'(i_arm_pairs) + TAIL_BEATS;
      pairs_nxt     = i_arm_pairs;
      fetch_nxt     = BURST_BEAT_W'(1);
      entry_nxt     = i_arm_entry;
      symbol_nxt    = i_arm_symbol;
      nonzero_nxt   = window_t'(2'b11);
      negative_nxt  = window_t'({i_chips[i_arm_entry][0], i_chips[i_arm_entry][1]});
    end

    if (i_abort) begin
      busy_nxt = 1'b0;
      late_nxt = 1'b0;
    end

    // Distance to the newest sample for the next cycle, so the beat decision reads a register.
    // It leaves abort out to keep it off the adder, because the engine is idle after it.
    if (i_arm) begin
      ahead_nxt = i_head_next - i_arm_start - BEAT_STEP;
    end else begin
      ahead_nxt = i_head_next - read_r - (ready ? 2 * BEAT_STEP : BEAT_STEP);
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= 1'b0;
      beat_out_r.valid <= 1'b0;
      done_r           <= 1'b0;
      late_r           <= 1'b0;
    end else begin
      busy_r           <= busy_nxt;
      beat_out_r.valid <= beat_out_nxt.valid;
      done_r           <= emit && burst_end;
      late_r           <= late_nxt;
    end
  end

  // Burst position, chip window and beat payload
  always_ff @(posedge i_clk) begin
    ahead_r             <= ahead_nxt;
    read_r              <= read_nxt;
    beat_r              <= beat_nxt;
    last_beat_r         <= last_beat_nxt;
    pairs_r             <= pairs_nxt;
    fetch_r             <= fetch_nxt;
    entry_r             <= entry_nxt;
    nonzero_r           <= nonzero_nxt;
    negative_r          <= negative_nxt;
    symbol_r            <= symbol_nxt;
    start_r             <= start_nxt;
    beat_out_r.first    <= beat_out_nxt.first;
    beat_out_r.last     <= beat_out_nxt.last;
    beat_out_r.nonzero  <= beat_out_nxt.nonzero;
    beat_out_r.negative <= beat_out_nxt.negative;
    beat_out_r.samples  <= beat_out_nxt.samples;
    beat_out_r.plus     <= beat_out_nxt.plus;
    beat_out_r.minus    <= beat_out_nxt.minus;
    beat_out_r.symbol   <= beat_out_nxt.symbol;
    beat_out_r.start    <= beat_out_nxt.start;
  end

  always_comb begin
    o_busy     = busy_r;
    o_read_pos = read_r[POS_W-1:0];
    o_beat     = beat_out_r;
    o_done     = done_r;
    o_late     = late_r;
  end

`ifndef SYNTHESIS
  // The registered distance follows the newest sample and the read position
  a_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> ahead_r == i_head - read_r - BEAT_STEP);

  // Arm only an idle engine
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> !busy_r);

  // Bursts hold 8 to 64 chip pairs
  a_pairs_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arm |-> i_arm_pairs >= BURST_PAIR_W'(BURST_BEAT_CHIPS) && i_arm_pairs <= BURST_PAIR_W'(BURST_PAIRS_MAX));

  // The read position is the burst start plus four samples a beat
  a_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> read_r == start_r + SAMPLE_INDEX_W'(beat_r) * BEAT_STEP);

  // The window runs out of chips exactly as the last tap takes its last one
  a_window_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit && burst_end |-> nonzero_r == {1'b1, (BURST_WINDOW - 1)'(0)});

  // Abort leaves nothing running
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !busy_r && !o_beat.valid);

  // No beat out of reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_beat.valid && !busy_r);
`endif

endmodule
